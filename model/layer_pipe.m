-- =============================================================================
-- layer_pipe.m : layered decode pipeline, scoreboard and rotations
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and timing
-- -----------------------------------------------------------------------------
const
  ROWS    : 3;
  COLS    : 5;
  DMAX    : 3;
  ZC      : 2;
  LAT     : 8;                 -- last read to first write, so D = 9
  WL      : LAT + DMAX;        -- write line slots
  T_START : 2;
  KMAX    : 3;                 -- iteration cap of the model
  TMAX    : 127;

  -- a variant that clears a scoreboard bit at the read side's view of the
  -- write instead of at the commit reproduces the hazard counterexample
  CLEAR_AT_COMMIT : true;

  -- a variant that takes the new rotation when a row's writes are scheduled
  -- reproduces the cancelled-iteration counterexample
  ROT_AT_COMMIT : true;

type
  row_t   : 0..ROWS-1;
  col_t   : 0..COLS-1;
  pos_t   : 0..DMAX-1;
  rot_t   : 0..ZC-1;
  iter_t  : 1..KMAX+1;
  slot_t  : 0..WL-1;
  time_t  : 0..TMAX;
  ver_t   : 0..(KMAX+2)*ROWS;    -- 0 is the loaded value

  went_t : record
    valid : boolean;
    col   : col_t;
    rot   : rot_t;
    ver   : ver_t;
    iter  : iter_t;
    last  : boolean;             -- last write of its iteration
  end;

var
  rows_active : 2..ROWS;
  shift       : array [row_t] of array [pos_t] of rot_t;

  t           : time_t;
  done        : boolean;

  -- read side
  rd_iter     : iter_t;
  rd_row      : row_t;
  rd_pos      : pos_t;
  rd_over     : boolean;         -- read pointer past iteration KMAX+1
  decided     : 0..KMAX;         -- iterations known to continue past
  have_prev   : boolean;
  last_prev   : time_t;
  deg_prev    : 0..DMAX;

  -- scoreboard, rotation registers and the APP store's rotation
  busy        : array [col_t] of boolean;
  rot         : array [col_t] of rot_t;
  stored_rot  : array [col_t] of rot_t;

  -- version written and version a sequential decoder would read
  version     : array [col_t] of ver_t;
  expect      : array [col_t] of ver_t;

  wline       : array [slot_t] of went_t;

-- -----------------------------------------------------------------------------
-- Schedule tables of the model graph
-- -----------------------------------------------------------------------------
-- row 0 reads columns 0 1 2 and writes 2 0 1
-- row 1 reads columns 3 2 0 and writes 0 2 3
-- row 2 reads columns 4 1   and writes 1 4
function deg(r: row_t): 0..DMAX;
begin
  if r = 2 then return 2; end;
  return 3;
end;

function read_col(r: row_t; i: pos_t): col_t;
begin
  switch r
  case 0: return i;
  case 1: if i = 0 then return 3; elsif i = 1 then return 2; else return 0; end;
  else    if i = 0 then return 4; else return 1; end;
  end;
end;

-- read position written in write slot i
function write_pos(r: row_t; i: pos_t): pos_t;
begin
  switch r
  case 0: if i = 0 then return 2; elsif i = 1 then return 0; else return 1; end;
  case 1: return 2 - i;
  else    if i = 0 then return 1; else return 0; end;
  end;
end;

-- period and tail from the timing rules, computed for this graph
function period(r: 2..ROWS): time_t;
begin
  if r = 2 then return 21; end;
  return 23;
end;

function tail(r: 2..ROWS): time_t;
begin
  return 2;
end;

function vernum(k: iter_t; r: row_t): ver_t;
begin
  return k * ROWS + r + 1;
end;

function pending_write(c: col_t): boolean;
begin
  for s: slot_t do
    if !isundefined(wline[s].valid) then
      if wline[s].valid & wline[s].col = c then return true; end;
    end;
  end;
  return false;
end;

function is_valid(s: slot_t): boolean;
begin
  if isundefined(wline[s].valid) then return false; end;
  return wline[s].valid;
end;

-- -----------------------------------------------------------------------------
-- Decode start, one per active row count and shift table
-- -----------------------------------------------------------------------------
ruleset ra: 2..ROWS; s0: rot_t; s1: rot_t; s2: rot_t; s3: rot_t; s4: rot_t;
        s5: rot_t; s6: rot_t; s7: rot_t do
startstate "decode start"
  rows_active := ra;
  undefine shift;
  shift[0][0] := s0; shift[0][1] := s1; shift[0][2] := s2;
  shift[1][0] := s3; shift[1][1] := s4; shift[1][2] := s5;
  shift[2][0] := s6; shift[2][1] := s7;
  t         := 0;
  done      := false;
  rd_iter   := 1;
  rd_row    := 0;
  rd_pos    := 0;
  rd_over   := false;
  decided   := 0;
  have_prev := false;
  undefine last_prev;
  deg_prev  := 0;
  for c: col_t do
    busy[c]       := false;
    rot[c]        := 0;
    stored_rot[c] := 0;
    version[c]    := 0;
    expect[c]     := 0;
  end;
  undefine wline;
