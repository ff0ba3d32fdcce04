-- =============================================================================
-- soft_buffer.m : soft-buffer header, read and write ordering
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and variants
-- -----------------------------------------------------------------------------
const
  NB       : 2;      -- data beats of the buffer, one position each
  VMAX     : 1;      -- soft values -VMAX..VMAX
  NJOB     : 3;      -- jobs 0 and 1, then job 2 as the probe after them or a reset
  WQ       : 8;      -- write table entries
  RQ       : 9;      -- read table entries, every beat of three jobs

  -- The rules of the specification are true. Setting one false reproduces the
  -- counterexample that made it necessary.
  ORDER_ON_WRITEBACK : true;   -- wait for earlier write-backs to finish
  WAIT_PENDING_RESP  : true;   -- data writes wait for the pending header response
  SKIP_DATA_ON_PH_ERR: true;   -- a failed pending header writes no data
  WAIT_STORED_READS  : true;   -- a first write waits for earlier stored reads

type
  beat_t   : 0..NB;                   -- 0 is the header beat
  dbeat_t  : 1..NB;
  val_t    : -VMAX..VMAX;
  newv_t   : -2..1;
  sum_t    : -3..2;
  job_t    : 0..NJOB-1;
  writer_t : 0..NJOB;                 -- NJOB marks the initial contents
  wq_t     : 0..WQ-1;
  wcount_t : 0..WQ;
  rq_t     : 0..RQ-1;
  rcount_t : 0..RQ;
  geom_t   : 0..1;

  kind_e   : enum { K_COMBINE, K_NEWDATA, K_FLUSH, K_STORED };
  phase_e  : enum { J_IDLE, J_ORDER, J_ACTIVE, J_DONE, J_DROPPED };
  mode_e   : enum { M_NONE, M_OLD, M_ZERO };   -- M_ZERO is NO_BUFFER for a stored job
  ph_e     : enum { PH_NONE, PH_ISSUED, PH_OK, PH_ERR };
  wkind_e  : enum { W_PENDING, W_DATA, W_FINAL };
  wstate_e : enum { WS_ISSUED, WS_OK, WS_ERR };

  header_t : record
    magic       : boolean;
    pending     : boolean;
    write_error : boolean;
    geom        : geom_t;
    writer      : writer_t;
  end;

  wentry_t : record
    job   : job_t;
    kind  : wkind_e;
    beat  : beat_t;
    value : val_t;
    hdr   : header_t;
    state : wstate_e;
  end;

  -- one read beat, from its address to its data beat
  rentry_t : record
    job     : job_t;
    beat    : beat_t;
    sampled : boolean;
    value   : val_t;
    tag     : writer_t;               -- writer of the data beat sampled
    hdr     : header_t;
  end;

  jstate_t : record
    phase      : phase_e;
    kind       : kind_e;
    geom       : geom_t;
    newv       : array [dbeat_t] of newv_t;
    mode       : mode_e;
    old        : array [dbeat_t] of val_t;
    old_writer : writer_t;
    restarted  : boolean;
    ph         : ph_e;
    wr_next    : 1..NB+1;
    final_sent : boolean;
    werr       : boolean;
  end;

var
  mem_hdr   : header_t;
  mem_data  : array [dbeat_t] of val_t;
  mem_tag   : array [dbeat_t] of writer_t;
  intended  : array [writer_t] of array [dbeat_t] of val_t;
  jobs      : array [job_t] of jstate_t;
  wq        : array [wq_t] of wentry_t;
  wcount    : wcount_t;
  rq        : array [rq_t] of rentry_t;
  rcount    : rcount_t;
  next_job  : 0..NJOB;
  reset_done: boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function sat(x: sum_t): val_t;
begin
  if x > VMAX then return VMAX; end;
  if x < -VMAX then return -VMAX; end;
  return x;
end;

function usable(h: header_t; g: geom_t): boolean;
begin
  return h.magic & !h.pending & !h.write_error & h.geom = g;
end;

function earlier_writes(j: job_t): boolean;
begin
  for i: wq_t do
    if i < wcount then
      if wq[i].job < j then return true; end;
    end;
  end;
  return false;
end;

