// =============================================================================
// m89.sv : decode-slot miter of mutant m89
// =============================================================================
module sk_m89_slot_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control side, free
    input logic                load,
    input job_t                load_job,
    input logic                load_paired,
    input logic                load_hd_buf,
    input logic                start,
    input logic                running,
    input logic                cap_valid,
    input logic   [ITER_W-1:0] cap,
    input logic                skip,
    input logic   [TIME_W-1:0] t_start,
    input logic                boundary,
    input logic                boundary_proceed,
    input logic   [TIME_W-1:0] t_finish,
    input logic                late,
    input logic                decide,
    input logic   [ITER_W-1:0] iter,
    input logic                row_done,
    input logic   [ ROW_W-1:0] row_pos,
    input sides_t              row_ok
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // The job token has no reset, so it is compared from the first load on.
  logic loaded = 1'b0;

  always_ff @(posedge clk) begin
    if (load) begin
      loaded <= 1'b1;
    end
  end

  // ===========================================================================
  // Shipped and mutated slots
  // ===========================================================================
  logic              gold_used;
  logic              gold_live;
  logic              gold_below_cap;
  logic [ITER_W-1:0] gold_iter_cap;
  logic              gold_stop_next;
  logic              gold_writes;
  logic              gold_finish;
  logic              gold_drained;
  job_t              gold_job;
  logic              gate_used;
  logic              gate_live;
  logic              gate_below_cap;
  logic [ITER_W-1:0] gate_iter_cap;
  logic              gate_stop_next;
  logic              gate_writes;
  logic              gate_finish;
  logic              gate_drained;
  job_t              gate_job;

  sk_dec_slot u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .load_job        (load_job),
      .load_paired     (load_paired),
      .load_hd_buf     (load_hd_buf),
      .start           (start),
      .running         (running),
      .cap_valid       (cap_valid),
      .cap             (cap),
      .skip            (skip),
      .t_start         (t_start),
      .boundary        (boundary),
      .boundary_proceed(boundary_proceed),
      .t_finish        (t_finish),
      .late            (late),
      .decide          (decide),
      .iter            (iter),
      .row_done        (row_done),
      .row_pos         (row_pos),
      .row_ok          (row_ok),
      .used            (gold_used),
      .live            (gold_live),
      .below_cap       (gold_below_cap),
      .iter_cap        (gold_iter_cap),
      .stop_next       (gold_stop_next),
      .writes          (gold_writes),
      .finish          (gold_finish),
      .drained         (gold_drained),
      .job             (gold_job)
  );

  sk_dec_slot_m89 u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (load),
      .load_job        (load_job),
      .load_paired     (load_paired),
      .load_hd_buf     (load_hd_buf),
      .start           (start),
      .running         (running),
      .cap_valid       (cap_valid),
      .cap             (cap),
      .skip            (skip),
      .t_start         (t_start),
      .boundary        (boundary),
      .boundary_proceed(boundary_proceed),
      .t_finish        (t_finish),
      .late            (late),
      .decide          (decide),
      .iter            (iter),
      .row_done        (row_done),
      .row_pos         (row_pos),
      .row_ok          (row_ok),
      .used            (gate_used),
      .live            (gate_live),
      .below_cap       (gate_below_cap),
      .iter_cap        (gate_iter_cap),
      .stop_next       (gate_stop_next),
      .writes          (gate_writes),
      .finish          (gate_finish),
      .drained         (gate_drained),
      .job             (gate_job)
  );

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  always_comb begin
    if (started) begin
      assert (gold_used == gate_used);
      assert (gold_live == gate_live);
      assert (gold_below_cap == gate_below_cap);
      assert (gold_iter_cap == gate_iter_cap);
      assert (gold_stop_next == gate_stop_next);
      assert (gold_writes == gate_writes);
      assert (gold_finish == gate_finish);
      assert (gold_drained == gate_drained);
      assert (!loaded || gold_job == gate_job);
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // The mutant counts clean rows also while the slot is not live. Only a load
  // makes the slot live again, and a load clears the counter in both copies,
  // so the counters match whenever the slot is live. The row flags depend on
  // the unreset job token, so the flag accumulator matches only after a load.
  always_comb begin
    if (started) begin
      assert (u_gold.proceed == u_gate.proceed);
      assert (!loaded || u_gold.acc_ok == u_gate.acc_ok);
      assert (u_gold.ended_seen == u_gate.ended_seen);
      assert (u_gold.drain == u_gate.drain);
      assert (!gold_live || loaded);
      assert (!gold_live || u_gold.clean_rows == u_gate.clean_rows);
      assert (!gold_live || u_gold.clean_near == u_gate.clean_near);
    end
  end

endmodule