end;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle: read side, write commit, shift
-- -----------------------------------------------------------------------------
ruleset stop: boolean do
rule "clock"
  !done
  & (stop -> (is_valid(0) & wline[0].last & wline[0].iter < KMAX))
==>
var
  c       : col_t;
  d       : 0..DMAX;
  can     : boolean;
  w       : went_t;
  k       : iter_t;
  wcol    : col_t;
  p       : pos_t;
begin
  -- read side, on the state at the start of the cycle
  if !rd_over then
    c   := read_col(rd_row, rd_pos);
    d   := deg(rd_row);
    can := (t >= T_START + (rd_iter - 1) * period(rows_active)) & !busy[c];
    if can & rd_pos = d - 1 & have_prev then
      can := t >= last_prev + deg_prev;
    end;

    if can then
      assert !pending_write(c) "read of a column whose update is in the pipeline";
      assert rot[c] = stored_rot[c] "rotation register differs from the stored column";
      assert version[c] = expect[c] "read sees a value other than the sequential one";
      busy[c]   := true;
      expect[c] := vernum(rd_iter, rd_row);

      if rd_pos = d - 1 then
        -- row complete: its writes follow in write order
        for i: pos_t do
          if i < d then
            p := write_pos(rd_row, i);
            assert !is_valid(LAT + i) "two rows share a write cycle";
            wline[LAT + i].valid := true;
            wline[LAT + i].col   := read_col(rd_row, p);
            wline[LAT + i].rot   := shift[rd_row][p];
            wline[LAT + i].ver   := vernum(rd_iter, rd_row);
            wline[LAT + i].iter  := rd_iter;
            wline[LAT + i].last  := (i = d - 1) & (rd_row = rows_active - 1);
            if !ROT_AT_COMMIT then rot[read_col(rd_row, p)] := shift[rd_row][p]; end;
          end;
        end;
        have_prev := true;
        last_prev := t;
        deg_prev  := d;

        if rd_row = rows_active - 1 then
          rd_row := 0;
          if rd_iter = KMAX + 1 then
            rd_over := true;
          else
            rd_iter := rd_iter + 1;
          end;
        else
          rd_row := rd_row + 1;
        end;
        rd_pos := 0;
      else
        rd_pos := rd_pos + 1;
      end;
    end;
  end;

  -- write commit
  if is_valid(0) then
    w    := wline[0];
    wcol := w.col;
    assert busy[wcol] "write of a column that was not read";
    assert w.iter <= decided + 1 "write of an iteration before its start was confirmed";
    if CLEAR_AT_COMMIT then busy[wcol] := false; end;
    if ROT_AT_COMMIT then rot[wcol] := w.rot; end;
    stored_rot[wcol] := w.rot;
    version[wcol]    := w.ver;

    if w.last then
      k := w.iter;
      assert t + 1 = T_START + k * period(rows_active) + tail(rows_active)
        "iteration end off the timing formula";
      if stop | k = KMAX then
        -- cancel the speculative reads of the next iteration
        for s: slot_t do
          if s > 0 & is_valid(s) then
            assert wline[s].iter > k "write of the final iteration after the decision";
          end;
        end;
        for cc: col_t do
          assert rot[cc] = stored_rot[cc] "rotation register changed by a cancelled row";
          assert version[cc] < vernum(k + 1, 0) "APP holds a write of a cancelled iteration";
        end;
        done := true;
      else
        decided := k;
      end;
    end;
  end;

  -- the variant clears the bit one cycle early, as a bypass would
  if !CLEAR_AT_COMMIT & is_valid(1) then
    busy[wline[1].col] := false;
  end;

  if done then
    -- the decode has ended, so only the end state remains
    undefine wline;
    undefine rot;
    undefine stored_rot;
    undefine version;
    undefine expect;
    undefine shift;
    undefine last_prev;
    undefine rows_active;
    for cc: col_t do busy[cc] := false; end;
    t         := 0;
    rd_iter   := 1;
    rd_row    := 0;
    rd_pos    := 0;
    rd_over   := false;
    decided   := 0;
    have_prev := false;
    deg_prev  := 0;
  else
    for s: slot_t do
      if s < WL - 1 then
        wline[s] := wline[s + 1];
      end;
    end;
    undefine wline[WL - 1];
    assert t < TMAX "decode does not end";
    t := t + 1;
  end;
end;
end;

-- the end state alternates with a twin, so a finished run is no deadlock
rule "decode ended"
  done
==>
begin
  have_prev := !have_prev;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "rotation register follows the committed writes"
  !done -> forall c: col_t do rot[c] = stored_rot[c] end;

invariant "a busy column has a read in flight or a write queued"
  !done -> forall c: col_t do
    (!busy[c]) -> !pending_write(c)
  end;