function own_writes(j: job_t): boolean;
begin
  for i: wq_t do
    if i < wcount then
      if wq[i].job = j then return true; end;
    end;
  end;
  return false;
end;

function own_reads(j: job_t): boolean;
begin
  for i: rq_t do
    if i < rcount then
      if rq[i].job = j then return true; end;
    end;
  end;
  return false;
end;

function earlier_writeback_busy(j: job_t): boolean;
begin
  for i: job_t do
    if i < j then
      if (jobs[i].phase = J_ORDER | jobs[i].phase = J_ACTIVE)
         & jobs[i].kind != K_STORED then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a stored job is reading until its last data beat, or the last one drained
function earlier_stored_reads(j: job_t): boolean;
begin
  for i: job_t do
    if i < j then
      if (jobs[i].phase = J_ORDER | jobs[i].phase = J_ACTIVE)
         & jobs[i].kind = K_STORED then
        return true;
      end;
    end;
  end;
  return false;
end;

-- the walk has issued its last access, so the next job may begin
function walk_ended(j: job_t): boolean;
begin
  if jobs[j].phase = J_DONE | jobs[j].phase = J_DROPPED then return true; end;
  if jobs[j].phase != J_ACTIVE then return false; end;
  switch jobs[j].kind
  case K_FLUSH:
    return jobs[j].ph != PH_NONE;
  case K_STORED:
    return true;
  else
    return jobs[j].wr_next = NB+1 | jobs[j].final_sent;
  end;
end;

function job_finished(j: job_t): boolean;
begin
  if own_reads(j) | own_writes(j) then return false; end;
  switch jobs[j].kind
  case K_FLUSH:
    return jobs[j].ph != PH_ISSUED;
  case K_STORED:
    return true;
  else
    return jobs[j].final_sent;
  end;
end;

procedure clear_job(j: job_t; p: phase_e);
begin
  undefine jobs[j];
  jobs[j].phase := p;
end;

procedure push_write(j: job_t; k: wkind_e; b: beat_t; v: val_t; h: header_t);
begin
  assert wcount < WQ "write table overflow";
  wq[wcount].job   := j;
  wq[wcount].kind  := k;
  wq[wcount].beat  := b;
  if k = W_DATA then
    wq[wcount].value := v;
  else
    wq[wcount].hdr := h;
  end;
  wq[wcount].state := WS_ISSUED;
  wcount := wcount + 1;
end;

procedure pop_write(n: wq_t);
begin
  for i: wq_t do
    if i >= n & i + 1 < wcount then
      wq[i] := wq[i+1];
    end;
  end;
  wcount := wcount - 1;
  undefine wq[wcount];
end;

procedure push_read(j: job_t; b: beat_t);
begin
  assert rcount < RQ "read table overflow";
  rq[rcount].job     := j;
  rq[rcount].beat    := b;
  rq[rcount].sampled := false;
  rcount := rcount + 1;
end;

procedure pop_read();
begin
  for i: rq_t do
    if i + 1 < rcount then
      rq[i] := rq[i+1];
    end;
  end;
  rcount := rcount - 1;
  undefine rq[rcount];
end;

function make_header(j: job_t; pending: boolean; werr: boolean): header_t;
var h: header_t;
begin
  h.magic       := true;
  h.pending     := pending;
  h.write_error := werr;
  h.geom        := jobs[j].geom;
  h.writer      := j;
  return h;
end;

-- same-address writes reach memory in issue order
function first_at_address(n: wq_t): boolean;
begin
  for i: wq_t do
    if i < n then
      if wq[i].state = WS_ISSUED & wq[i].beat = wq[n].beat then return false; end;
    end;
  end;
  return true;
end;

procedure apply_write(n: wq_t);
begin
  if wq[n].kind = W_DATA then
    mem_data[wq[n].beat] := wq[n].value;
    mem_tag[wq[n].beat]  := wq[n].job;
  else
    mem_hdr := wq[n].hdr;
  end;
end;

