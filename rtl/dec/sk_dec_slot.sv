// =============================================================================
// sk_dec_slot.sv : per-job iteration count, stop and status
// =============================================================================
module sk_dec_slot
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // token capture, and a decode start that this slot takes part in
    input logic load,
    input job_t load_job,
    input logic load_paired,
    input logic load_hd_buf,
    input logic start,

    // deadline scheduler, this slot's side of the link
    input logic              running,
    input logic              cap_valid,
    input logic [ITER_W-1:0] cap,
    input logic              skip,
    input logic [TIME_W-1:0] t_start,
    input logic              boundary,
    input logic              boundary_proceed,
    input logic [TIME_W-1:0] t_finish,
    input logic              late,

    // common iteration state and row flags
    input logic                decide,
    input logic   [ITER_W-1:0] iter,
    input logic                row_done,
    input sides_t              row_ok,

    // stop and finish
    output logic              used,
    output logic              live,
    output logic              below_cap,
    output logic [ITER_W-1:0] iter_cap,
    output logic              stop_now,
    output logic              writes,
    output logic              finish,
    output logic              drained,

    output job_t job
);

  // Cycles after a slot ends for its last hard decisions to land
  localparam int DRAIN_CYCLES = 4;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic               proceed;
  logic               acc_ok;
  logic               flags_ok;
  logic               iter_pass;
  logic               et_stop;
  logic               finish_next;
  logic               skipped;
  logic               ended;
  logic               ended_seen;
  logic [DRAIN_W-1:0] drain;

  // ===========================================================================
  // Termination test
  // ===========================================================================
  // A full job needs both sides to pass, a half job only its own.
  assign flags_ok = &(row_ok | ~job.sides);
  assign iter_pass = acc_ok && (!row_done || flags_ok);
  assign et_stop = job.desc.et_enable && (iter >= job.desc.min_iter) && iter_pass;

  // stop at the cap, on the test, or on a failed boundary check
  assign stop_now = (iter >= iter_cap) || et_stop || !proceed;

  assign below_cap = live && (iter < iter_cap);

  // The stop decision masks the write request of the next cycle, which is
  // the first write of the following iteration at the earliest.
  assign finish_next = decide && live && stop_now;
  assign writes = live && !(decide && stop_now);
  assign skipped = running && used && cap_valid && skip;
  assign ended = finish || skipped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used     <= 1'b0;
      live     <= 1'b0;
      proceed  <= 1'b1;
      acc_ok   <= 1'b1;
      iter_cap <= '0;
      finish   <= 1'b0;
    end else if (load) begin
      used     <= start;
      live     <= start;
      proceed  <= 1'b1;
      acc_ok   <= 1'b1;
      iter_cap <= '0;
      finish   <= 1'b0;
    end else begin
      finish <= finish_next;
      if (skipped) begin
        live <= 1'b0;
      end
      if (running && used && cap_valid && !skip) begin
        iter_cap <= cap;
      end
      if (boundary && live) begin
        proceed <= boundary_proceed;
      end
      if (decide && live) begin
        acc_ok <= 1'b1;
        if (stop_now) begin
          live <= 1'b0;
        end
      end else if (row_done && !flags_ok) begin
        acc_ok <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Hard-decision drain
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      ended_seen <= 1'b0;
      drain      <= '0;
    end else if (ended) begin
      ended_seen <= 1'b1;
      drain      <= '0;
    end else if (ended_seen && (drain != DRAIN_W'(DRAIN_CYCLES))) begin
      drain <= drain + 1'b1;
    end
  end

  assign drained = ended_seen && (drain == DRAIN_W'(DRAIN_CYCLES));

  // ===========================================================================
  // Job token
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (load) begin
      job            <= load_job;
      job.paired     <= load_paired;
      job.hd_buf     <= load_hd_buf;
      job.hd_valid   <= 1'b0;
      job.hd_release <= 1'b0;
    end else begin
      if (running && used && cap_valid) begin
        job.t_start  <= t_start;
        job.iter_cap <= cap;
        if (skip) begin
          job.status.code <= ST_DEADLINE;
          job.t_finish    <= t_start;
          job.iters       <= '0;
        end else begin
          job.hd_valid <= 1'b1;
          job.status.flags[FL_CAPPED] <= (cap < job.desc.max_iter);
        end
      end
      if (finish_next) begin
        job.iters <= iter;
        job.status.flags[FL_EARLY_TERM]    <= et_stop && (iter < iter_cap);
        job.status.flags[FL_NOT_CONFIRMED] <= !iter_pass;
      end
      if (finish) begin
        job.t_finish <= t_finish;
        job.status.flags[FL_LATE] <= late;
      end
    end
  end

endmodule
