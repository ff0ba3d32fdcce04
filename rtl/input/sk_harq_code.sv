// =============================================================================
// sk_harq_code.sv : soft-value combine, dequantize and quantize
// =============================================================================
module sk_harq_code
  import sk_pkg::*;
  import sk_input_pkg::*;
#(
    localparam int LANE_N   = LLR_PER_BEAT,
    localparam int HALF_W   = AXI_DATA_W / 2,
    localparam int CODES    = 2 ** SB_CODE_W,
    localparam int STAGES_W = 2,
    localparam int NEAR_W   = 9,
    localparam int TOTAL_W  = NEAR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // job
    input logic       sb_format,
    input sb_levels_t sb_levels,

    // walk beat at issue
    input logic                fire,
    input logic                old_zero,
    input logic                upper,
    input logic                beat_end,
    input logic                burst_end,
    input sum_t   [LANE_N-1:0] new_sum,
    input lanes_t              in_range,
    input lanes_t              filler,

    // stored beat of the walk beat, the cycle after issue
    input logic [AXI_DATA_W-1:0] old_beat,

    // combined values, the cycle after issue
    output logic                combined_valid,
    output app_t [  LANE_N-1:0] combined,
    output logic [STAGES_W-1:0] in_flight,

    // stored data beats
    output logic                  beat_valid,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic                  beat_last
);

  // ---------------------------------------------------------------------------
  // Job tables
  // ---------------------------------------------------------------------------
  ch_t        code_value [CODES];
  sb_levels_t thresholds;

  always_ff @(posedge clk) begin
    for (int code = 0; code < CODES; code++) begin
      code_value[code] <= sb_dequantize(sb_code_t'(code), sb_levels);
    end
    thresholds <= sb_thresholds(sb_levels);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: old value and combine
  // ---------------------------------------------------------------------------
  logic                w1_valid;
  logic                w1_zero;
  logic                w1_upper;
  logic                w1_end;
  logic                w1_last;
  sum_t   [LANE_N-1:0] w1_sum;
  lanes_t              w1_in_range;
  lanes_t              w1_filler;
  logic   [HALF_W-1:0] old_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      w1_zero     <= old_zero;
      w1_upper    <= upper;
      w1_end      <= beat_end;
      w1_last     <= burst_end;
      w1_sum      <= new_sum;
      w1_in_range <= in_range;
      w1_filler   <= filler;
    end
  end

  assign old_half = w1_upper ? old_beat[HALF_W+:HALF_W] : old_beat[0+:HALF_W];

  // A new sum outside NEAR_W bits saturates the result whatever the stored
  // byte, so it is clamped to that range first and the adder stays narrow.
  function automatic logic signed [NEAR_W-1:0] near_sum(input sum_t value);
    if (value[SUM_W-1:NEAR_W-1] == '0 || value[SUM_W-1:NEAR_W-1] == '1) begin
      return value[NEAR_W-1:0];
    end
    return value[SUM_W-1] ? {1'b1, (NEAR_W - 1)'(0)} : {1'b0, {(NEAR_W - 1) {1'b1}}};
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      logic signed [TOTAL_W-1:0] new_part;
      logic signed [TOTAL_W-1:0] old_part;
      logic signed [TOTAL_W-1:0] total;
      new_part = TOTAL_W'(near_sum(w1_sum[lane]));
      if (w1_zero) begin
        old_part = '0;
      end else if (sb_format == SB_FORMAT_NIBBLE) begin
        old_part = TOTAL_W'(code_value[old_half[lane*SB_CODE_W+:SB_CODE_W]]);
      end else begin
        old_part = TOTAL_W'($signed(old_beat[lane*8+:8]));
      end
      total = new_part + old_part;
      if (!w1_in_range[lane]) begin
        combined[lane] = '0;
      end else if (w1_filler[lane]) begin
        combined[lane] = app_t'(CH_MAX);
      end else begin
        combined[lane] = app_t'(sat_ch((SUM_W + 1)'(total)));
      end
    end
  end

  assign combined_valid = w1_valid;

  // ---------------------------------------------------------------------------
  // Stage 2: codes of the 4-bit format
  // ---------------------------------------------------------------------------
  // The lower half's codes wait in held until the upper half is formed. The
  // last beat of an odd walk is written at once, with its upper half 0.
  logic                      w2_valid;
  logic                      w2_upper;
  logic                      w2_end;
  logic                      w2_last;
  ch_t      [    LANE_N-1:0] w2_value;
  sb_code_t [    LANE_N-1:0] codes;
  sb_code_t [    LANE_N-1:0] held;
  logic                      code_push;
  logic     [AXI_DATA_W-1:0] code_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
    end else begin
      w2_valid <= w1_valid && (sb_format == SB_FORMAT_NIBBLE);
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid && (sb_format == SB_FORMAT_NIBBLE)) begin
      w2_upper <= w1_upper;
      w2_end   <= w1_end;
      w2_last  <= w1_last;
      for (int lane = 0; lane < LANE_N; lane++) begin
        w2_value[lane] <= ch_t'(combined[lane]);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANE_N; lane++) begin
      codes[lane] = sb_quantize(w2_value[lane], thresholds);
    end
  end

  always_ff @(posedge clk) begin
    if (w2_valid && !w2_upper) begin
      held <= codes;
    end
  end

  assign code_push  = w2_valid && w2_end;
  assign code_beat  = w2_upper ? {codes, held} : {HALF_W'(0), codes};

  // ---------------------------------------------------------------------------
  // Data beats
  // ---------------------------------------------------------------------------
  assign beat_valid = (sb_format == SB_FORMAT_NIBBLE) ? code_push : w1_valid;
  assign beat_data  = (sb_format == SB_FORMAT_NIBBLE) ? code_beat : combined;
  assign beat_last  = (sb_format == SB_FORMAT_NIBBLE) ? w2_last : w1_last;
  assign in_flight  = STAGES_W'(w1_valid) + STAGES_W'(w2_valid);

endmodule