-- drop reference values that no header, beat, job or write can still name
procedure collect();
var keep: boolean;
begin
  for w: writer_t do
    keep := mem_hdr.writer = w;
    for b: dbeat_t do
      if mem_tag[b] = w then keep := true; end;
    end;
    for i: wq_t do
      if i < wcount then
        if wq[i].job = w then keep := true; end;
      end;
    end;
    for i: rq_t do
      if i < rcount then
        if rq[i].sampled & rq[i].beat != 0 then
          if rq[i].tag = w then keep := true; end;
        end;
      end;
    end;
    for j: job_t do
      if jobs[j].phase = J_ORDER | jobs[j].phase = J_ACTIVE then
        if j = w then keep := true; end;
        if jobs[j].phase = J_ACTIVE & jobs[j].mode = M_OLD then
          if jobs[j].old_writer = w then keep := true; end;
        end;
      end;
    end;
    if !keep then undefine intended[w]; end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state
-- -----------------------------------------------------------------------------
ruleset hdr_magic: boolean; hdr_pending: boolean; d1: val_t; d2: val_t do
startstate "memory contents"
  mem_hdr.magic       := hdr_magic;
  mem_hdr.pending     := hdr_magic & hdr_pending;
  mem_hdr.write_error := false;
  mem_hdr.geom        := 0;
  mem_hdr.writer      := NJOB;
  mem_data[1]         := d1;
  mem_data[2]         := d2;
  mem_tag[1]          := NJOB;
  mem_tag[2]          := NJOB;
  undefine intended;
  intended[NJOB][1]   := d1;
  intended[NJOB][2]   := d2;
  for j: job_t do
    clear_job(j, J_IDLE);
  end;
  undefine wq;
  wcount     := 0;
  undefine rq;
  rcount     := 0;
  next_job   := 0;
  reset_done := false;
end;
end;

-- -----------------------------------------------------------------------------
-- Job start, kind and values chosen here
-- -----------------------------------------------------------------------------
ruleset k: kind_e; g: geom_t; p1: boolean; p2: boolean do
rule "job starts"
  next_job < NJOB
  & (next_job = 0 | walk_ended(next_job - 1))
  & (next_job < NJOB - 1 | (k = K_COMBINE & g = 0))
  & (k != K_STORED | (p1 & p2))
==>
begin
  jobs[next_job].phase      := J_ORDER;
  jobs[next_job].kind       := k;
  jobs[next_job].geom       := g;
  if k != K_STORED then
    jobs[next_job].newv[1]  := (p1 ? 1 : -2);
    jobs[next_job].newv[2]  := (p2 ? 1 : -2);
    jobs[next_job].wr_next  := 1;
  end;
  jobs[next_job].mode       := M_NONE;
  jobs[next_job].restarted  := false;
  jobs[next_job].ph         := PH_NONE;
  jobs[next_job].final_sent := false;
  jobs[next_job].werr       := false;
  next_job := next_job + 1;
end;
end;

-- -----------------------------------------------------------------------------
-- First access of a job, after the earlier write-backs
-- -----------------------------------------------------------------------------
ruleset j: job_t do
rule "first access"
  jobs[j].phase = J_ORDER
  & (ORDER_ON_WRITEBACK -> !earlier_writeback_busy(j))
  & !earlier_writes(j)
  & ((jobs[j].kind = K_NEWDATA | jobs[j].kind = K_FLUSH)
     -> (WAIT_STORED_READS -> !earlier_stored_reads(j)))
==>
var h: header_t;
begin
  jobs[j].phase := J_ACTIVE;
  switch jobs[j].kind
  case K_COMBINE, K_STORED:
    -- one burst, the header first
    for b: beat_t do
      push_read(j, b);
    end;
  case K_NEWDATA:
    jobs[j].mode := M_ZERO;
    h := make_header(j, true, false);
    push_write(j, W_PENDING, 0, 0, h);
    jobs[j].ph := PH_ISSUED;
  case K_FLUSH:
    h := make_header(j, true, false);
    push_write(j, W_PENDING, 0, 0, h);
    jobs[j].ph := PH_ISSUED;
  end;
end;
end;

-- -----------------------------------------------------------------------------
-- Reads: memory access and data, each in issue order
-- -----------------------------------------------------------------------------
rule "read accesses memory"
  rcount > 0 & !rq[rcount-1].sampled
