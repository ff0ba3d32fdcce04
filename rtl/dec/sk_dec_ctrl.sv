// =============================================================================
// sk_dec_ctrl.sv : decode job control, iterations and termination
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

    // deadline scheduler
    sk_cap_if.decoder cap_link,

    // hard-decision buffers
          sk_hd_if.decoder             hd,
    input logic                        hd_wr_valid,
    input logic            [COL_W-1:0] hd_wr_col,
    input logic            [LANES-1:0] hd_wr_bits,

    // APP bank ownership
    output logic dec_acquire,
    output logic dec_release,
    output logic dec_bank,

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

    // row flags
    input logic row_done,
    input logic row_parity_ok,
    input logic row_no_flip
);
  import sk_sched_pkg::*;

  // Cycles after the finish cycle for the last hard decisions to land; the
  // scheduler may need longer to close a row it had started
  localparam int DRAIN_CYCLES = 4;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_CHECK,
    S_RELEASE,
    S_RUN,
    S_DRAIN,
    S_OUT
  } state_e;

  state_e state;
  job_t   job;

  // ===========================================================================
  // Job intake
  // ===========================================================================
  logic   take;
  logic   pass;
  logic   drop;
  logic   holds_bank;
  logic   bank_wait;
  logic   bank_bad;
  logic   hd_any;
  logic   hd_pick;
  logic   start;
  logic   skip;
  logic   finish;
  logic   finish_next;

  assign take = (state == S_IDLE) && job_in.valid;
  assign job_in.ready = rst_n && (state == S_IDLE);

  assign pass = (job.status.code != ST_DECODED);
  assign holds_bank = (job.status.code == ST_DEADLINE) || (job.status.code == ST_BANK_INVALID);
  assign bank_wait = ofs_pending[job.desc.ofs_bank];
  assign bank_bad = !ofs_valid[job.desc.ofs_bank];
  assign hd_any = |hd.free;
  assign hd_pick = !hd.free[0];

  assign start = (state == S_CHECK) && !pass && !bank_wait && !bank_bad && hd_any;

  // a job that is not decoded gives its loaded bank back without a decode
  assign drop = (state == S_CHECK) && ((pass && holds_bank) || (!pass && !bank_wait && bank_bad));

  // ===========================================================================
  // Decode timing
  // ===========================================================================
  logic [  REL_W-1:0] rel;
  logic [  REL_W-1:0] period;
  logic [  REL_W-1:0] iter_end;
  logic [ ITER_W-1:0] iter;
  logic [ ITER_W-1:0] iter_cap;
  logic               cap_known;
  logic               acc_ok;
  logic               iter_pass;
  logic               proceed;
  logic               boundary;
  logic               decide;
  logic               et_stop;
  logic               stop_now;
  logic               stopping;
  logic [DRAIN_W-1:0] drain;

  // The cycle tables are read through copies padded with zero entries to
  // every value of R, so no row count can read past their end.
  typedef logic [2**ROW_W-1:0][CYCLE_W-1:0] row_cycles_t;

  row_cycles_t period_by_rows;
  row_cycles_t tail_by_rows;

  assign period_by_rows = row_cycles_t'(P_TABLE[job.desc.bg]);
  assign tail_by_rows   = row_cycles_t'(T_TAIL_TABLE[job.desc.bg]);

  always_ff @(posedge clk) begin
    if (state == S_CHECK) begin
      period <= REL_W'(period_by_rows[job.rows]);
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

  assign skip = (state == S_RUN) && cap_link.cap_valid && cap_link.skip[0];
  assign boundary = (state == S_RUN) && cap_known && !stopping && (iter < iter_cap)
                    && (rel == iter_end - REL_W'(2));
  assign decide = (state == S_RUN) && cap_known && !stopping && (rel == iter_end - REL_W'(1));
  assign iter_pass = acc_ok && (!row_done || (row_parity_ok && row_no_flip));
  assign et_stop = job.desc.et_enable && (iter >= job.desc.min_iter) && iter_pass;
  assign stop_now = (iter >= iter_cap) || et_stop || !proceed;
  assign finish = (state == S_RUN) && stopping && (rel == iter_end);

  // The finish is announced one cycle ahead for the APP bank write requests.
  // A skip needs no notice: it comes with the cap, before the first write.
  assign finish_next = decide && stop_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_known <= 1'b0;
      stopping  <= 1'b0;
      proceed   <= 1'b1;
      acc_ok    <= 1'b1;
    end else if (start) begin
      cap_known <= 1'b0;
      stopping  <= 1'b0;
      proceed   <= 1'b1;
      acc_ok    <= 1'b1;
    end else begin
      if ((state == S_RUN) && cap_link.cap_valid) begin
        cap_known <= 1'b1;
      end
      if (boundary) begin
        proceed <= cap_link.proceed[0];
      end
      if (decide) begin
        acc_ok <= 1'b1;
        if (stop_now) begin
          stopping <= 1'b1;
        end
      end else if (row_done && !(row_parity_ok && row_no_flip)) begin
        acc_ok <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iter     <= '0;
      iter_cap <= '0;
      iter_end <= '0;
    end else if (start) begin
      iter <= ITER_W'(1);
      iter_cap <= '0;
      iter_end <= REL_W'(T_START) + REL_W'(period_by_rows[job.rows])
                  + REL_W'(tail_by_rows[job.rows]);
    end else begin
      if ((state == S_RUN) && cap_link.cap_valid && !cap_link.skip[0]) begin
        iter_cap <= cap_link.cap[0];
      end
      if (decide && !stop_now) begin
        iter     <= iter + 1'b1;
        iter_end <= iter_end + period;
      end
    end
  end

  // ===========================================================================
  // State machine
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      drain <= '0;
    end else begin
      case (state)
        S_IDLE: begin
          if (take) begin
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
          if (skip || finish) begin
            state <= S_DRAIN;
            drain <= '0;
          end
        end
        S_DRAIN: begin
          if (drain != DRAIN_W'(DRAIN_CYCLES)) begin
            drain <= drain + 1'b1;
          end else if (!sched_busy) begin
            state <= S_OUT;
          end
        end
        S_OUT: begin
          if (job_out.ready) begin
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
  // Job token
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (take) begin
      job          <= job_in.job;
      job.hd_valid <= 1'b0;
    end else begin
      // the scheduler's finish time is the current time in every cycle
      if ((state == S_CHECK) && !pass && !bank_wait && bank_bad) begin
        job.status.code <= ST_BANK_INVALID;
        job.t_start     <= cap_link.t_finish;
        job.t_finish    <= cap_link.t_finish;
      end
      if (start) begin
        job.hd_buf <= hd_pick;
      end
      if ((state == S_RUN) && cap_link.cap_valid) begin
        job.t_start  <= cap_link.t_start;
        job.iter_cap <= cap_link.cap[0];
        if (cap_link.skip[0]) begin
          job.status.code <= ST_DEADLINE;
          job.t_finish    <= cap_link.t_start;
          job.iters       <= '0;
        end else begin
          job.hd_valid <= 1'b1;
          job.status.flags[FL_CAPPED] <= (cap_link.cap[0] < job.desc.max_iter);
        end
      end
      if (decide && stop_now) begin
        job.iters <= iter;
        job.status.flags[FL_EARLY_TERM]    <= et_stop && (iter < iter_cap);
        job.status.flags[FL_NOT_CONFIRMED] <= !iter_pass;
      end
      if (finish) begin
        job.t_finish <= cap_link.t_finish;
        job.status.flags[FL_LATE] <= cap_link.late[0];
      end
    end
  end

  assign job_out.valid = rst_n && (state == S_OUT);
  assign job_out.job   = job;

  // ===========================================================================
  // Resources
  // ===========================================================================
  // The banks free only a bank in decode, so a dropped job acquires its bank
  // and releases it one cycle later.
  assign dec_acquire = start || drop;
  assign dec_release = (state == S_RELEASE) || skip || finish;
  assign dec_bank    = job.bank_index[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= 1'b0;
    end else if (start) begin
      lock_valid <= 1'b1;
    end else if (skip || finish) begin
      lock_valid <= 1'b0;
    end
  end

  assign lock_bank         = job.desc.ofs_bank;

  assign hd.claim          = (state == S_RUN) && cap_link.cap_valid && !cap_link.skip[0];
  assign hd.claim_buf      = job.hd_buf;
  assign hd.valid          = {SIDES{hd_wr_valid}};
  assign hd.buf_sel        = job.hd_buf;
  assign hd.col            = hd_wr_col;
  assign hd.bits           = hd_wr_bits;

  // ===========================================================================
  // Deadline scheduler
  // ===========================================================================
  assign cap_link.start    = start;
  assign cap_link.pair     = 1'b0;
  assign cap_link.bg       = job.desc.bg;
  assign cap_link.rows     = job.rows;
  assign cap_link.min_iter = {ITER_W'(0), job.desc.min_iter};
  assign cap_link.max_iter = {ITER_W'(0), job.desc.max_iter};
  assign cap_link.deadline = {TIME_W'(0), job.desc.deadline};
  assign cap_link.boundary = boundary;
  assign cap_link.iter     = iter;
  assign cap_link.finish   = {1'b0, finish};

  // ===========================================================================
  // Layer scheduler
  // ===========================================================================
  assign sched_start       = start;
  assign sched_stop        = skip || finish;
  assign sched_stop_next   = finish_next;
  assign job_bg            = job.desc.bg;
  assign job_set           = job.zc_set;
  assign job_zc            = job.desc.zc;
  assign job_rows          = job.rows;
  assign job_cap           = iter_cap;
  assign job_period        = period;

endmodule
