// =============================================================================
// m58.sv : walk-order miter of mutant m58
// =============================================================================
module sk_m58_walk_fv
  import sk_pkg::*;
  import sk_input_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job start or walk restart, free
    input logic       restart,
    input logic       restart_format,
    input sb_levels_t sb_levels,

    // walk beat, free apart from its half
    input logic                      issue,
    input logic                      old_zero,
    input logic                      beat_end,
    input logic                      burst_end,
    input sum_t   [LLR_PER_BEAT-1:0] new_sum,
    input lanes_t                    in_range,
    input lanes_t                    filler,
    input logic   [  AXI_DATA_W-1:0] old_beat
);

  localparam int STAGES_W = 2;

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

  // ===========================================================================
  // Walk order
  // ===========================================================================
  // Only the low bit of the walk beat reaches the code stages, so the walk is
  // kept as its parity. A restart returns the walk to a lower half, and the
  // format changes only there.
  logic sb_format;
  logic walk_odd;
  logic upper;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      walk_odd <= 1'b0;
    end else if (issue) begin
      walk_odd <= !walk_odd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      sb_format <= restart_format;
    end
  end

  assign upper = (sb_format == SB_FORMAT_NIBBLE) && walk_odd;

  // ===========================================================================
  // Shipped and mutated code stages
  // ===========================================================================
  logic                    gold_combined_valid;
  app_t [LLR_PER_BEAT-1:0] gold_combined;
  logic [    STAGES_W-1:0] gold_in_flight;
  logic                    gold_beat_valid;
  logic [  AXI_DATA_W-1:0] gold_beat_data;
  logic                    gold_beat_last;
  logic                    gate_combined_valid;
  app_t [LLR_PER_BEAT-1:0] gate_combined;
  logic [    STAGES_W-1:0] gate_in_flight;
  logic                    gate_beat_valid;
  logic [  AXI_DATA_W-1:0] gate_beat_data;
  logic                    gate_beat_last;

  sk_harq_code u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_format     (sb_format),
      .sb_levels     (sb_levels),
      .fire          (issue),
      .old_zero      (old_zero),
      .upper         (upper),
      .beat_end      (beat_end),
      .burst_end     (burst_end),
      .new_sum       (new_sum),
      .in_range      (in_range),
      .filler        (filler),
      .old_beat      (old_beat),
      .combined_valid(gold_combined_valid),
      .combined      (gold_combined),
      .in_flight     (gold_in_flight),
      .beat_valid    (gold_beat_valid),
      .beat_data     (gold_beat_data),
      .beat_last     (gold_beat_last)
  );

  sk_harq_code_m58 u_gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_format     (sb_format),
      .sb_levels     (sb_levels),
      .fire          (issue),
      .old_zero      (old_zero),
      .upper         (upper),
      .beat_end      (beat_end),
      .burst_end     (burst_end),
      .new_sum       (new_sum),
      .in_range      (in_range),
      .filler        (filler),
      .old_beat      (old_beat),
      .combined_valid(gate_combined_valid),
      .combined      (gate_combined),
      .in_flight     (gate_in_flight),
      .beat_valid    (gate_beat_valid),
      .beat_data     (gate_beat_data),
      .beat_last     (gate_beat_last)
  );

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  // The DMA takes data and last flags only with their valid, and both copies
  // keep unreset stage registers whose first values differ, so those outputs
  // are compared only when valid.
  always_comb begin
    if (started) begin
      assert (gold_combined_valid == gate_combined_valid);
      assert (!gold_combined_valid || gold_combined == gate_combined);
      assert (gold_in_flight == gate_in_flight);
      assert (gold_beat_valid == gate_beat_valid);
      assert (!gold_beat_valid || gold_beat_data == gate_beat_data);
      assert (!gold_beat_valid || gold_beat_last == gate_beat_last);
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // While an upper half is due, held matches in both copies unless its lower
  // half is still in a code stage and will write it. The extra write of the
  // mutant, on an upper half, leaves held different only until the next lower
  // half, and no upper half is due in between.
  logic held_equal;
  logic w1_lower;
  logic w1_upper;
  logic w2_lower;
  logic w2_upper;

  assign held_equal = (u_gold.held == u_gate.held);
  assign w1_lower   = u_gold.w1_valid && !u_gold.w1_upper;
  assign w1_upper   = u_gold.w1_valid && u_gold.w1_upper;
  assign w2_lower   = u_gold.w2_valid && !u_gold.w2_upper;
  assign w2_upper   = u_gold.w2_valid && u_gold.w2_upper;

  always_comb begin
    if (started) begin
      assert (!upper || held_equal || w1_lower || w2_lower);
      assert (!w1_upper || held_equal || w2_lower);
      assert (!w2_upper || held_equal);
    end
  end

endmodule
