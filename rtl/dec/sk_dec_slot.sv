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
    input logic   [ ROW_W-1:0] row_pos,
    input sides_t              row_ok,

    // stop and finish
    output logic              used,
    output logic              live,
    output logic              below_cap,
    output logic [ITER_W-1:0] iter_cap,
    output logic              stop_next,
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
  logic               stop_now;
  logic               layer_on;
  logic               layer_stop;
  logic               layer_full;
  logic               min_done;
  logic               row_event;
  logic [  ROW_W-1:0] clean_rows;
  logic               clean_near;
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
  assign layer_on = job.desc.et_enable && job.desc.et_layer;
  assign et_stop = job.desc.et_enable && !job.desc.et_layer && (iter >= job.desc.min_iter)
                   && iter_pass;

  // stop at the cap, on the test, or on a failed boundary check
  assign stop_now = (iter >= iter_cap) || et_stop || !proceed;

  assign below_cap = live && (iter < iter_cap);

  // ===========================================================================
  // Layer-level test
  // ===========================================================================
  // The counter of consecutive clean rows runs across iteration boundaries
  // and saturates at R. Whether it would reach R on a clean row is kept in
  // clean_near a row ahead, so the stop in a row's last-write cycle takes
  // only the row flags and one gate.
  assign row_event = row_done && live;
  assign layer_full = flags_ok && clean_near;
  assign min_done = (iter > job.desc.min_iter) || ((iter == job.desc.min_iter) && decide);
  assign layer_stop = layer_on && row_event && layer_full && min_done;

  always_ff @(posedge clk) begin
    if (!rst_n || load) begin
      clean_rows <= '0;
      clean_near <= 1'b0;
    end else if (row_event) begin
      if (!flags_ok) begin
        clean_rows <= '0;
        clean_near <= 1'b0;
      end else if (clean_rows != job.rows) begin
        clean_rows <= clean_rows + 1'b1;
        clean_near <= (clean_rows + ROW_W'(2) >= job.rows);
      end
    end
  end

  // The stop decision masks the write request of the next cycle, which is
  // the first write of the following row at the earliest.
  assign finish_next = live && ((decide && stop_now) || layer_stop);
  assign stop_next = finish_next;
  assign writes = live && !finish_next;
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
      if (finish_next) begin
        live <= 1'b0;
      end
      if (decide && live) begin
        acc_ok <= 1'b1;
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
        job.iters    <= iter;
        job.stop_pos <= decide ? job.rows - 1'b1 : row_pos;
        if (layer_on) begin
          job.status.flags[FL_EARLY_TERM]    <= layer_stop && !(decide && (iter >= iter_cap));
          job.status.flags[FL_NOT_CONFIRMED] <= !layer_full;
        end else begin
          job.status.flags[FL_EARLY_TERM]    <= et_stop && (iter < iter_cap);
          job.status.flags[FL_NOT_CONFIRMED] <= !iter_pass;
        end
      end
      if (finish) begin
        job.t_finish <= t_finish;
        job.status.flags[FL_LATE] <= late;
      end
    end
  end

endmodule
