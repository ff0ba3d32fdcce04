// =============================================================================
// sk_cyclic_shift.sv : two-stage lane rotation within Zc-lane segments
// =============================================================================
module sk_cyclic_shift
  import sk_pkg::*;
#(
    parameter int W = APP_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [LANES-1:0][W-1:0] in_data,
    input  logic [ ZC_W-1:0]        zc,
    input  logic [ ZC_W-1:0]        shift,
    input  logic                    inverse,
    output logic                    out_valid,
    output logic [LANES-1:0][W-1:0] out_data
);

  // ---------------------------------------------------------------------------
  // Shift amount split
  // ---------------------------------------------------------------------------
  // Stage 1 applies the low LOW_BITS levels, stage 2 the rest. Amounts below
  // Zc never exceed ZC_MAX - 1, so SHIFT_BITS levels cover them.
  localparam int SHIFT_BITS = (ZC_MAX > 1) ? $clog2(ZC_MAX) : 1;
  localparam int LOW_BITS = SHIFT_BITS / 2;
  localparam int HIGH_BITS = SHIFT_BITS - LOW_BITS;

  typedef logic [LANES-1:0][W-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Stage 1: amounts, masks and low levels
  // ---------------------------------------------------------------------------
  // Lane i takes in[i + down] while i + down < Zc (term A) and in[i - up] past
  // that point (term B), with up = Zc - down. The inverse rotation is the
  // forward one by Zc - shift.
  logic   [ ZC_W-1:0] remainder;
  logic   [ ZC_W-1:0] down;
  logic   [ ZC_W-1:0] up;
  lanes_t             low_down;
  lanes_t             low_up;
  logic   [LANES-1:0] wrap_lane;
  logic   [LANES-1:0] live_lane;

  assign remainder = zc - shift;

  always_comb begin
    if (inverse && (shift != '0)) begin
      down = remainder;
      up   = shift;
    end else begin
      down = shift;
      up   = remainder;
    end
  end

  always_comb begin
    low_down = in_data;
    low_up   = in_data;
    for (int level = 0; level < LOW_BITS; level++) begin
      if (down[level]) begin
        low_down = low_down >> (W << level);
      end
      if (up[level]) begin
        low_up = low_up << (W << level);
      end
    end
  end

  // A size of at most HALF_LANES rotates the segments [0, Zc) and [HALF_LANES,
  // HALF_LANES + Zc) together. The shifted vectors already hold both, because
  // no term reaches across HALF_LANES, so only the masks count lanes from the
  // start of their own half.
  logic            half_size;
  logic [ZC_W-1:0] lane_offset[LANES];

  assign half_size = zc <= ZC_W'(HALF_LANES);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_offset[lane] = (half_size && lane >= HALF_LANES) ? ZC_W'(lane - HALF_LANES) : ZC_W'(lane);
      wrap_lane[lane] = lane_offset[lane] >= up;
      live_lane[lane] = lane_offset[lane] < zc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------
  logic                   stage_valid;
  lanes_t                 stage_down;
  lanes_t                 stage_up;
  logic   [HIGH_BITS-1:0] stage_down_high;
  logic   [HIGH_BITS-1:0] stage_up_high;
  logic   [    LANES-1:0] stage_wrap;
  logic   [    LANES-1:0] stage_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_down      <= low_down;
    stage_up        <= low_up;
    stage_down_high <= down[SHIFT_BITS-1:LOW_BITS];
    stage_up_high   <= up[SHIFT_BITS-1:LOW_BITS];
    stage_wrap      <= wrap_lane;
    stage_live      <= live_lane;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: high levels and wrap merge
  // ---------------------------------------------------------------------------
  lanes_t high_down;
  lanes_t high_up;
  lanes_t merged;

  always_comb begin
    high_down = stage_down;
    high_up   = stage_up;
    for (int level = 0; level < HIGH_BITS; level++) begin
      if (stage_down_high[level]) begin
        high_down = high_down >> (W << (level + LOW_BITS));
      end
      if (stage_up_high[level]) begin
        high_up = high_up << (W << (level + LOW_BITS));
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!stage_live[lane]) begin
        merged[lane] = '0;
      end else if (stage_wrap[lane]) begin
        merged[lane] = high_up[lane];
      end else begin
        merged[lane] = high_down[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= merged;
  end

endmodule
