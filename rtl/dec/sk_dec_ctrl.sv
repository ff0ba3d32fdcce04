// =============================================================================
// sk_dec_ctrl.sv : decode job control, pairing and hand-on
// =============================================================================
module sk_dec_ctrl
  import sk_pkg::*;
#(
    localparam int REL_W = 16
) (
    input logic clk,
    input logic rst_n,

    // job stages
    sk_job_if.dst job_in,
    sk_job_if.src job_out,

    // pairing off (CTRL.pair_disable)
    input logic pair_disable,

    // deadline scheduler
    sk_cap_if.decoder cap_link,

    // hard-decision buffers
          sk_hd_if.decoder             hd,
    input logic                        hd_wr_valid,
    input sides_t                      hd_wr_sides,
    input logic            [COL_W-1:0] hd_wr_col,
    input logic            [LANES-1:0] hd_wr_bits,

    // APP half banks
    output logic        dec_acquire,
    output sides_t      dec_sides,
    output bank_index_t dec_index,
    output logic        dec_release,
    output sides_t      wr_sides,

    // offset banks
    input  logic [1:0] ofs_valid,
    input  logic [1:0] ofs_pending,
    output logic       lock_valid,
    output logic       lock_bank,

    // layer scheduler
    output logic              sched_start,
    output logic              sched_stop,
    output logic              sched_stop_next,
    output logic              job_bg,
    output logic [ SET_W-1:0] job_set,
    output logic [  ZC_W-1:0] job_zc,
    output logic [ ROW_W-1:0] job_rows,
    output logic [ITER_W-1:0] job_cap,
    output logic [ REL_W-1:0] job_period,
    input  logic              sched_busy,

    // row flags, per side
    input logic   row_done,
    input sides_t row_parity_ok,
    input sides_t row_no_flip,

    // job on each side, for the write monitor
    output logic [SIDES-1:0][JOB_ID_W-1:0] side_job_id,

    // trace counts and busy window
    output logic   [LANES-1:0] lane_mask,
    output logic               job_full,
    output sides_t             trace_finish,
    output logic               decode_busy
);
  import sk_sched_pkg::*;

  localparam int QUEUE_DEPTH = 2;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOT_A = 0;
  localparam int SLOT_B = 1;

  typedef enum logic [2:0] {
    S_IDLE,
    S_CHECK,
    S_RELEASE,
    S_RUN,
    S_DRAIN,
    S_OUT
  } state_e;

  state_e               state;

  // ===========================================================================
  // Loaded queue
  // ===========================================================================
  // Every job from the load stage passes through here in job order, loaded
  // or not, so the entry behind the head is always the next job.
  job_t                 queue   [QUEUE_DEPTH];
  logic   [COUNT_W-1:0] count;
  logic                 push;
  logic                 pop_one;
  logic                 pop_two;
  job_t                 head;
  job_t                 next;

  assign job_in.ready = rst_n && (count < COUNT_W'(QUEUE_DEPTH));
  assign push         = job_in.valid && job_in.ready;
  assign head         = queue[0];
  assign next         = queue[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + COUNT_W'(push) - COUNT_W'(pop_one) - COUNT_W'({pop_two, 1'b0});
    end
  end

  // entry 0 is the oldest
  always_ff @(posedge clk) begin
    if (pop_two) begin
      queue[0] <= job_in.job;
    end else if (pop_one) begin
      queue[0] <= (count == COUNT_W'(2) || !push) ? queue[1] : job_in.job;
      queue[1] <= job_in.job;
    end else if (push) begin
      if (count == '0) begin
        queue[0] <= job_in.job;
      end else begin
        queue[1] <= job_in.job;
      end
    end
  end

  // ===========================================================================
  // Decode start and pair decision
  // ===========================================================================
  logic take;
  logic pass;
  logic bank_wait;
  logic bank_bad;
  logic hd_any;
  logic hd_pick;
  logic start;
  logic drop;
  logic half_head;
  logic pair_match;
  logic pair;

  assign pass = (head.status.code != ST_DECODED);
  assign bank_wait = ofs_pending[head.desc.ofs_bank];
  assign bank_bad = !ofs_valid[head.desc.ofs_bank];
  assign hd_any = |hd.free;
  assign hd_pick = !hd.free[0];

  assign start = (state == S_CHECK) && !pass && !bank_wait && !bank_bad && hd_any;

  // A job that is not decoded gives its loaded halves back without a decode.
  // One on an invalid bank still waits for a free hard-decision buffer,
  // because its record takes the time of the decode start it would have had.
  assign drop = (state == S_CHECK)
                && ((pass && (head.sides != SIDES_NONE))
                    || (!pass && !bank_wait && bank_bad && hd_any));
  assign take = (state == S_CHECK) && (pass || drop || start);

  // B pairs only if it is already queued, so A never waits for it
  assign half_head = (head.sides == SIDES_LOWER) || (head.sides == SIDES_UPPER);
  assign pair_match = (count == COUNT_W'(2)) && (next.status.code == ST_DECODED)
                      && half_head && (next.sides == ~head.sides)
                      && (head.desc.zc <= ZC_W'(HALF_LANES))
                      && (next.desc.bg == head.desc.bg) && (next.desc.zc == head.desc.zc)
                      && (next.rows == head.rows) && (next.desc.ofs_bank == head.desc.ofs_bank);
  assign pair = start && !pair_disable && pair_match;

  assign pop_one = take && !pair;
  assign pop_two = pair;

  // ===========================================================================
  // Job slots
  // ===========================================================================
  logic [JOB_SLOTS-1:0]             slot_start;
  job_t                             slot_load_job      [JOB_SLOTS];
  logic [JOB_SLOTS-1:0]             used;
  logic [JOB_SLOTS-1:0]             live;
  logic [JOB_SLOTS-1:0]             below_cap;
  logic [JOB_SLOTS-1:0][ITER_W-1:0] slot_cap;
  logic [JOB_SLOTS-1:0]             stop_next;
  logic [JOB_SLOTS-1:0]             writes;
  logic [JOB_SLOTS-1:0]             finish;
  logic [JOB_SLOTS-1:0]             drained;
  job_t                             slot_job           [JOB_SLOTS];

  logic [    REL_W-1:0]             rel;
  logic [    REL_W-1:0]             period;
  logic [    REL_W-1:0]             iter_end;
  logic [   ITER_W-1:0]             iter;
  logic                             cap_known;
  logic                             boundary;
  logic                             decide;
  logic                             row_event;
  logic                             row_wrap;
  logic [    ROW_W-1:0]             row_pos;
  logic                             decode_finish_next;
  logic                             decode_finish;
  logic                             decode_skip;
  logic                             decode_end;

  // A job found with an invalid offset bank ends here with the current time.
  // A NO_BUFFER job reports no decode fields, whatever R the load stage took
  // from a header it then rejected.
  always_comb begin
    slot_load_job[SLOT_A] = head;
    if (!pass && bank_bad) begin
      slot_load_job[SLOT_A].status.code = ST_BANK_INVALID;
      slot_load_job[SLOT_A].t_start     = cap_link.t_finish;
      slot_load_job[SLOT_A].t_finish    = cap_link.t_finish;
    end
    if (head.status.code == ST_NO_BUFFER) begin
      slot_load_job[SLOT_A].rows     = '0;
      slot_load_job[SLOT_A].iters    = '0;
      slot_load_job[SLOT_A].iter_cap = '0;
      slot_load_job[SLOT_A].stop_pos = '0;
      slot_load_job[SLOT_A].t_start  = '0;
      slot_load_job[SLOT_A].t_finish = '0;
    end
    slot_load_job[SLOT_B] = next;
  end

  assign slot_start[SLOT_A] = start;
  assign slot_start[SLOT_B] = pair;

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
    sk_dec_slot u_slot (
        .clk             (clk),
        .rst_n           (rst_n),
        .load            (take),
        .load_job        (slot_load_job[s]),
        .load_paired     (pair),
        .load_hd_buf     (hd_pick),
        .start           (slot_start[s]),
        .running         (state == S_RUN),
        .cap_valid       (cap_link.cap_valid),
        .cap             (cap_link.cap[s]),
        .skip            (cap_link.skip[s]),
        .t_start         (cap_link.t_start),
        .boundary        (boundary),
        .boundary_proceed(cap_link.proceed[s]),
        .t_finish        (cap_link.t_finish),
        .late            (cap_link.late[s]),
        .decide          (decide),
        .iter            (iter),
        .row_done        (row_event),
        .row_pos         (row_pos),
        .row_ok          (row_parity_ok & row_no_flip),
        .used            (used[s]),
        .live            (live[s]),
        .below_cap       (below_cap[s]),
        .iter_cap        (slot_cap[s]),
        .stop_next       (stop_next[s]),
        .writes          (writes[s]),
        .finish          (finish[s]),
        .drained         (drained[s]),
        .job             (slot_job[s])
    );
  end

  // The job fields common to both slots come from the queue in the start
  // cycle, where the scheduler and the offset banks sample them, and from the
  // first slot afterwards.
  // verilator lint_off UNUSEDSIGNAL
  job_t decode_job;
  // verilator lint_on UNUSEDSIGNAL

  assign decode_job = (state == S_CHECK) ? head : slot_job[SLOT_A];

  // Both slots take the pair flag and the buffer pick with their tokens.
  logic paired;
  logic hd_buf;

  assign paired = slot_job[SLOT_A].paired;
  assign hd_buf = slot_job[SLOT_A].hd_buf;

  // ===========================================================================
  // Decode timing
  // ===========================================================================
  // Both slots run the same iterations from the same start, so the iteration
  // count and its end cycle are common until the later slot stops.

  // The cycle tables are read through copies padded with zero entries to
  // every value of R, so no row count can read past their end.
  typedef logic [2**ROW_W-1:0][CYCLE_W-1:0] row_cycles_t;

  row_cycles_t period_by_rows;
  row_cycles_t tail_by_rows;

  assign period_by_rows = row_cycles_t'(P_TABLE[head.desc.bg]);
  assign tail_by_rows   = row_cycles_t'(T_TAIL_TABLE[head.desc.bg]);

  always_ff @(posedge clk) begin
    if (state == S_CHECK) begin
      period <= REL_W'(period_by_rows[head.rows]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rel <= '0;
    end else if (start) begin
      rel <= REL_W'(1);
    end else begin
      rel <= rel + 1'b1;
    end
  end

  assign boundary = (state == S_RUN) && cap_known && (|below_cap) && (rel == iter_end - REL_W'(2));
  assign decide = (state == S_RUN) && cap_known && (|live) && (rel == iter_end - REL_W'(1));

  // Schedule position of the row whose last write is in this cycle. The
  // iteration's last row falls on its decision cycle.
  assign row_event = (state == S_RUN) && cap_known && row_done;
  assign row_wrap = decide || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_pos <= '0;
    end else if (row_wrap) begin
      row_pos <= '0;
    end else if (row_event) begin
      row_pos <= row_pos + 1'b1;
    end
  end

  // the decode ends with the later of the two finishes
  assign decode_finish_next = (|stop_next) && (&(stop_next | ~live));
  assign decode_skip = (state == S_RUN) && cap_link.cap_valid && (&(cap_link.skip | ~used));
  assign decode_end = decode_skip || decode_finish;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_known     <= 1'b0;
      decode_finish <= 1'b0;
    end else if (start) begin
      cap_known     <= 1'b0;
      decode_finish <= 1'b0;
    end else begin
      decode_finish <= decode_finish_next;
      if ((state == S_RUN) && cap_link.cap_valid) begin
        cap_known <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iter     <= '0;
      iter_end <= '0;
    end else if (start) begin
      iter <= ITER_W'(1);
      iter_end <= REL_W'(T_START) + REL_W'(period_by_rows[head.rows])
                  + REL_W'(tail_by_rows[head.rows]);
    end else if (decide && !decode_finish_next) begin
      iter     <= iter + 1'b1;
      iter_end <= iter_end + period;
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================
  logic [JOB_SLOTS-1:0] handed;
  logic                 early_out;
  logic                 out_slot;
  logic                 out_fire;
  logic                 out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
    end else begin
      case (state)
        S_IDLE: begin
          if ((count != '0) || push) begin
            state <= S_CHECK;
          end
        end
        S_CHECK: begin
          if (drop) begin
            state <= S_RELEASE;
          end else if (pass) begin
            state <= S_OUT;
          end else if (start) begin
            state <= S_RUN;
          end
        end
        S_RELEASE: begin
          state <= S_OUT;
        end
        S_RUN: begin
          if (decode_end) begin
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if ((&(drained | ~used)) && !sched_busy) begin
            state <= S_OUT;
          end
        end
        S_OUT: begin
          if (out_last) begin
            state <= S_IDLE;
          end
        end
        default: begin
          state <= S_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Hand-on in job order
  // ===========================================================================
  // The first job of a pair goes on at its own finish once its hard
  // decisions have landed, while the second still decodes. Every other
  // token waits for the end of the decode.
  assign out_slot = handed[SLOT_A];
  assign out_fire = job_out.valid && job_out.ready;
  assign out_last = out_fire && (out_slot || !paired);

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      handed    <= '0;
      early_out <= 1'b0;
    end else begin
      if ((state == S_RUN) && paired && drained[SLOT_A] && !handed[SLOT_A]) begin
        early_out <= 1'b1;
      end
      if (out_fire) begin
        handed[out_slot] <= 1'b1;
        early_out        <= 1'b0;
      end
    end
  end

  always_comb begin
    job_out.job = slot_job[out_slot];
    if (out_slot == 1'(SLOT_A)) begin
      job_out.job.hd_release = slot_job[SLOT_A].hd_valid && !(paired && slot_job[SLOT_B].hd_valid);
    end else begin
      job_out.job.hd_release = slot_job[SLOT_B].hd_valid;
    end
  end

  assign job_out.valid = rst_n && ((state == S_OUT) || early_out);

  // ===========================================================================
  // Resources
  // ===========================================================================
  // The banks free only halves in decode, so a dropped job acquires its
  // halves and releases them one cycle later.
  assign dec_acquire   = start || drop;
  assign dec_release   = (state == S_RELEASE) || decode_end;

  always_comb begin
    dec_sides = head.sides;
    dec_index = head.bank_index;
    if (pair) begin
      dec_sides = head.sides | next.sides;
      for (int side = 0; side < SIDES; side++) begin
        if (next.sides[side]) begin
          dec_index[side] = next.bank_index[side];
        end
      end
    end
  end

  // write requests of the sides whose job still runs
  sides_t held_sides;

  always_comb begin
    wr_sides   = SIDES_NONE;
    held_sides = SIDES_NONE;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (writes[s]) begin
        wr_sides = wr_sides | slot_job[s].sides;
      end
      if (used[s]) begin
        held_sides = held_sides | slot_job[s].sides;
      end
    end
  end

  always_comb begin
    for (int side = 0; side < SIDES; side++) begin
      side_job_id[side] = slot_job[SLOT_A].sides[side] ? slot_job[SLOT_A].desc.job_id :
          slot_job[SLOT_B].desc.job_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= 1'b0;
    end else if (start) begin
      lock_valid <= 1'b1;
    end else if (decode_end) begin
      lock_valid <= 1'b0;
    end
  end

  assign lock_bank         = decode_job.desc.ofs_bank;

  assign hd.claim          = (state == S_RUN) && cap_link.cap_valid && (|(used & ~cap_link.skip));
  assign hd.claim_buf      = hd_buf;
  assign hd.valid          = hd_wr_sides & {SIDES{hd_wr_valid}};
  assign hd.buf_sel        = hd_buf;
  assign hd.col            = hd_wr_col;
  assign hd.bits           = hd_wr_bits;

  // ===========================================================================
  // Deadline scheduler
  // ===========================================================================
  // Sampled in the start cycle, from the queue
  assign cap_link.start    = start;
  assign cap_link.pair     = pair;
  assign cap_link.bg       = head.desc.bg;
  assign cap_link.rows     = head.rows;
  assign cap_link.min_iter = {pair ? next.desc.min_iter : ITER_W'(0), head.desc.min_iter};
  assign cap_link.max_iter = {pair ? next.desc.max_iter : ITER_W'(0), head.desc.max_iter};
  assign cap_link.deadline = {pair ? next.desc.deadline : TIME_W'(0), head.desc.deadline};
  assign cap_link.boundary = boundary;
  assign cap_link.iter     = iter;
  assign cap_link.finish   = finish;

  // ===========================================================================
  // Layer scheduler
  // ===========================================================================
  // The schedule runs until both slots have stopped. Its cap follows the
  // slots still running and holds once none is, so a pair whose later job
  // stops at its own cap issues no speculative reads past it, as a single
  // decode would not.
  logic [ITER_W-1:0] live_cap;
  logic [ITER_W-1:0] held_cap;

  always_comb begin
    live_cap = '0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (live[s] && (slot_cap[s] > live_cap)) begin
        live_cap = slot_cap[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      held_cap <= '0;
    end else begin
      held_cap <= job_cap;
    end
  end

  assign job_cap         = (|live) ? live_cap : held_cap;

  assign sched_start     = start;
  assign sched_stop      = decode_end;
  assign sched_stop_next = decode_finish_next;
  assign job_bg          = decode_job.desc.bg;
  assign job_set         = decode_job.zc_set;
  assign job_zc          = decode_job.desc.zc;
  assign job_rows        = decode_job.rows;
  assign job_period      = period;

  // ===========================================================================
  // Trace counts
  // ===========================================================================
  // A full job owns lanes [0, Zc). A half job, paired or alone, owns the
  // first Zc lanes of its side. The mask marks them on both sides and the
  // side write enables pick the side.
  assign job_full        = job_zc > ZC_W'(HALF_LANES);

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (job_full) begin
        lane_mask[lane] <= ZC_W'(lane) < job_zc;
      end else begin
        lane_mask[lane] <= ZC_W'(lane % HALF_LANES) < job_zc;
      end
    end
  end

  // finish of a decoded job, by trace slot: upper for an upper half job
  always_comb begin
    trace_finish = SIDES_NONE;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (finish[s]) begin
        if (slot_job[s].sides == SIDES_UPPER) begin
          trace_finish[SIDE_UPPER] = 1'b1;
        end else begin
          trace_finish[SIDE_LOWER] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Busy window
  // ===========================================================================
  // Whether a start decodes is known only with its caps, so the window runs
  // CAP_LATENCY + 1 cycles behind the decode: from the cycle after the claim
  // through CAP_LATENCY cycles after the later finish. It still holds exactly
  // T cycles for each start that decodes and none for one that does not.
  logic [CAP_LATENCY-1:0] busy_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_end    <= '0;
      decode_busy <= 1'b0;
    end else begin
      busy_end <= {busy_end[CAP_LATENCY-2:0], decode_finish};
      if (hd.claim) begin
        decode_busy <= 1'b1;
      end else if (busy_end[CAP_LATENCY-1]) begin
        decode_busy <= 1'b0;
      end
    end
  end

endmodule