==>
var n: rq_t; b: beat_t;
begin
  n := rcount - 1;
  while n > 0 & !rq[n-1].sampled do
    n := n - 1;
  end;
  b := rq[n].beat;
  rq[n].sampled := true;
  if b = 0 then
    rq[n].hdr := mem_hdr;
  else
    rq[n].value := mem_data[b];
    rq[n].tag   := mem_tag[b];
  end;
end;

ruleset err: boolean do
rule "read data returns"
  rcount > 0 & rq[0].sampled
==>
var j: job_t; b: beat_t; h: header_t; w: writer_t;
begin
  j := rq[0].job;
  b := rq[0].beat;
  if jobs[j].phase != J_ACTIVE then
    error "read data for a job that is not active";
  end;

  if jobs[j].kind = K_STORED then
    if b = 0 then
      -- header beat of a stored job
      w := rq[0].hdr.writer;
      assert w = NJOB | w < j "stored job reads a later job's header";
      if err | !usable(rq[0].hdr, jobs[j].geom) then
        jobs[j].mode := M_ZERO;
      else
        jobs[j].mode       := M_OLD;
        jobs[j].old_writer := w;
      end;
    elsif jobs[j].mode = M_OLD then
      if err then
        jobs[j].mode := M_ZERO;
        undefine jobs[j].old_writer;
      else
        w := jobs[j].old_writer;
        assert rq[0].tag = w & rq[0].value = intended[w][b]
          "stored job reads data its header does not describe";
      end;
    end;

  elsif b = 0 then
    -- header beat of a combining job
    if err then
      jobs[j].mode := M_ZERO;
    elsif usable(rq[0].hdr, jobs[j].geom) then
      jobs[j].mode := M_OLD;
      jobs[j].old_writer := rq[0].hdr.writer;
    else
      jobs[j].mode := M_ZERO;
    end;
    h := make_header(j, true, false);
    push_write(j, W_PENDING, 0, 0, h);
    jobs[j].ph := PH_ISSUED;

  elsif jobs[j].mode = M_OLD then
    -- data beat still in use
    if err then
      jobs[j].mode      := M_ZERO;
      jobs[j].restarted := true;
      jobs[j].wr_next   := 1;
      undefine jobs[j].old;
      undefine jobs[j].old_writer;
    else
      w := jobs[j].old_writer;
      assert rq[0].tag = w & rq[0].value = intended[w][b]
        "usable header over data its writer did not write";
      jobs[j].old[b] := rq[0].value;
    end;
  end;
  pop_read();

  if job_finished(j) then
    clear_job(j, J_DONE);
  end;
  collect();
end;
end;

-- -----------------------------------------------------------------------------
-- Data writes, in beat order
-- -----------------------------------------------------------------------------
ruleset j: job_t do
rule "data write issued"
  jobs[j].phase = J_ACTIVE
  & (jobs[j].kind = K_COMBINE | jobs[j].kind = K_NEWDATA)
  & jobs[j].wr_next <= NB
  & !jobs[j].final_sent
  & (jobs[j].ph = PH_OK | (jobs[j].ph = PH_ERR & !SKIP_DATA_ON_PH_ERR)
     | (jobs[j].ph = PH_ISSUED & !WAIT_PENDING_RESP))
  & (jobs[j].mode = M_ZERO
     | (jobs[j].mode = M_OLD & !isundefined(jobs[j].old[jobs[j].wr_next])))
==>
var b: dbeat_t; old: val_t; ref: val_t; v: val_t; h: header_t;
begin
  b := jobs[j].wr_next;
  if jobs[j].mode = M_OLD then
    old := jobs[j].old[b];
    ref := intended[jobs[j].old_writer][b];
  else
    old := 0;
    ref := 0;
  end;
  v := sat(old + jobs[j].newv[b]);
  assert v = sat(ref + jobs[j].newv[b]) "combined value is not the saturated sum";
  intended[j][b] := v;
  undefine h;
  push_write(j, W_DATA, b, v, h);
  jobs[j].wr_next := b + 1;
end;
end;

-- -----------------------------------------------------------------------------
-- Final header, after every data response
-- -----------------------------------------------------------------------------
ruleset j: job_t do
rule "final header issued"
  jobs[j].phase = J_ACTIVE
  & (jobs[j].kind = K_COMBINE | jobs[j].kind = K_NEWDATA)
  & !jobs[j].final_sent
  & !own_writes(j)
  & ((jobs[j].ph = PH_OK & jobs[j].wr_next = NB+1 & jobs[j].mode != M_NONE)
     | (jobs[j].ph = PH_ERR & (SKIP_DATA_ON_PH_ERR | jobs[j].wr_next = NB+1)))
