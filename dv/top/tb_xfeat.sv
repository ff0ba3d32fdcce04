// =============================================================================
// tb_xfeat.sv : cross-feature random regression
// =============================================================================
package sk_tb_xfeat;

  import sk_pkg::*;
  import sk_model_dpi::*;
  import sk_tb_pkg::*;
  import sk_tb_tests::*;

  // ===========================================================================
  // Cover bins
  // Counted by hand and printed as COVER lines, so that both simulators count
  // them alike and the regression can sum them over its seeds.
  // ===========================================================================
  localparam int TERM_OFF = 0;
  localparam int TERM_ITERATION = 1;
  localparam int TERM_LAYER = 2;
  localparam int CODES = 7;
  localparam int STREAM = 0;
  localparam int STORED = 1;

  // events, as bits of a job's event mask
  localparam int EV_READ_ERROR = 0;
  localparam int EV_WRITE_DATA = 1;
  localparam int EV_WRITE_HEADER = 2;
  localparam int EV_TIMEOUT = 3;
  localparam int EV_TIME_FORWARD = 4;
  localparam int EV_TIME_BACKWARD = 5;
  localparam int EV_RELOAD_IDLE = 6;
  localparam int EV_RELOAD_BUSY = 7;
  localparam int EV_STRAY = 8;
  localparam int EV_TRACE_FIRST = 9;
  localparam int EV_TRACE_LAST = 10;
  localparam int EVENTS = 11;

  // the events between jobs, which a job meets while it waits for its record
  localparam int QUEUE_EVENTS[5] = '{
      EV_TIME_FORWARD, EV_TIME_BACKWARD, EV_RELOAD_IDLE, EV_RELOAD_BUSY, EV_STRAY
  };

  // jobs built for one job bin in one run of the walk at most
  localparam int MAX_TRIES = 4;

  // resets of a run with +withdraw=1, the share that withdraws the waiting
  // beat, the share placed at any waiting beat rather than one that waits on
  // rate recovery, the most such cycles let pass before one, and the cycles
  // searched
  localparam int WITHDRAW_RESETS = 3;
  localparam int WITHDRAW_PERCENT = 70;
  localparam int WITHDRAW_ANY_PERCENT = 25;
  localparam int WITHDRAW_SKIP = 15;
  localparam int WITHDRAW_SEARCH = 3000;

  localparam string EVENT_NAMES[EVENTS] = '{
      "read_error", "write_error_data", "write_error_header", "nodata_timeout", "time_forward",
      "time_backward", "reload_idle_bank", "reload_busy_bank", "stray", "trace_error_first",
      "trace_error_last"
  };
  localparam string CODE_NAMES[CODES] = '{
      "decoded", "invalid", "no_data", "length_error", "deadline_skip", "bank_invalid", "no_buffer"
  };
  localparam string KIND_NAMES[2] = '{"stream", "stored"};
  localparam string TERM_NAMES[3] = '{"off", "iter", "layer"};

  // Interface Specification, sections 9.2, 17 and 19.3: a paired record is
  // DECODED or DEADLINE_SKIP, since a pair needs a valid bank and two loaded
  // jobs, only a stored job ends NO_BUFFER, and a stored job never awaits data
  function automatic bit job_bin_allowed(int kind, int paired, int code);
    if (paired) return code == ST_DECODED || code == ST_DEADLINE;
    if (kind == STORED) return !(code inside {ST_NO_DATA, ST_LENGTH_ERROR});
    return code != ST_NO_BUFFER;
  endfunction

  // Interface Specification, sections 9.3, 10.3, 10.5, 19.3 and 20: an
  // INVALID job writes no trace
  function automatic bit event_bin_allowed(int event_id, int code);
    case (event_id)
      EV_READ_ERROR: return code inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID, ST_NO_BUFFER};
      EV_WRITE_DATA: return code inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID};
      EV_WRITE_HEADER: return !(code inside {ST_INVALID, ST_NO_BUFFER});
      EV_TIMEOUT: return code inside {ST_INVALID, ST_NO_DATA};
      EV_TRACE_FIRST, EV_TRACE_LAST: return code != ST_INVALID;
      default: return 1;
    endcase
  endfunction

  // The coverage build pads a string literal picked by ?: inside $sformatf
  // to the longer one, so each name part is held in a string first.
  function automatic string job_bin_name(int kind, int format, int term, int paired, int marked,
                                         int image, int code);
    string storage = format ? "sb4" : "byte";
    string pairing = paired ? "pair" : "alone";
    string marking = marked ? "tb" : "untb";
    return $sformatf("xf_%s_%s_%s_%s_%s_ofs%0d_%s", KIND_NAMES[kind], storage, TERM_NAMES[term],
                     pairing, marking, image,
                     CODE_NAMES[code]);
  endfunction

  function automatic string event_bin_name(int event_id, int code);
    return $sformatf("xfe_%s_%s", EVENT_NAMES[event_id], CODE_NAMES[code]);
  endfunction

  // ---------------------------------------------------------------------------
  // Trace bins
  // ---------------------------------------------------------------------------
  // Traced records by kind and code, with an INVALID caused by the trace_addr
  // rule alone counted apart; untraced records that are not INVALID although
  // dw12 and dw13 hold an unaligned address; traced DECODED records by pairing
  // and side, less a paired full job (Interface Specification, section
  // 17.1); pairs with one or both jobs traced; and two traced jobs on one area.
  function automatic string trace_bin_name(int kind, int code);
    return $sformatf("xft_%s_%s", KIND_NAMES[kind], CODE_NAMES[code]);
  endfunction

  function automatic string side_bin_name(int paired, sides_t sides);
    string pairing = paired ? "pair" : "alone";
    string side = sides == SIDES_FULL ? "full" : sides == SIDES_UPPER ? "upper" : "lower";
    return $sformatf("xft_%s_%s", pairing, side);
  endfunction

  function automatic void trace_bins(ref string names[$]);
    names.delete();
    for (int kind = 0; kind < 2; kind++) begin
      for (int code = 0; code < CODES; code++)
        if (job_bin_allowed(kind, 0, code)) names.push_back(trace_bin_name(kind, code));
      names.push_back($sformatf("xft_%s_unaligned", KIND_NAMES[kind]));
      names.push_back($sformatf("xft_%s_ignored_addr", KIND_NAMES[kind]));
    end
    names.push_back(side_bin_name(0, SIDES_LOWER));
    names.push_back(side_bin_name(0, SIDES_UPPER));
    names.push_back(side_bin_name(0, SIDES_FULL));
    names.push_back(side_bin_name(1, SIDES_LOWER));
    names.push_back(side_bin_name(1, SIDES_UPPER));
    names.push_back("xft_pair_one_traced");
    names.push_back("xft_pair_both_traced");
    names.push_back("xft_shared_area");
  endfunction

  // Cover points of the trace feature, printed by every run of the test.
  // The scoreboard counts trace_decoded, trace_invalid and trace_error in
  // every test, so the codes here are the other five.
  localparam int TRACE_POINTS = 8;
  localparam string TRACE_POINT_NAMES[TRACE_POINTS] = '{
      "trace_no_data", "trace_length_error", "trace_deadline_skip", "trace_bank_invalid",
      "trace_no_buffer", "trace_queue_full", "count_clear_record", "count_clear_busy"
  };

  // one bin of the job cross, which a job is built to reach
  typedef struct {
    int kind;
    int format;
    int term;
    int paired;
    int marked;
    int image;
    int code;
  } xf_target_t;

  // ===========================================================================
  // Test
  // ===========================================================================
  class tb_xfeat;
    tb_env           env;
    tb_rng           rng;
    xf_target_t      targets[$];
    int              job_count = 80;
    int              walk = 1;

    // soft-buffer pool and the job that last set each buffer's geometry
    longint unsigned pool[$];
    tb_job           pool_last[int];
    bit              pool_stored[int];

    // stored jobs drawn (+stored=0 leaves them out)
    int              stored_jobs = 1;

    // offset banks as the test loaded them: image format and CRC result
    int              bank_format[2];
    bit              bank_valid[2];
    byte             bank_image[2][];
    int              image_slot = 0;

    // per job ID: image format of the named bank, planned code, events
    int              job_image[int];
    int              job_code[int];
    int              job_events[int];

    // bins each job was built for
    xf_target_t      job_target[int];
    tb_job           planned[$];
    int              planned_seen = 0;

    // The walk's own tally of the bins hit so far in this run, taken from the
    // records as they come (the report counts its bins again at the end), and
    // the number of jobs built for each job bin
    int unsigned     live_job[string];
    int unsigned     live_event[string];
    int unsigned     live_trace[string];
    int              live_scanned = 0;
    int              live_code[int];
    int              live_mask[int];
    int              live_area_jobs[longint unsigned];
    bit              live_recorded[int];
    int              tries[string];
    int              walk_start = 0;
    int              steered_picks = 0;

    // the leader that a job posted just behind it waits on for its events
    // between jobs, set for the next submission of a walk target only
    tb_job           events_lead;
    bit              events_armed = 0;

    // the pair being posted: 1 for its first job, 2 for its second
    int              pair_member = 0;

    // open transport blocks by context
    tb_transport     context_tb[TB_CONTEXTS];
    int              context_next[TB_CONTEXTS];
    int              context_turn = 0;

    // jobs without a packet since the last job with one
    tb_job           trailing[$];
    int              nodata_timeout;
    int              strays_since_reset = 0;
    int              reset_at = -1;

    // Resets at a waiting stream beat, each drawing whether the source
    // withdraws it in cycle a (+withdraw=1): resets still to come, resets
    // placed, and those whose beat was withdrawn
    int              withdraw = 0;
    int              resets_left = 0;
    int              waiting_resets = 0;
    int              withdrawn_resets = 0;
    int              withdrawn_on_store = 0;

    // traces and counter clears (+trace=0 leaves both out); rules are
    // planted only on an area that one job writes
    int              trace_jobs = 1;
    int              next_area = 0;
    longint unsigned last_area;
    bit              last_area_known = 0;
    bit              area_ruled[longint unsigned];
    longint          last_stray = -1;
    longint          clear_cycles[$];

    // record writer traffic since the last reset, for the queue cover
    int              log_seen = 0;
    int              ring_writes = 0;
    int              records_before = 0;
    int              traces_open = 0;
    bit              queue_full = 0;
    longint          tlast_at[int];

    // counts of the run
    int              counts[string];
    int unsigned     job_hits[string];
    int unsigned     event_hits[string];
    int unsigned     trace_hits[string];
    int unsigned     points[string];

    function new(tb_env env);
      this.env = env;
      this.rng = env.rng;
    endfunction

    function void count(string name);
      if (!counts.exists(name)) counts[name] = 0;
      counts[name]++;
    endfunction

    function void point(string name);
      if (!points.exists(name)) points[name] = 0;
      points[name]++;
    endfunction

    // -------------------------------------------------------------------------
    // Targets
    // -------------------------------------------------------------------------
    // The bins in list order, code outermost. The walk takes them in the
    // order of walk_target, and the second job of a planted pair takes the
    // first unhit paired bin of the first job's marking and image.
    function void build_targets();
      for (int code = 0; code < CODES; code++)
        for (int kind = 0; kind < 2; kind++)
          for (int paired = 0; paired < 2; paired++)
            for (int image = 0; image < 2; image++)
              for (int marked = 0; marked < 2; marked++)
                for (int term = 0; term < 3; term++)
                  for (int format = 0; format < 2; format++) begin
                    xf_target_t t;
                    if (!job_bin_allowed(kind, paired, code)) continue;
                    t.kind = kind;
                    t.format = format;
                    t.term = term;
                    t.paired = paired;
                    t.marked = marked;
                    t.image = image;
                    t.code = code;
                    targets.push_back(t);
                  end
    endfunction

    // Step n of the walk. A fixed stride coprime to the bin count, near the
    // count times the golden ratio (223 for 360 bins), spreads the codes and
    // features over every stretch of the walk.
    function xf_target_t walk_target(int n);
      int     size = targets.size();
      int     stride = (size * 618 + 500) / 1000;
      longint step;
      int     index;
      while (gcd(stride, size) != 1) stride++;
      step = longint'(n) * longint'(stride);
      index = int'(step % longint'(size));
      return targets[index];
    endfunction

    // every feature drawn on its own, a pair only with a code it can end with
    function xf_target_t random_target();
      xf_target_t t;
      t.kind = rng.chance(20) ? STORED : STREAM;
      t.format = rng.range(0, 1);
      t.term = rng.range(0, 2);
      t.marked = rng.range(0, 1);
      t.image = rng.range(0, 1);
      do t.code = rng.range(0, CODES - 1); while (!job_bin_allowed(t.kind, 0, t.code));
      t.paired = rng.chance(20) && job_bin_allowed(t.kind, 1, t.code);
      return t;
    endfunction

    // the stream job of the same bin, for runs without stored jobs
    function xf_target_t streamed(xf_target_t t);
      if (stored_jobs) return t;
      t.kind = STREAM;
      if (t.code == ST_NO_BUFFER) t.code = ST_DECODED;
      return t;
    endfunction

    // The second job of a pair shares the marking and the bank of the first,
    // and ends DECODED or DEADLINE_SKIP, but only one of the two is skipped.
    function xf_target_t random_partner(xf_target_t first);
      xf_target_t t = first;
      t.format = rng.range(0, 1);
      t.term = rng.range(0, 2);
      t.code = rng.chance(50) ? ST_DECODED : ST_DEADLINE;
      if (first.code == ST_DEADLINE) t.code = ST_DECODED;
      return t;
    endfunction

    function int gcd(int a, int b);
      while (b != 0) begin
        int r = a % b;
        a = b;
        b = r;
      end
      return a;
    endfunction

    function string target_name(xf_target_t t);
      return job_bin_name(t.kind, t.format, t.term, t.paired, t.marked, t.image, t.code);
    endfunction

    function string recorded_name(tb_job j);
      int term = !j.et_enable ? TERM_OFF : j.et_layer ? TERM_LAYER : TERM_ITERATION;
      int code = int'(j.record_raw[19:16]);
      int image = job_image.exists(j.job_id) ? job_image[j.job_id] : 0;
      if (code >= CODES) return "";
      return job_bin_name(j.stored, j.sb_format, term, j.paired, j.tb_mark, image, code);
    endfunction

    // A bin missed by its job, or lost with it in a reset, stays unhit, so
    // the walk picks it again (pick_walk).
    function void miss(xf_target_t t);
      count("bin_missed");
    endfunction

    function void find_misses();
      while (planned_seen < planned.size()) begin
        tb_job j = planned[planned_seen];
        if (!j.recorded && !j.dropped) break;
        planned_seen++;
        if (j.dropped || recorded_name(j) != target_name(job_target[j.job_id])) begin
          tb_note($sformatf("XFEAT %s built for %s, ended %s", j.describe(),
                            target_name(job_target[j.job_id]),
                            j.dropped ? "dropped by a reset" : recorded_name(j)));
          miss(job_target[j.job_id]);
        end
      end
    endfunction

    function void plan(tb_job j, xf_target_t t);
      job_target[j.job_id] = t;
      planned.push_back(j);
      if (walk) begin
        string name = target_name(t);
        tries[name] = tries.exists(name) ? tries[name] + 1 : 1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Unhit-first walk
    // -------------------------------------------------------------------------
    // The records that came since the last look, counted into the walk's
    // tally by the rules of report() and trace_report()
    function void update_live();
      while (live_scanned < env.sb.finished.size()) begin
        tb_job j = env.sb.finished[live_scanned];
        int    code = int'(j.record_raw[19:16]);
        int    events = job_events.exists(j.job_id) ? job_events[j.job_id] : 0;
        bit    unaligned = j.trace_addr[TRACE_ALIGN_W-1:0] != 0;
        live_scanned++;
        if (code >= CODES) continue;
        live_hit(live_job, recorded_name(j));
        live_code[j.job_id] = code;
        live_mask[j.job_id] = 0;
        for (int e = 0; e < EVENTS; e++) if (events[e]) live_tag(j.job_id, e);
        if (j.trace) begin
          if (code == ST_INVALID && unaligned)
            live_hit(live_trace, $sformatf("xft_%s_unaligned", KIND_NAMES[j.stored]));
          else live_hit(live_trace, trace_bin_name(j.stored, code));
          if (code == ST_DECODED) live_hit(live_trace, side_bin_name(j.paired, j.app_sides));
          if (code != ST_INVALID && !unaligned) begin
            live_area_jobs[j.trace_addr] = live_area_jobs.exists(j.trace_addr) ?
                                           live_area_jobs[j.trace_addr] + 1 : 1;
            if (live_area_jobs[j.trace_addr] > 1) live_hit(live_trace, "xft_shared_area");
          end
        end else if (unaligned && code != ST_INVALID) begin
          live_hit(live_trace, $sformatf("xft_%s_ignored_addr", KIND_NAMES[j.stored]));
        end
        if (j.paired && j.partner != null && live_recorded.exists(j.partner.job_id)) begin
          if (j.trace && j.partner.trace) live_hit(live_trace, "xft_pair_both_traced");
          else if (j.trace || j.partner.trace) live_hit(live_trace, "xft_pair_one_traced");
        end
        live_recorded[j.job_id] = 1;
      end
    endfunction

    function void live_hit(ref int unsigned hits[string], input string name);
      hits[name] = hits.exists(name) ? hits[name] + 1 : 1;
    endfunction

    // an event of a job already counted, also when it is tagged after its
    // record (the no-data timeout)
    function void live_tag(int id, int event_id);
      if (!live_code.exists(id) || live_mask[id][event_id]) return;
      live_mask[id] |= 1 << event_id;
      if (event_bin_allowed(event_id, live_code[id]))
        live_hit(live_event, event_bin_name(event_id, live_code[id]));
    endfunction

    function bit open_job(tb_job j);
      return !j.recorded && !j.dropped;
    endfunction

    // The event bin of the code is still unhit in this run, and no job of
    // the code that waits for its record carries the event already. Always 0
    // with +walk=0, so that the independent draws stay as they were.
    function bit want_event(int event_id, int code);
      if (!walk || !event_bin_allowed(event_id, code)) return 0;
      if (event_id >= EV_TRACE_FIRST && !trace_jobs) return 0;
      if (live_event.exists(event_bin_name(event_id, code))) return 0;
      foreach (env.sb.pending[i]) begin
        tb_job p = env.sb.pending[i];
        if (open_job(p) && job_code.exists(p.job_id) && job_code[p.job_id] == code &&
            job_events.exists(p.job_id) && job_events[p.job_id][event_id])
          return 0;
      end
      return 1;
    endfunction

    function bit want_trace(string name);
      return walk && trace_jobs && !live_trace.exists(name);
    endfunction

    // the events between jobs that a job of the code can only meet while it
    // waits for its record, as a mask of event bits
    function int queue_wants(int code);
      int wants = 0;
      for (int i = 0; i < 5; i++) if (want_event(QUEUE_EVENTS[i], code)) wants |= 1 << QUEUE_EVENTS[i];
      return wants;
    endfunction

    // bins that a job built and not yet recorded or dropped is aiming at
    function void flying(ref bit names[string]);
      names.delete();
      for (int i = planned_seen; i < planned.size(); i++)
        if (open_job(planned[i])) names[target_name(job_target[planned[i].job_id])] = 1;
    endfunction

    // The walk's pick: the first bin in walk order from the seed's start that
    // this run has not hit, that no job in flight aims at and that has had
    // fewer than MAX_TRIES jobs built for it. A bin missed by its job is thus
    // picked again at once. With match set the bin must be a paired one of
    // the marking and image of the first job of a pair (and DECODED when that
    // one is a DEADLINE_SKIP). Returns 0 when no bin is left.
    //
    // When that bin serves none of the event and trace bins still unhit, and
    // fewer than a third of the run's steps have gone that way, the pick is
    // instead the first such bin in walk order that does: a job of a code,
    // kind and marking on which an unhit event or trace bin can be planted.
    function bit pick_walk(output xf_target_t t, input bit match = 0, input xf_target_t first = '{default: 0});
      bit         names[string];
      bit         useful[2][2][2][CODES];
      bit         found = 0;
      xf_target_t plain;
      update_live();
      flying(names);
      if (!match) useful_bins(useful);
      for (int n = 0; n < targets.size(); n++) begin
        xf_target_t c = walk_target(walk_start + n);
        string      name = target_name(c);
        if (!stored_jobs && c.kind == STORED) continue;
        if (live_job.exists(name) || names.exists(name)) continue;
        if (match && name == target_name(first)) continue;
        if (tries.exists(name) && tries[name] >= MAX_TRIES) continue;
        if (match && !(c.paired && c.image == first.image && c.marked == first.marked &&
                       (first.code != ST_DEADLINE || c.code == ST_DECODED)))
          continue;
        if (match) begin
          t = c;
          return 1;
        end
        if (!found) begin
          found = 1;
          plain = c;
          if (useful[c.kind][c.paired][c.marked][c.code]) break;
          if (steered_picks >= job_count / 3) break;
        end else if (useful[c.kind][c.paired][c.marked][c.code]) begin
          steered_picks++;
          count("walk_pick_for_events");
          t = c;
          return 1;
        end
      end
      if (found) t = plain;
      return found;
    endfunction

    // The seed's share of the walk, its first job_count steps, still has a
    // bin that this run has not hit and that may be tried again
    function bit share_open();
      update_live();
      for (int n = 0; n < job_count && n < targets.size(); n++) begin
        string name = target_name(walk_target(walk_start + n));
        if (!stored_jobs && walk_target(walk_start + n).kind == STORED) continue;
        if (!live_job.exists(name) && !(tries.exists(name) && tries[name] >= MAX_TRIES)) return 1;
      end
      return 0;
    endfunction

    // Which job bins can take an event or trace bin that the run has not
    // hit, by kind, pairing, marking and code
    function void useful_bins(ref bit useful[2][2][2][CODES]);
      for (int code = 0; code < CODES; code++) begin
        int  queue = queue_wants(code);
        bit  read = want_event(EV_READ_ERROR, code);
        bit  own = want_event(EV_WRITE_DATA, code) || want_event(EV_WRITE_HEADER, code);
        bit  timeout = want_event(EV_TIMEOUT, code);
        bit  traced = want_event(EV_TRACE_FIRST, code) || want_event(EV_TRACE_LAST, code);
        for (int kind = 0; kind < 2; kind++)
          for (int paired = 0; paired < 2; paired++)
            for (int marked = 0; marked < 2; marked++) begin
              bit u = traced;
              if (!paired) begin
                u |= queue != 0;
                u |= want_trace(trace_bin_name(kind, code));
                if (code == ST_INVALID) u |= want_trace($sformatf("xft_%s_unaligned", KIND_NAMES[kind]));
                if (kind == STREAM && !marked) u |= read || own;
                if (kind == STREAM) u |= timeout;
                if (kind == STORED && code == ST_NO_BUFFER) u |= read;
              end
              useful[kind][paired][marked][code] = u;
            end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Main loop
    // -------------------------------------------------------------------------
    task run();
      longint unsigned seed = 1;
      int              walked = 0;
      void'($value$plusargs("jobs=%d", job_count));
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("stored=%d", stored_jobs));
      void'($value$plusargs("walk=%d", walk));
      void'($value$plusargs("trace=%d", trace_jobs));
      void'($value$plusargs("withdraw=%d", withdraw));
      env.test_name = "xfeat_random";
      build_targets();

      // Each seed starts its walk over the bins where the share of the seed
      // before it ends, so each seed takes the unhit bins of its own stretch
      // of the walk first and the seeds of the regression share the bins out.
      walk_start = int'(((seed - 1) * longint'(job_count)) % longint'(targets.size()));
      if (rng.chance(70)) reset_at = rng.range(job_count / 3, 2 * job_count / 3);
      if (withdraw) begin
        resets_left = WITHDRAW_RESETS;
        reset_at = rng.range(job_count / 8, job_count / 4);
      end
      if (walk) tb_note($sformatf("XFEAT %0d walk steps from step %0d", job_count, walk_start));
      else tb_note($sformatf("XFEAT %0d jobs, every feature drawn on its own", job_count));
      env.sb.release_models = 1;
      env.host.dring_size = 32;
      nodata_timeout = rng.range(1500, 3000);
      env.host.init(nodata_timeout);
      env.load_transports();
      for (int p = 0; p < 6; p++) pool.push_back(env.new_buffer());
      start_banks();
      if (trace_jobs) begin
        log_seen = env.dram.log.size();
        fork
          watch_queue();
        join_none
      end

      // The walk goes on past its job_count steps while a bin of the seed's
      // share is unhit and may be tried again, up to twice as many steps.
      while (walked < job_count || (walk && walked < 2 * job_count && share_open())) begin
        xf_target_t t;
        bit          free = !walk || rng.chance(25);
        bit          walked_pick = 0;
        find_misses();
        if (!walk) begin
          t = random_target();
          walked++;
        end else if (!free && pick_walk(t)) begin
          walked++;
          walked_pick = 1;
        end else begin
          // a draw feature by feature, which counts as a step when the walk
          // has no bin left to pick
          t = random_target();
          if (!free) walked++;
        end
        t = streamed(t);
        draw_traffic();
        draw_events();
        if (t.paired && !walk) begin
          make_pair(t, random_partner(t));
          walked++;
        end else if (t.paired) begin
          xf_target_t second;
          if (walked_pick && walked < job_count && pick_walk(second, 1, t)) begin
            second = streamed(second);
            walked++;
          end else begin
            second = t;
          end
          make_pair(t, second);
        end else begin
          make_single(t);
        end
        if (reset_at >= 0 && walked >= reset_at) begin
          bit placed;
          reset_at = -1;
          mid_reset(placed);
          if (withdraw && !placed) begin
            reset_at = walked + 1;
          end else if (withdraw) begin
            resets_left--;
            if (resets_left > 0) reset_at = walked + rng.range(job_count / 8, job_count / 4);
          end
        end
      end
      env.wait_records(400000);
      final_checks();
      if (withdraw) begin
        tb_note($sformatf({"XFEAT %0d resets at a waiting beat, %0d with the beat withdrawn in ",
                           "cycle a, %0d of these waiting on rate recovery"},
                          waiting_resets, withdrawn_resets, withdrawn_on_store));
        tb_check(withdrawn_resets > 0, "stimulus: no reset of the run withdrew a waiting beat");
      end
      env.finish_test();
      report();
    endtask

    // -------------------------------------------------------------------------
    // Traffic knobs
    // -------------------------------------------------------------------------
    task draw_traffic();
      env.sink.ready_pct = rng.range(20, 100);
      env.source.gap_pct = rng.range(0, 30);
      if (rng.chance(10)) begin
        env.dram.ready_pct = rng.range(30, 100);
        env.dram.gap_pct = rng.range(0, 40);
        env.dram.lat_min = rng.range(60, 120);
        env.dram.lat_max = rng.range(env.dram.lat_min, 200);
      end
      if (rng.chance(5)) begin
        env.sink.hold_until = env.sys.cycle + rng.range(3000, 15000);
        count("output_hold");
      end
    endtask

    // -------------------------------------------------------------------------
    // Events between jobs
    // -------------------------------------------------------------------------
    task draw_events();
      if (rng.chance(6)) time_forward();
      if (rng.chance(35)) time_backward();
      if (rng.chance(25)) busy_reload();
      if (rng.chance(5)) begin
        env.host.set_pair_disable(!env.host.pair_disable);
        count("pair_disable_toggle");
      end
      if (trace_jobs && rng.chance(4)) count_clear();
    endtask

    function void tag_pending(int event_id);
      foreach (env.sb.pending[i]) tag_job(env.sb.pending[i], event_id);
    endfunction

    function void tag_job(tb_job j, int event_id);
      if (!job_events.exists(j.job_id)) job_events[j.job_id] = 0;
      job_events[j.job_id] |= 1 << event_id;
      live_tag(j.job_id, event_id);
    endfunction

    task time_forward();
      longint unsigned now = env.timer.time_at(env.sys.cycle);
      env.timer.request_load(env.sys.cycle + 2, now + 2 + rng.range(1, 40000));
      tb_note($sformatf("XFEAT time load forward requested in cycle %0d", env.sys.cycle));
      tag_pending(EV_TIME_FORWARD);
      count("time_forward");
    endtask

    // decode start of a job that has written the APP
    function longint start_cycle(tb_job j);
      return j.write_cycle[0] - sk_model_job_write_cycle(j.handle, 0);
    endfunction

    // A decode runs at least min_iter iterations: early termination acts only
    // after them, and a boundary check can end it earlier only after a time
    // load during the decode. The model's write count is that of max_iter, so
    // it says nothing of an earlier end.
    function bit surely_running(tb_job j, int margin);
      if (j.writes_seen == 0 || j.recorded || j.dropped || j.handle < 0) return 0;
      if (env.timer.loaded_between(start_cycle(j), env.sys.cycle + 2)) return 0;
      return sk_model_job_writes_upto(j.handle, j.min_iter) - j.writes_seen > margin;
    endfunction

    function bit maybe_running(tb_job j);
      return j.writes_seen > 0 && !j.recorded && !j.dropped && j.handle >= 0 &&
             j.writes_seen < sk_model_job_writes(j.handle);
    endfunction

    // A backward load lands only while a decode surely runs on, so no decode
    // starts before it lands, and only to a time above the start time of
    // every job that has started and has no record yet. Every record then
    // maps back to exactly one cycle.
    task time_backward();
      longint unsigned now = env.timer.time_at(env.sys.cycle);
      longint unsigned latest = 0;
      bit              running = 0;
      foreach (env.sb.pending[i]) begin
        tb_job j = env.sb.pending[i];
        if (j.writes_seen == 0 || j.handle < 0) continue;
        if (env.timer.time_at(start_cycle(j)) > latest) latest = env.timer.time_at(start_cycle(j));
        if (surely_running(j, 40)) running = 1;
      end
      if (!running || latest + 4 >= now) return;
      env.timer.request_load(env.sys.cycle + 1, latest + 1 + longint'(rng.range(0, int'(now - latest - 3))));
      tb_note($sformatf("XFEAT time load backward requested in cycle %0d, latest start time %0d",
                        env.sys.cycle, latest));
      tag_pending(EV_TIME_BACKWARD);
      count("time_backward");
    endtask

    // -------------------------------------------------------------------------
    // Offset banks
    // -------------------------------------------------------------------------
    task start_banks();
      load_bank(0, OFS_FORMAT_0, 1);
      load_bank(1, OFS_FORMAT_1, 1);
    endtask

    // A job has passed the point where its bank matters once it writes the
    // APP, and never reaches it when it is invalid or has no usable packet.
    function bit past_bank(tb_job j);
      int code = job_code.exists(j.job_id) ? job_code[j.job_id] : ST_DECODED;
      return j.writes_seen > 0 || j.dropped ||
             code inside {ST_INVALID, ST_NO_DATA, ST_LENGTH_ERROR, ST_NO_BUFFER};
    endfunction

    function bit bank_quiet(int bank);
      foreach (env.sb.pending[i])
        if (env.sb.pending[i].ofs_bank == bank && !past_bank(env.sb.pending[i])) return 0;
      return 1;
    endfunction

    // A new image is loaded only when no queued job that names the bank can
    // still start, so every job is prepared on the model with the table it
    // decodes with. With again set the bank's own image is loaded once more,
    // which changes no table, so queued jobs may name the bank.
    task load_bank(int bank, int format, bit valid, bit again = 0);
      byte    image[];
      int     waited = 0;
      bit     busy = 0;
      bit     unsure = 0;
      string  kinds0[3] = '{"zero", "uniform", "random"};
      string  kinds1[4] = '{"zero", "uniform", "random", "mild"};
      while (!again && !bank_quiet(bank) && waited < 400000) begin
        env.cycles(20);
        waited += 20;
      end
      if (!again && !bank_quiet(bank)) begin
        tb_error($sformatf("stimulus: bank %0d still named by a queued job after %0d cycles", bank,
                           waited));
        return;
      end
      if (again) image = bank_image[bank];
      else if (format == OFS_FORMAT_0) env.table_image(kinds0[rng.range(0, 2)], rng.range(0, 3), image);
      else env.weighted_image(kinds1[rng.range(0, 3)], rng.range(0, 15), rng.range(0, 3), image);
      bank_image[bank] = image;
      image_slot = (image_slot + 1) % 4;
      env.host.load_offsets(bank, image, format == OFS_FORMAT_0 ?
                            OFS_IMAGE_ADDR + 64'h2000 * image_slot : env.weighted_addr(image_slot),
                            !valid, 0, format);

      // In use when a decode on the bank surely runs on, not in use when no
      // decode on it can, and neither counted when the decode may have ended
      foreach (env.sb.pending[i]) begin
        tb_job j = env.sb.pending[i];
        if (j.ofs_bank != bank) continue;
        if (surely_running(j, 4)) busy = 1;
        else if (maybe_running(j)) unsure = 1;
      end
      if (busy) unsure = 0;
      tb_note($sformatf("XFEAT load of bank %0d, format %0d, %s%s, %s, %0d jobs outstanding", bank,
                        format, valid ? "valid" : "corrupt", again ? ", same image" : "",
                        busy ? "in use" : unsure ? "perhaps in use" : "not in use",
                        env.sb.pending.size()));
      if (!unsure) tag_pending(busy ? EV_RELOAD_BUSY : EV_RELOAD_IDLE);
      count(busy ? "reload_busy_bank" : unsure ? "reload_bank_perhaps_busy" : "reload_idle_bank");
      env.host.wait_offsets();
      env.host.commit_offsets();
      bank_format[bank] = format;
      bank_valid[bank] = valid;
    endtask

    // Into the bank of the running decode, or into the other bank: a new
    // image of the same format and CRC result when no queued job names the
    // bank, or the bank's own image again.
    task busy_reload();
      tb_job j = env.sb.decode_job;
      int    bank;
      if (j == null || !surely_running(j, 40)) return;
      bank = rng.chance(70) ? j.ofs_bank : 1 - j.ofs_bank;
      load_bank(bank, bank_format[bank], bank_valid[bank], !bank_quiet(bank) || rng.chance(30));
    endtask

    // a bank holding an image of the format, valid as asked (-1 either way),
    // loaded first when neither does
    task choose_bank(int format, int valid, output int bank);
      int found[$];
      for (int b = 0; b < 2; b++)
        if (bank_format[b] == format && (valid < 0 || bank_valid[b] == valid)) found.push_back(b);
      if (found.size() > 0) begin
        bank = found[rng.range(0, found.size() - 1)];
        return;
      end
      bank = rng.range(0, 1);
      if (!bank_quiet(bank) && bank_quiet(1 - bank)) bank = 1 - bank;
      load_bank(bank, format, valid != 0);
    endtask

    // -------------------------------------------------------------------------
    // Jobs
    // -------------------------------------------------------------------------
    function void noise(tb_job j);
      if (rng.chance(50)) begin
        env.layer_noise(j, rng.range(0, 12), rng.range(1, 8), rng.range(10, 60));
      end else begin
        j.llr.delete();
        for (int i = 0; i < j.e; i++) j.llr.push_back(byte'(rng.range(-128, 127)));
      end
    endfunction

    // E with repetition, with heavy puncture or in between
    function void draw_length(tb_job j);
      int length = j.ncb - j.filler;
      int most = (3 * length < E_MAX ? 3 * length : E_MAX) / j.qm;
      case (rng.range(0, 2))
        0: j.e = j.qm * rng.range(1, (length / 8 / j.qm > 1 ? length / 8 / j.qm : 1));
        1: j.e = j.qm * rng.range((length + j.qm) / j.qm < most ? (length + j.qm) / j.qm : most, most);
        default: j.e = j.qm * rng.range(1, most);
      endcase
    endfunction

    function void draw_termination(tb_job j, int term);
      j.et_enable = term != TERM_OFF;
      j.et_layer = term == TERM_LAYER || (term == TERM_OFF && rng.chance(50));
      j.max_iter = rng.chance(5) ? rng.range(9, 32) : rng.range(1, 8);
      j.min_iter = rng.chance(15) ? j.max_iter : rng.range(1, j.max_iter < 4 ? j.max_iter : 4);
    endfunction

    function void draw_format(tb_job j, int format);
      string shapes[5] = '{"low", "high", "recommended", "wide", "any"};
      j.sb_format = format;
      j.sb_levels = '{default: 0};
      if (format == SB_FORMAT_NIBBLE) env.level_table(shapes[rng.range(0, 4)], j.sb_levels);
      else if (rng.chance(20))
        for (int i = 1; i < SB_LEVELS; i++) j.sb_levels[i] = rng.range(0, MAG_MAX);
    endfunction

    function void draw_deadline(tb_job j, int code);
      longint unsigned now = env.timer.time_at(env.sys.cycle);
      if (code == ST_DEADLINE) j.deadline = now + rng.range(0, 60);
      else if (code == ST_BANK_INVALID || rng.chance(60)) j.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      else if (rng.chance(70)) j.deadline = now + rng.range(30000, 200000);
      else j.deadline = now + rng.range(3000, 30000);
    endfunction

    // the descriptor change or missing packet that gives the code
    function void realize(tb_job j, int code);
      case (code)
        ST_INVALID: begin
          break_rule(j);
          if (want_event(EV_TIMEOUT, ST_INVALID) || rng.chance(30)) begin
            j.send_packet = 0;
            j.packet_outcome = PKT_NONE;
          end
          j.name = {j.name, " invalid"};
        end
        ST_NO_DATA: begin
          j.send_packet = 0;
          j.packet_outcome = PKT_NONE;
          j.name = {j.name, " no packet"};
        end
        ST_LENGTH_ERROR: begin
          j.beat_delta = j.beats() >= 2 && rng.chance(50) ? -1 : 1;
          j.packet_outcome = PKT_LENGTH;
          j.name = {j.name, " wrong length"};
        end
        default: ;
      endcase
    endfunction

    // an unmarked job on a pool buffer: a new HARQ process or the next
    // transmission of the process on it
    // With prefer 1 the job continues the process on its buffer when the
    // buffer has one, and with prefer -1 it starts a new one.
    function tb_job pool_job(int format, output int slot, input int prefer = 0);
      tb_job j, last;
      int    qms[5] = '{1, 2, 4, 6, 8};
      int    usable[$];
      slot = rng.range(0, pool.size() - 1);
      for (int tries = 0; tries < 4; tries++) begin
        if (pool_last.exists(slot) && pool_last[slot].sb_format == format) break;
        slot = rng.range(0, pool.size() - 1);
      end
      // a retransmission that the walk wants read takes a buffer whose header
      // it can use, when one has
      if (prefer > 0) begin
        foreach (pool[p])
          if (pool_last.exists(p) && pool_last[p].sb_format == format && header_usable(pool_last[p]))
            usable.push_back(p);
        if (usable.size() > 0) slot = usable[rng.range(0, usable.size() - 1)];
      end
      last = pool_last.exists(slot) ? pool_last[slot] : null;
      if (last != null && prefer >= 0 && (prefer > 0 || rng.chance(75))) begin
        j = new(env.next_id++, last.bg, last.zc);
        j.ncb = last.ncb;
        j.filler = last.filler;
        j.new_data = 0;
        j.qm = qms[rng.range(0, 4)];
        j.rv = rng.range(0, 3);
        j.crc_type = last.crc_type;
        j.llr_scale = rng.chance(50) ? 16 : rng.range(1, 255);
        if (format == last.sb_format && (prefer > 0 || rng.chance(90))) env.same_table(j, last);
        else draw_format(j, format);
        draw_length(j);
        j.name = "retx";
      end else begin
        j = env.random_job();
        draw_length(j);
        draw_format(j, format);
        j.name = "pool";
      end
      j.sb_addr = pool[slot];
      noise(j);
      return j;
    endfunction

    // a codeblock of the transport block open on the next context, a new
    // one when none is open, sometimes leaving one out or starting afresh
    function tb_job marked_job();
      int          c = context_turn;
      int          groups[5] = '{TBG_GENERAL, TBG_SINGLE, TBG_LENGTHS, TBG_POSITIONS, TBG_FAIL};
      tb_transport t;
      tb_job       j;
      context_turn = (context_turn + 1) % TB_CONTEXTS;
      if (context_tb[c] == null || context_next[c] >= context_tb[c].count || rng.chance(5)) begin
        int group = groups[rng.range(0, 4)];
        context_tb[c] = env.transport(group, rng.range(0, env.group_size(group) - 1));
        context_next[c] = 0;
      end
      if (context_next[c] + 1 < context_tb[c].count && rng.chance(5)) context_next[c]++;
      t = context_tb[c];
      j = env.tb_codeblock(t, context_next[c], c);
      context_next[c]++;
      j.want_tb_flags = -1;
      return j;
    endfunction

    // an error response for the job's own soft-buffer traffic, after every
    // earlier job on its buffer has its record
    task draw_buffer_error(tb_job j, int code);
      int  data = j.nibbles() ? (j.ncb + 63) / 64 : (j.ncb + 31) / 32;
      int  kind = rng.range(0, 2);
      bit  flush = code inside {ST_NO_DATA, ST_LENGTH_ERROR} && j.new_data;
      if (code == ST_INVALID || (!flush && !(code inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID})))
        return;
      if (code inside {ST_NO_DATA, ST_LENGTH_ERROR} && !j.new_data) return;
      if (flush) kind = 2;
      if (!j.new_data && rng.chance(85)) kind = 0;
      if (kind == 0 && j.new_data) kind = 1;
      wait_buffer(j.sb_addr);
      if (kind == 0 && j.header_verdict(env.dram.read_beat(j.sb_addr)) != HDR_USABLE) kind = 1;
      // the walk takes an error whose event bin is unhit for the code
      if (walk && !flush) begin
        if (want_event(EV_READ_ERROR, code) && !j.new_data &&
            j.header_verdict(env.dram.read_beat(j.sb_addr)) == HDR_USABLE)
          kind = 0;
        else if (want_event(EV_WRITE_DATA, code)) kind = 1;
        else if (want_event(EV_WRITE_HEADER, code)) kind = 2;
      end
      case (kind)
        0: begin
          longint unsigned a = j.sb_addr + 32 * rng.range(1, data);
          env.dram.error_at(a, a + 31, 0, 1);
          j.read_error = 1;
          tag_job(j, EV_READ_ERROR);
          count("read_error");
        end
        1: begin
          longint unsigned a = j.sb_addr + 32 * rng.range(1, data);
          env.dram.error_at(a, a + 31, 1, 1);
          j.write_error = WERR_DATA;
          tag_job(j, EV_WRITE_DATA);
          count("write_error_data");
        end
        default: begin
          env.dram.error_at(j.sb_addr, j.sb_addr + 31, 1, 1);
          j.write_error = WERR_HEADER;
          tag_job(j, EV_WRITE_HEADER);
          count("write_error_header");
        end
      endcase
    endtask

    // an error on the job's own buffer would reach an unhit event bin
    function bit want_buffer_error(tb_job j, int code);
      if (code inside {ST_NO_DATA, ST_LENGTH_ERROR})
        return j.new_data && want_event(EV_WRITE_HEADER, code);
      return (!j.new_data && want_event(EV_READ_ERROR, code)) || want_event(EV_WRITE_DATA, code) ||
             want_event(EV_WRITE_HEADER, code);
    endfunction

    // A leader for the events between jobs that the code still wants, posted
    // just ahead of the job, which then keeps no deadline if it is to decode,
    // so that neither the wait behind the leader nor a forward time load
    // makes it skip.
    task arm_events(tb_job j, int code);
      tb_job lead;
      post_leader(code, lead);
      if (lead == null) return;
      if (code == ST_DECODED) j.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      events_lead = lead;
      events_armed = 1;
    endtask

    task wait_buffer(longint unsigned addr);
      int waited = 0;
      bit busy;
      do begin
        busy = 0;
        foreach (env.sb.pending[i])
          if (env.sb.pending[i].sb_addr == addr && env.sb.pending[i].expect_record) busy = 1;
        if (busy) begin
          env.cycles(20);
          waited += 20;
        end
      end while (busy && waited < 400000);
      if (busy) tb_error($sformatf("stimulus: buffer %h still in use after %0d cycles", addr, waited));
    endtask

    task make_single(xf_target_t t);
      tb_job j;
      int    slot = -1;
      int    bank;
      int    prefer = 0;
      if (t.kind == STORED) begin
        make_stored(t);
        return;
      end
      // a retransmission for an unhit read error bin, a new process for an
      // unhit flush header error bin
      if (t.code inside {ST_DECODED, ST_DEADLINE, ST_BANK_INVALID} &&
          want_event(EV_READ_ERROR, t.code))
        prefer = 1;
      if (t.code inside {ST_NO_DATA, ST_LENGTH_ERROR} && want_event(EV_WRITE_HEADER, t.code))
        prefer = -1;
      if (t.marked) begin
        j = marked_job();
        draw_format(j, t.format);
      end else begin
        j = pool_job(t.format, slot, prefer);
      end
      draw_termination(j, t.term);
      choose_bank(t.image, t.code == ST_BANK_INVALID ? 0 : t.code == ST_DECODED ||
                  t.code == ST_DEADLINE ? 1 : -1, bank);
      j.ofs_bank = bank;
      draw_deadline(j, t.code);
      realize(j, t.code);
      if (!t.marked && (want_buffer_error(j, t.code) ||
                        rng.chance(!j.new_data ? 90 : t.code == ST_DECODED ? 20 : 50)))
        draw_buffer_error(j, t.code);
      arm_events(j, t.code);
      plan(j, t);
      submit(j, t.code);
      if (slot >= 0 && t.code != ST_INVALID) begin
        pool_last[slot] = j;
        pool_stored[slot] = 0;
      end
    endtask

    // A leader, then two half jobs meant to pair: a planted pair of two
    // codeblocks of one transport block, or two unmarked half jobs. With a
    // DEADLINE_SKIP target the first is skipped and the second decodes.
    task make_pair(xf_target_t t, xf_target_t second);
      tb_job lead, a, b;
      int    bank, lead_bank;
      int    c = context_turn;
      // The leader's bank first, since its load could change the pair's bank.
      choose_bank(rng.range(0, 1), 1, lead_bank);
      choose_bank(t.image, 1, bank);
      // A pair forms only when its second job is loaded by the time the first
      // can start, so the walk gives a pair bin that it tries again a leader
      // of 12 iterations more.
      lead = env.leader_job(rng.range(8, 12) + (walk && tries.exists(target_name(t)) ? 12 : 0));
      draw_format(lead, rng.range(0, 1));
      lead.ofs_bank = lead_bank;
      if (t.marked) begin
        tb_transport x = env.transport(TBG_PAIR, rng.range(0, env.group_size(TBG_PAIR) - 1));
        int          r = rng.range(0, x.count - 2);
        context_turn = (context_turn + 1) % TB_CONTEXTS;
        a = env.tb_codeblock(x, r, c);
        b = env.tb_codeblock(x, r + 1, c);
        a.want_tb_flags = -1;
        b.want_tb_flags = -1;
        context_tb[c] = x;
        context_next[c] = r + 2;
      end else begin
        int zc;
        do zc = env.pick_zc(); while (zc > HALF_LANES);
        a = env.half_job(rng.range(1, 2), zc, bank);
        b = env.partner(a);
      end
      draw_format(a, t.format);
      draw_format(b, second.format);
      if (t.kind == STORED) stored_of(a, bank, a);
      if (second.kind == STORED) stored_of(b, bank, b);
      draw_termination(a, t.term);
      draw_termination(b, second.term);
      a.ofs_bank = bank;
      b.ofs_bank = bank;
      a.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      b.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      if (t.code == ST_DEADLINE) a.deadline = env.timer.time_at(env.sys.cycle) + rng.range(0, 60);
      else if (second.code == ST_DEADLINE) b.deadline = env.timer.time_at(env.sys.cycle) + rng.range(0, 60);
      if (env.host.pair_disable) env.host.set_pair_disable(0);
      submit(lead, ST_DECODED);
      plan(a, t);
      pair_member = 1;
      submit(a, t.code);
      if (t.code == ST_DEADLINE) second.code = ST_DECODED;
      plan(b, second);
      pair_member = 2;
      submit(b, second.code);
      pair_member = 0;
      count("planted_pair");
    endtask

    // -------------------------------------------------------------------------
    // Stored jobs
    // -------------------------------------------------------------------------
    // The model's header at the writer's buffer, as the jobs posted so far
    // leave it, checked for a stored job with the writer's geometry and table
    function bit header_usable(tb_job writer);
      tb_job        probe = new(0, writer.bg, writer.zc);
      logic [255:0] header;
      probe.ncb = writer.ncb;
      probe.filler = writer.filler;
      env.same_table(probe, writer);
      for (int b = 0; b < 32; b++) header[8*b+:8] = 8'(sk_model_sb_get(writer.sb_addr, b));
      return probe.header_verdict(header) == HDR_USABLE;
    endfunction

    // The last stream job on a pool buffer of the format whose header a
    // stored job can use, or else a new process on a pool buffer on the
    // bank given, posted now
    task pool_writer(int format, int bank, output tb_job writer, output int slot);
      int    usable[$];
      tb_job fresh;
      foreach (pool[p])
        if (pool_last.exists(p) && pool_last[p].sb_format == format &&
            !(pool_stored.exists(p) && pool_stored[p]) && header_usable(pool_last[p]))
          usable.push_back(p);
      if (usable.size() > 0) begin
        slot = usable[rng.range(0, usable.size() - 1)];
        writer = pool_last[slot];
        return;
      end
      slot = rng.range(0, pool.size() - 1);
      fresh = env.random_job();
      draw_length(fresh);
      draw_format(fresh, format);
      draw_termination(fresh, rng.range(0, 2));
      noise(fresh);
      fresh.sb_addr = pool[slot];
      fresh.name = "stored job's writer";
      fresh.ofs_bank = bank;
      submit(fresh, ST_DECODED);
      pool_last[slot] = fresh;
      pool_stored[slot] = 0;
      writer = fresh;
      count("stored_writer");
    endtask

    // The stream job j is posted unmarked on its own buffer, with a valid
    // bank and no deadline, and s is a stored job on that buffer with the
    // marking j had.
    task stored_of(tb_job j, int bank, output tb_job s);
      bit          mark = j.tb_mark;
      int          context_id = j.tb_context;
      int          index = j.cb_index;
      int          total = j.cb_count;
      tb_transport transport = j.transport;
      int          part = j.part_index;
      string       name = j.name;
      j.tb_mark = 0;
      j.tb_context = 0;
      j.cb_index = 0;
      j.cb_count = 0;
      j.transport = null;
      j.part_index = -1;
      j.want_tb_flags = -1;
      j.ofs_bank = bank;
      j.deadline = 64'hFFFF_FFFF_FFFF_FFFF;
      j.name = {j.name, " writer"};
      submit(j, ST_DECODED);
      s = env.stored_job(j);
      s.tb_mark = mark;
      s.tb_context = context_id;
      s.cb_index = index;
      s.cb_count = total;
      s.transport = transport;
      s.part_index = part;
      s.want_tb_flags = -1;
      s.name = {name, " stored"};
      count("stored_writer");
    endtask

    // One descriptor rule broken. A stored job asks for new data in place of
    // the qm and e rule, which does not apply to it. Rule 7 traces the job
    // to an unaligned address.
    function void break_rule(tb_job j);
      string kind = KIND_NAMES[j.stored];
      bit    unaligned = want_trace($sformatf("xft_%s_unaligned", kind));
      bit    aligned = want_trace(trace_bin_name(j.stored, ST_INVALID));
      int    rule = trace_jobs && (unaligned || (!aligned && rng.chance(25))) ? 7 :
                    rng.range(0, j.tb_mark ? 6 : 5);
      if (rule == 5 && !j.nibbles()) rule = j.stored ? 1 : 4;
      case (rule)
        0: j.zc = 17;
        1: begin
          if (j.stored) begin
            j.new_data = 1;
          end else begin
            j.qm = 4;
            j.e  = 4 * (j.e / 4 > 0 ? j.e / 4 : 1) + 2;
          end
        end
        2: begin
          if (j.max_iter > 30) j.max_iter = 30;
          j.min_iter = j.max_iter + 1;
        end
        3: j.max_iter = 33 + rng.range(0, 30);
        4: j.sb_addr = j.sb_addr + 64 * rng.range(1, 7);
        5: j.sb_levels[3] = j.sb_levels[2];
        7: begin
          j.trace = 1;
          j.trace_addr = fresh_area() + rng.range(1, TRACE_BYTES - 1);
        end
        default: j.cb_index = j.cb_count + rng.range(0, 3);
      endcase
    endfunction

    // A buffer that the stored job cannot use: a read error on a beat of a
    // usable buffer (cause 0), another format (1) or other levels (2). A
    // header found unusable for the read error gives NO_BUFFER by itself.
    task no_buffer(tb_job j, int cause, int format);
      longint unsigned a;
      int              data = j.nibbles() ? (j.ncb + 63) / 64 : (j.ncb + 31) / 32;
      if (cause == 1) begin
        draw_format(j, format);
        j.name = {j.name, " other format"};
        return;
      end
      if (cause == 2) begin
        sb_table_t levels = j.sb_levels;
        for (int tries = 0; tries < 8 && levels == j.sb_levels; tries++) begin
          int i = rng.range(1, SB_LEVELS - 1);
          levels[i] = rng.chance(50) ? levels[i] + 1 : levels[i] - 1;
          if (levels[i] > MAG_MAX || !sb_table_valid(levels)) levels = j.sb_levels;
        end
        if (levels == j.sb_levels) env.level_table(levels[1] == 1 ? "high" : "low", levels);
        j.sb_levels = levels;
        j.name = {j.name, " other levels"};
        return;
      end
      wait_buffer(j.sb_addr);
      if (j.header_verdict(env.dram.read_beat(j.sb_addr)) != HDR_USABLE) begin
        j.name = {j.name, " unusable header"};
        return;
      end
      a = j.sb_addr + 32 * (rng.chance(20) ? 0 : rng.range(1, data));
      env.dram.error_at(a, a + 31, 0, 1);
      j.read_error = a == j.sb_addr ? RERR_HEADER : RERR_DATA;
      j.name = {j.name, " read error"};
      tag_job(j, EV_READ_ERROR);
      count("stored_read_error");
    endtask

    // A stored job alone: on a pool buffer whose last job is a stream job, or
    // marked, on the buffer of an unmarked writer of its codeblock posted
    // just ahead of it. A NO_BUFFER target takes a writer of the other format
    // when its cause is the format. A writer posted just ahead takes the
    // other bank when that one is valid, since with the same bank it would
    // pair with the stored job.
    task make_stored(xf_target_t t);
      tb_job j, writer;
      int    slot = -1;
      int    bank, writer_bank;
      int    cause = 0;
      int    writer_format = t.format;
      if (t.code == ST_NO_BUFFER) begin
        cause = rng.range(0, t.format == SB_FORMAT_NIBBLE ? 2 : 1);
        if (want_event(EV_READ_ERROR, ST_NO_BUFFER)) cause = 0;
        if (cause == 1) writer_format = 1 - t.format;
      end
      choose_bank(t.image, t.code == ST_BANK_INVALID ? 0 : t.code == ST_DECODED ||
                  t.code == ST_DEADLINE ? 1 : -1, bank);
      writer_bank = bank_valid[1-bank] ? 1 - bank : bank;
      if (t.marked) begin
        tb_job m = marked_job();
        draw_format(m, writer_format);
        stored_of(m, writer_bank, j);
      end else begin
        pool_writer(writer_format, writer_bank, writer, slot);
        j = env.stored_job(writer);
      end
      draw_termination(j, t.term);
      j.ofs_bank = bank;
      draw_deadline(j, t.code);
      if (t.code == ST_INVALID) begin
        break_rule(j);
        j.name = {j.name, " invalid"};
      end
      if (t.code == ST_NO_BUFFER) no_buffer(j, cause, t.format);
      arm_events(j, t.code);
      plan(j, t);
      submit(j, t.code);
      if (slot >= 0) pool_stored[slot] = 1;
      if (t.code == ST_NO_BUFFER) events_while_queued(j);
    endtask

    // A NO_BUFFER job has no decode of its own, so a time load or a bank load
    // meets it only while an earlier decode runs on. Wait for such a decode
    // while the job has no record, then try both events once.
    task events_while_queued(tb_job j);
      int waited = 0;
      while (!j.recorded && !j.dropped && waited < 20000) begin
        tb_job running = env.sb.decode_job;
        if (running != null && surely_running(running, 40)) begin
          time_backward();
          busy_reload();
          return;
        end
        env.cycles(20);
        waited += 20;
      end
    endtask

    // -------------------------------------------------------------------------
    // Submission, strays and the no-data timeout
    // -------------------------------------------------------------------------
    task submit(tb_job j, int code);
      bit    stray;
      bit    armed = events_armed;
      tb_job lead = events_lead;
      events_armed = 0;
      events_lead = null;
      draw_trace(j, code);
      job_code[j.job_id] = code;
      stray = j.send_packet && ((pair_member == 0 && (want_event(EV_STRAY, code) || want_stray())) ||
                                rng.chance(5));
      job_image[j.job_id] = bank_format[j.ofs_bank];
      if (!job_events.exists(j.job_id)) job_events[j.job_id] = 0;
      if (stray) begin
        submit_after_stray(j);
      end else begin
        env.submit_and_send(j);
      end
      if (!j.stored) begin
        if (j.send_packet) trailing.delete();
        else trailing.push_back(j);
      end
      if (armed && lead != null) queue_events(j, code, lead);
      if (trailing.size() > 0 && (want_timeout() || rng.chance(35))) wait_timeout();
    endtask

    // A stray packet reaches an unhit bin: a job that waits for its record,
    // or the job about to be submitted, whose code has the stray bin unhit.
    // The walk sends none of its own with a job of a planted pair, since the
    // wait for the descriptor read could let the first job start alone.
    function bit want_stray();
      if (!walk) return 0;
      foreach (env.sb.pending[i]) begin
        tb_job p = env.sb.pending[i];
        if (open_job(p) && job_code.exists(p.job_id) && want_event(EV_STRAY, job_code[p.job_id]))
          return 1;
      end
      return 0;
    endfunction

    // a job without a packet whose code has the timeout bin unhit
    function bit want_timeout();
      if (!walk) return 0;
      foreach (trailing[i])
        if (open_job(trailing[i]) && want_event(EV_TIMEOUT, job_code[trailing[i].job_id])) return 1;
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Events steered by the walk
    // -------------------------------------------------------------------------
    // A job of a code whose events between jobs (time loads, bank loads,
    // strays) have unhit bins is posted behind a leader of 8 to 12 iterations
    // whose min_iter equals its max_iter, on a valid bank, so that it waits
    // for its record, which follows the leader's in job order, while the
    // leader's decode surely runs on (section 18.3). Returns null when no
    // bank is valid, or when the code wants none of these events.
    task post_leader(int code, output tb_job lead);
      int valid[$];
      lead = null;
      if (!walk || queue_wants(code) == 0) return;
      for (int b = 0; b < 2; b++) if (bank_valid[b]) valid.push_back(b);
      if (valid.size() == 0) return;
      lead = env.leader_job(rng.range(8, 12));
      lead.min_iter = lead.max_iter;
      draw_format(lead, rng.range(0, 1));
      lead.ofs_bank = valid[rng.range(0, valid.size() - 1)];
      lead.name = "events leader";
      submit(lead, ST_DECODED);
      count("events_leader");
    endtask

    // With the job j posted behind the leader: once the leader's decode
    // surely runs on, a load into its bank (in use), a load into the other
    // bank when no decode on it can run (not in use), a backward time load
    // and a forward one, each when its bin for the code is unhit and j still
    // waits for its record. The time loads come last, since a decode no
    // longer surely runs after one. A job without a packet then meets a
    // stray with a job posted after it, unless it is to end by the timeout.
    task queue_events(tb_job j, int code, tb_job lead);
      int wants = queue_wants(code);
      int waited = 0;
      int other = 1 - lead.ofs_bank;
      bit idle = 1;
      while (open_job(j) && open_job(lead) && !surely_running(lead, 200) && waited < 60000) begin
        env.cycles(10);
        waited += 10;
      end
      if (!open_job(j) || !surely_running(lead, 200)) begin
        count("events_leader_missed");
        return;
      end
      if (wants[EV_RELOAD_BUSY]) begin
        load_bank(lead.ofs_bank, bank_format[lead.ofs_bank], bank_valid[lead.ofs_bank],
                  !bank_quiet(lead.ofs_bank) || rng.chance(30));
        count("steered_reload_busy");
      end
      foreach (env.sb.pending[i])
        if (env.sb.pending[i].ofs_bank == other &&
            (maybe_running(env.sb.pending[i]) || surely_running(env.sb.pending[i], 4)))
          idle = 0;
      if (wants[EV_RELOAD_IDLE] && idle && open_job(j)) begin
        load_bank(other, bank_format[other], bank_valid[other], !bank_quiet(other) || rng.chance(30));
        count("steered_reload_idle");
      end
      if (wants[EV_TIME_BACKWARD] && open_job(j) && surely_running(lead, 40)) begin
        time_backward();
        count("steered_time_backward");
      end
      if (wants[EV_TIME_FORWARD] && open_job(j)) begin
        time_forward();
        count("steered_time_forward");
      end
      if (wants[EV_STRAY] && !j.send_packet && open_job(j) && open_job(lead) &&
          !want_event(EV_TIMEOUT, code)) begin
        tb_job carrier = env.leader_job(rng.range(2, 4));
        draw_format(carrier, rng.range(0, 1));
        carrier.ofs_bank = lead.ofs_bank;
        carrier.name = "stray carrier";
        submit(carrier, ST_DECODED);
        count("steered_stray_carrier");
      end
    endtask

    // A stray packet is drained only while a job awaits data and every
    // descriptor is fetched, so the job is submitted, its descriptor read,
    // and then the stray is sent ahead of the job's own packet.
    task submit_after_stray(tb_job j);
      tb_packet    stray = new();
      logic [31:0] head;
      int          waited = 0;
      bit          queued;
      int          beats = rng.range(1, 4);
      env.host.submit(j);
      do begin
        env.cycles(40);
        waited += 40;
        env.host.read(REG_DRING_HEAD, head);
      end while (head != env.host.tail && waited < 200000);
      stray.tid = 16'hF000 + rng.range(0, 4095);
      for (int b = 0; b < beats; b++) begin
        stray.data.push_back({8{32'(rng.range(0, 32'h7FFF_FFFF))}});
        stray.last.push_back(1'b0);
      end
      stray.last[stray.last.size()-1] = 1'b1;
      env.source.send_raw(stray);
      env.source.send(j);
      tag_pending(EV_STRAY);
      count("stray");
      strays_since_reset++;
      last_stray = env.sys.cycle;
      waited = 0;
      do begin
        queued = 0;
        foreach (env.source.queue[i]) if (env.source.queue[i] == stray) queued = 1;
        if (queued) begin
          env.cycles(20);
          waited += 20;
        end
      end while (queued && waited < 200000);
      tb_check(!queued, "stray packet never left the source");
    endtask

    // No packet follows, so the jobs without one end by the timeout.
    task wait_timeout();
      tb_job ended[$] = trailing;
      int    waited = 0;
      bit    open;
      do begin
        open = 0;
        foreach (ended[i]) if (!ended[i].recorded && !ended[i].dropped) open = 1;
        if (open) begin
          env.cycles(50);
          waited += 50;
        end
      end while (open && waited < 300000);
      tb_check(!open, $sformatf("jobs without a packet not ended %0d cycles into a pause", waited));
      foreach (ended[i]) if (ended[i].recorded) tag_job(ended[i], EV_TIMEOUT);
      count("nodata_timeout_pause");
      trailing.delete();
    endtask

    // -------------------------------------------------------------------------
    // Traces
    // -------------------------------------------------------------------------
    function longint unsigned fresh_area();
      longint unsigned area = trace_area(next_area);
      next_area = (next_area + 1) % TRACE_AREAS;
      area_ruled.delete(area);
      return area;
    endfunction

    // About half the jobs are traced, each to an area of its own or, one in
    // ten, to the area of the traced job before it. One untraced job in four
    // carries junk in dw12 and dw13. A trace write error on the first or last
    // beat, or a slow write response, is planted only on an area of its own
    // and only for a job that writes a trace. Errors come more often for the
    // codes that the walk reaches least.
    //
    // The walk traces a job, leaves it untraced with junk, shares an area or
    // plants a write error whenever that reaches a trace or event bin that
    // the run has not hit.
    function void draw_trace(tb_job j, int code);
      bit shared;
      bit want_first = want_event(EV_TRACE_FIRST, code);
      bit want_last = want_event(EV_TRACE_LAST, code);
      bit want_shared = code != ST_INVALID && want_trace("xft_shared_area");
      if (!trace_jobs || j.trace) return;
      if (!(want_traced(j, code) || want_first || want_last || want_shared || rng.chance(50)))
      begin
        if ((code != ST_INVALID && want_trace($sformatf("xft_%s_ignored_addr", KIND_NAMES[j.stored])))
            || rng.chance(25))
          j.trace_addr = {8'(rng.range(0, 255)), 16'(rng.range(0, 65535)), 9'(rng.range(0, 511)),
                          7'(rng.range(1, 127))};
        return;
      end
      j.trace = 1;
      shared = last_area_known && !area_ruled.exists(last_area) && (want_shared || rng.chance(10));
      j.trace_addr = shared ? last_area : fresh_area();
      last_area = j.trace_addr;
      last_area_known = 1;
      if (shared || code == ST_INVALID) return;
      if (want_first || want_last || rng.chance(code == ST_DECODED ? 15 : 40)) begin
        bit              last = want_first != want_last ? want_last : rng.chance(50);
        longint unsigned beat = j.trace_addr + (last ? BEAT_BYTES * (TRACE_BEATS - 1) : 0);
        env.dram.error_at(beat, beat + BEAT_BYTES - 1, 1, 1);
        area_ruled[j.trace_addr] = 1;
        tag_job(j, last ? EV_TRACE_LAST : EV_TRACE_FIRST);
        count(last ? "trace_error_last" : "trace_error_first");
      end else if (rng.chance(5)) begin
        env.dram.latency_at(j.trace_addr, j.trace_addr + TRACE_BYTES - 1, 1,
                            rng.range(5000, 15000));
        area_ruled[j.trace_addr] = 1;
        count("trace_slow_response");
      end
    endfunction

    // A job whose trace would reach a trace bin that the run has not hit:
    // its own code and kind, or for a DECODED job a side bin of its pairing
    // and, in a planted pair, the bins of pairs with one or both traced.
    function bit want_traced(tb_job j, int code);
      bit pair = pair_member != 0;
      if (!walk || !trace_jobs) return 0;
      if (job_bin_allowed(j.stored, 0, code) && want_trace(trace_bin_name(j.stored, code))) return 1;
      if (code == ST_DECODED && !pair &&
          (want_trace(side_bin_name(0, SIDES_LOWER)) || want_trace(side_bin_name(0, SIDES_UPPER)) ||
           want_trace(side_bin_name(0, SIDES_FULL))))
        return 1;
      if (pair && (want_trace(side_bin_name(1, SIDES_LOWER)) || want_trace(side_bin_name(1, SIDES_UPPER))))
        return 1;
      if (pair_member == 1 && (want_trace("xft_pair_one_traced") || want_trace("xft_pair_both_traced")))
        return 1;
      if (pair_member == 2 && want_trace("xft_pair_both_traced")) return 1;
      return 0;
    endfunction

    function bit in_ring(longint unsigned addr);
      return addr >= env.host.cring_base && addr < env.host.cring_base + 32 * env.host.cring_size;
    endfunction

    function bit in_trace(longint unsigned addr);
      return addr >= trace_area(0) && addr < trace_area(TRACE_AREAS);
    endfunction

    // CTRL.count_clear, aimed at the write response of a record that is due,
    // so that a clear and a record event can meet in one cycle. The access
    // phase comes two cycles after the wait ends. A clear never follows a
    // stray closely, since STRAY_COUNT counts the stray when it is drained.
    task count_clear();
      longint unsigned lo = env.host.cring_base;
      longint unsigned hi = lo + 32 * env.host.cring_size;
      longint          due = -1;
      int              waited = 0;
      bit              record_met = 0;
      if (last_stray >= 0 && env.sys.cycle - last_stray < 2000) return;
      while (due < 0 && waited < 2000) begin
        foreach (env.dram.b_q[i]) begin
          tb_txn_t t = env.dram.b_q[i];
          if (t.id == AXI_ID_CPL && t.addr >= lo && t.addr < hi && !t.err &&
              t.due > env.sys.cycle + 2 && (due < 0 || t.due < due))
            due = t.due;
        end
        if (due < 0) begin
          @(posedge env.sys.clk);
          waited++;
        end
      end
      while (due >= 0 && env.sys.cycle < due - 2) @(posedge env.sys.clk);
      env.host.write(REG_CTRL, env.host.ctrl_value | (1 << CTRL_COUNT_CLEAR));
      strays_since_reset = 0;
      for (int i = env.dram.log.size() - 1;
           i >= 0 && env.dram.log[i].cycle >= env.host.access_cycle; i--) begin
        tb_axi_event_t e = env.dram.log[i];
        if (e.kind == LOG_B && e.id == AXI_ID_CPL && in_ring(e.addr) && !e.err &&
            e.cycle == env.host.access_cycle)
          record_met = 1;
      end
      tb_note($sformatf("XFEAT count_clear in cycle %0d%s", env.host.access_cycle,
                        record_met ? ", with a record event" : ""));
      count("count_clear");
      clear_cycles.push_back(env.host.access_cycle);
      if (record_met) point("count_clear_record");
    endtask

    // A clear in a cycle that BUSY_CYCLES counts, by the window of a decoded
    // job's decode start ("Decode timing", section 10.3). Only recorded jobs
    // give both ends of the window.
    function void count_busy_clears();
      foreach (clear_cycles[k]) begin
        longint c = clear_cycles[k];
        foreach (env.sb.finished[i]) begin
          tb_job j = env.sb.finished[i];
          if (j.decode_cycle < 0 || j.finish_cycle < 0 || j.record_raw[19:16] != ST_DECODED) continue;
          if (c >= j.decode_cycle + BUSY_DELAY && c < j.finish_cycle + BUSY_DELAY) begin
            point("count_clear_busy");
            break;
          end
        end
      end
    endfunction

    // Jobs past their TLAST whose record address is not yet issued are in
    // the record writer's queue or wait to enter it, so four of them while a
    // trace lacks its write response mean a full queue. Record writes count
    // from the last reset, and a record read by the host leaves the
    // scoreboard's pending list. The TLAST of each job is taken at the port,
    // because the scoreboard matches a packet to its job only at the record.
    task watch_queue();
      forever begin
        @(posedge env.sys.clk);
        if (env.sys.rst_n && env.sink.vif.tvalid && env.sink.vif.tready && env.sink.vif.tlast)
          tlast_at[int'(env.sink.vif.tuser[15:0])] = env.sys.cycle;
        while (log_seen < env.dram.log.size()) begin
          tb_axi_event_t e = env.dram.log[log_seen];
          log_seen++;
          if (e.id != AXI_ID_CPL) continue;
          if (e.kind == LOG_AW && in_ring(e.addr)) ring_writes++;
          if (e.kind == LOG_AW && in_trace(e.addr)) traces_open++;
          if (e.kind == LOG_B && in_trace(e.addr)) traces_open--;
        end
        if (traces_open > 0) check_queue();
        else queue_full = 0;
      end
    endtask

    function void check_queue();
      int  issued = ring_writes - (env.sb.records - records_before);
      int  waiting = 0;
      bit  full;
      foreach (env.sb.pending[i]) begin
        tb_job j = env.sb.pending[i];
        if (i >= issued && tlast_at.exists(j.job_id) && env.sys.cycle - tlast_at[j.job_id] >= 4)
          waiting++;
      end
      full = waiting >= TRACE_QUEUE_DEPTH;
      if (full && !queue_full) begin
        tb_note($sformatf("XFEAT record writer queue full, %0d jobs past their packet", waiting));
        point("trace_queue_full");
      end
      queue_full = full;
    endfunction

    // -------------------------------------------------------------------------
    // Reset in mid-traffic
    // -------------------------------------------------------------------------
    task mid_reset(output bit placed);
      int span = 32 * (1 + (66 * ZC_MAX + 31) / 32);
      placed = 1;
      if (withdraw) begin
        reset_at_waiting_beat(placed);
        if (!placed) return;
      end else begin
        env.cycles(rng.range(0, 3000));
        tb_note($sformatf("XFEAT reset with %0d jobs outstanding", env.sb.outstanding()));
        env.reset_first_access(rng.range(2, 12));
      end
      count("reset");

      // the model dropped every job, and buffers are taken as memory holds them
      foreach (env.sb.finished[i]) env.sb.finished[i].handle = -1;
      env.dram.rules.delete();
      env.dram.lat_rules.delete();
      area_ruled.delete();
      log_seen = env.dram.log.size();
      ring_writes = 0;
      records_before = env.sb.records;
      traces_open = 0;
      queue_full = 0;
      tlast_at.delete();
      trailing.delete();
      strays_since_reset = 0;
      for (int c = 0; c < TB_CONTEXTS; c++) context_tb[c] = null;
      foreach (pool[p]) begin
        for (int i = 0; i < span; i++) sk_model_sb_set(pool[p], i, env.dram.read_byte(pool[p] + i));
        env.sb.adopt_buffer(pool[p], span);
      end
      env.host.init(nodata_timeout);
      load_bank(0, rng.range(0, 1), 1);
      load_bank(1, rng.range(0, 1), 1);
    endtask

    // The source's beat, offered and not taken in the cycle that ended at
    // this rising edge, waits on rate recovery: it is a later beat of its
    // packet, or the first beat of the ingest head's packet 16 cycles or more
    // after the head's descriptor came, which is held only for a free
    // deinterleave store (Interface Specification, section 9.2).
    function bit waits_on_store();
      tb_packet p = env.source.current;
      if (!env.source.waiting() || p == null || p.job == null) return 0;
      if (env.source.current_beat > 0) return 1;
      return env.head_waits_on_store(p.job, env.sys.cycle);
    endfunction

    // The reset of reset_first_access in a cycle a whose cycle a - 1 has the
    // source's beat waiting (s_llr_tvalid 1, s_llr_tready 0), on rate
    // recovery in most resets, after a drawn number of earlier such cycles.
    // With no packet queued, or no such cycle in WITHDRAW_SEARCH cycles, the
    // reset is not placed and the caller tries again after the next job.
    // Each placed reset draws whether the source withdraws the beat in cycle
    // a, and the last one of the run withdraws when none before it has.
    // Interface Specification, section 3.1, holds s_llr_tready low in cycle
    // a, so the withdrawal loses no transfer.
    task reset_at_waiting_beat(output bit placed);
      bit     any_wait;
      bit     on_store;
      int     skip;
      int     seen = 0;
      int     searched = 0;
      int     length;
      bit     withdrawing;
      int     beat;
      int     outstanding;
      longint first;
      string  wait_kind = "held";
      string  action = "s_llr_tvalid held";
      placed = 0;
      if (env.source.queue.size() == 0) return;
      any_wait = rng.chance(WITHDRAW_ANY_PERCENT);
      skip = rng.range(0, WITHDRAW_SKIP);
      forever begin
        @(posedge env.sys.clk);
        searched++;
        on_store = waits_on_store();
        if (on_store || (any_wait && env.source.waiting())) begin
          seen++;
          if (seen > skip && !env.host.apb_busy) break;
        end
        if (searched >= WITHDRAW_SEARCH || env.source.queue.size() == 0) begin
          tb_note($sformatf("XFEAT reset put off, %0d of %0d waiting cycles in %0d cycles", seen,
                            skip + 1, searched));
          return;
        end
      end
      placed = 1;
      beat = env.source.current_beat;
      if (on_store) wait_kind = "waiting on rate recovery";
      length = rng.range(2, 12);
      withdrawing = rng.chance(WITHDRAW_PERCENT) || (resets_left == 1 && withdrawn_resets == 0);
      if (withdrawing) action = "s_llr_tvalid low from cycle a";

      // rst_n low at the falling edge that starts cycle a
      env.host.apb_busy = 1;
      outstanding = env.sb.outstanding();
      env.assert_reset();
      if (withdrawing) env.source.withdraw();
      first = env.sys.cycle;
      tb_note($sformatf("XFEAT reset with %0d jobs outstanding, rst_n low for %0d cycles from cycle %0d, beat %0d %s, %s",
                        outstanding, length, first, beat, wait_kind, action));
      @(posedge env.sys.clk);
      tb_check(env.source.vif.tvalid === (withdrawing ? 1'b0 : 1'b1),
               $sformatf("stimulus: s_llr_tvalid %b in cycle %0d, expected %b", env.source.vif.tvalid,
                         first, !withdrawing));
      waiting_resets++;
      if (withdrawing) withdrawn_resets++;
      if (withdrawing && on_store) withdrawn_on_store++;
      repeat (length - 1) @(negedge env.sys.clk);
      env.first_cycle_status_read();
      env.host.service_on = 1;
    endtask

    // -------------------------------------------------------------------------
    // End of run
    // -------------------------------------------------------------------------
    task final_checks();
      logic [31:0] value;
      env.host.read(REG_STRAY_COUNT, value);
      tb_check(value == strays_since_reset,
               $sformatf("STRAY_COUNT %0d, expected %0d", value, strays_since_reset));
      foreach (env.dram.rules[i])
        tb_check(env.dram.rules[i].count == 0,
                 $sformatf("error response at %h to %h never given", env.dram.rules[i].lo,
                           env.dram.rules[i].hi));
    endtask

    // The bins of a run without the walk or with resets at a waiting beat are
    // printed under a tag of their own, so that cover_summary requires them
    // of the plain walk runs alone.
    function void report();
      int    job_bins = 0, job_seen = 0, event_bins = 0, event_seen = 0;
      int    trace_seen, trace_bins_total;
      string tag = walk && !withdraw ? "COVER" : "COVER_INDEPENDENT";
      string mode = walk ? "walk" : "independent draws";
      foreach (env.sb.finished[i]) begin
        tb_job j = env.sb.finished[i];
        int    code = int'(j.record_raw[19:16]);
        int    term = !j.et_enable ? TERM_OFF : j.et_layer ? TERM_LAYER : TERM_ITERATION;
        int    events = job_events.exists(j.job_id) ? job_events[j.job_id] : 0;
        int    image = job_image.exists(j.job_id) ? job_image[j.job_id] : 0;
        string name;
        if (code >= CODES) continue;
        name = job_bin_name(j.stored, j.sb_format, term, j.paired, j.tb_mark, image, code);
        job_hits[name] = job_hits.exists(name) ? job_hits[name] + 1 : 1;
        for (int e = 0; e < EVENTS; e++) begin
          if (!events[e]) continue;
          name = event_bin_name(e, code);
          event_hits[name] = event_hits.exists(name) ? event_hits[name] + 1 : 1;
        end
      end
      foreach (targets[i]) begin
        string name = job_bin_name(targets[i].kind, targets[i].format, targets[i].term,
                                   targets[i].paired, targets[i].marked, targets[i].image,
                                   targets[i].code);
        int unsigned n = job_hits.exists(name) ? job_hits[name] : 0;
        $display("%s %s %0d", tag, name, n);
        job_bins++;
        if (n > 0) job_seen++;
      end
      for (int e = 0; e < EVENTS; e++)
        for (int code = 0; code < CODES; code++) begin
          string name;
          int unsigned n;
          if (!event_bin_allowed(e, code)) continue;
          name = event_bin_name(e, code);
          n = event_hits.exists(name) ? event_hits[name] : 0;
          $display("%s %s %0d", tag, name, n);
          event_bins++;
          if (n > 0) event_seen++;
        end
      trace_report(tag, trace_seen, trace_bins_total);
      foreach (counts[name]) tb_note($sformatf("XFEAT %s %0d", name, counts[name]));
      if (walk) begin
        int share = 0, share_hit = 0;
        for (int n = 0; n < job_count && n < targets.size(); n++) begin
          string name = target_name(walk_target(walk_start + n));
          if (!stored_jobs && walk_target(walk_start + n).kind == STORED) continue;
          share++;
          if (job_hits.exists(name)) share_hit++;
        end
        tb_note($sformatf("XFEAT share of the walk: %0d of %0d job bins hit", share_hit, share));
      end
      tb_note($sformatf({"XFEAT %0d records, %s, job bins %0d of %0d hit, ",
                         "event bins %0d of %0d hit, trace bins %0d of %0d hit, %0d cycles"},
                        env.sb.finished.size(), mode, job_seen, job_bins, event_seen,
                        event_bins, trace_seen, trace_bins_total, env.sys.cycle));
    endfunction

    function void trace_hit(string name);
      trace_hits[name] = trace_hits.exists(name) ? trace_hits[name] + 1 : 1;
    endfunction

    // The trace bins from the records, and the cover points of the trace
    // that this test counts in every run
    function void trace_report(string tag, output int seen, output int total);
      string names[$];
      int    area_jobs[longint unsigned];
      bit    recorded[int];
      seen = 0;
      count_busy_clears();
      foreach (env.sb.finished[i]) begin
        tb_job j = env.sb.finished[i];
        int    code = int'(j.record_raw[19:16]);
        bit    unaligned = j.trace_addr[TRACE_ALIGN_W-1:0] != 0;
        if (code >= CODES) continue;
        if (j.trace) begin
          if (!(code inside {ST_DECODED, ST_INVALID})) point({"trace_", CODE_NAMES[code]});
          if (code == ST_INVALID && unaligned)
            trace_hit($sformatf("xft_%s_unaligned", KIND_NAMES[j.stored]));
          else trace_hit(trace_bin_name(j.stored, code));
          if (code == ST_DECODED) trace_hit(side_bin_name(j.paired, j.app_sides));
          if (code != ST_INVALID && !unaligned)
            area_jobs[j.trace_addr] = area_jobs.exists(j.trace_addr) ? area_jobs[j.trace_addr] + 1 : 1;
        end else if (unaligned && code != ST_INVALID) begin
          trace_hit($sformatf("xft_%s_ignored_addr", KIND_NAMES[j.stored]));
        end
        if (j.paired && j.partner != null && recorded.exists(j.partner.job_id)) begin
          if (j.trace && j.partner.trace) trace_hit("xft_pair_both_traced");
          else if (j.trace || j.partner.trace) trace_hit("xft_pair_one_traced");
        end
        recorded[j.job_id] = 1;
      end
      foreach (area_jobs[area]) if (area_jobs[area] > 1) trace_hit("xft_shared_area");

      trace_bins(names);
      total = names.size();
      foreach (names[i]) begin
        int unsigned n = trace_hits.exists(names[i]) ? trace_hits[names[i]] : 0;
        $display("%s %s %0d", tag, names[i], n);
        if (n > 0) seen++;
      end
      foreach (TRACE_POINT_NAMES[i])
        $display("COVER %s %0d", TRACE_POINT_NAMES[i],
                 points.exists(TRACE_POINT_NAMES[i]) ? points[TRACE_POINT_NAMES[i]] : 0);
    endfunction
  endclass

endpackage