==>
var h: header_t;
begin
  h := make_header(j, false, jobs[j].werr);
  push_write(j, W_FINAL, 0, 0, h);
  jobs[j].final_sent := true;
end;
end;

-- -----------------------------------------------------------------------------
-- Memory: a write reaches memory or fails
-- -----------------------------------------------------------------------------
ruleset n: wq_t do
rule "write lands"
  n < wcount & wq[n].state = WS_ISSUED & first_at_address(n)
==>
begin
  apply_write(n);
  wq[n].state := WS_OK;
  collect();
end;

rule "write fails after landing"
  n < wcount & wq[n].state = WS_ISSUED & first_at_address(n)
==>
begin
  apply_write(n);
  wq[n].state := WS_ERR;
  collect();
end;

rule "write fails without landing"
  n < wcount & wq[n].state = WS_ISSUED & first_at_address(n)
==>
begin
  wq[n].state := WS_ERR;
end;
end;

-- -----------------------------------------------------------------------------
-- Write responses, in issue order
-- -----------------------------------------------------------------------------
rule "write response"
  wcount > 0 & wq[0].state != WS_ISSUED
==>
var j: job_t; err: boolean;
begin
  j   := wq[0].job;
  err := wq[0].state = WS_ERR;
  if jobs[j].phase != J_ACTIVE then
    error "write response for a job that is not active";
  end;

  switch wq[0].kind
  case W_PENDING:
    if jobs[j].ph != PH_ISSUED then error "unexpected pending header response"; end;
    if err then
      jobs[j].ph   := PH_ERR;
      jobs[j].werr := true;
    else
      jobs[j].ph := PH_OK;
    end;
  case W_DATA:
    if jobs[j].ph = PH_NONE then error "data response before the pending header"; end;
    if err then jobs[j].werr := true; end;
  case W_FINAL:
    if !jobs[j].final_sent then error "unexpected final header response"; end;
  end;
  pop_write(0);

  if job_finished(j) then
    clear_job(j, J_DONE);
  end;
  collect();
end;

-- -----------------------------------------------------------------------------
-- Reset of the block, interconnect and memory controller
-- -----------------------------------------------------------------------------
rule "reset"
  !reset_done & next_job > 0 & next_job < NJOB
==>
begin
  -- reads, writes not yet in memory and all responses are lost
  undefine wq;
  wcount := 0;
  undefine rq;
  rcount := 0;
  for j: job_t do
    if j < NJOB - 1 then
      clear_job(j, J_DROPPED);
    end;
  end;
  next_job   := NJOB - 1;
  reset_done := true;
  collect();
end;

-- the end state alternates with a twin, so a finished run is no deadlock
rule "all jobs finished"
  next_job = NJOB & jobs[NJOB-1].phase = J_DONE
==>
begin
  reset_done := !reset_done;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "no two jobs write the buffer at once"
  forall m: wq_t do forall n: wq_t do
    (m < wcount & n < wcount) -> wq[m].job = wq[n].job
  end end;

invariant "a stored job writes nothing"
  forall n: wq_t do
    (n < wcount & jobs[wq[n].job].phase = J_ACTIVE) -> jobs[wq[n].job].kind != K_STORED
  end;

invariant "no read overtakes an earlier job's write"
  forall j: job_t do
    (jobs[j].phase = J_ACTIVE & own_reads(j))
      -> !earlier_writes(j)
  end;

-- left out of the variant without the rule, so that its run ends on the data
invariant "no write overtakes an earlier stored job's read"
  WAIT_STORED_READS ->
    forall n: wq_t do
      n < wcount -> !earlier_stored_reads(wq[n].job)
    end;

invariant "a settled final header covers its writer's data"
  (wcount = 0 & usable(mem_hdr, mem_hdr.geom)) ->
    forall b: dbeat_t do
      mem_tag[b] = mem_hdr.writer & mem_data[b] = intended[mem_hdr.writer][b]
    end;
