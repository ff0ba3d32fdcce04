// =============================================================================
// sk_cyclic_shift_chk.sv : shifter latency and operand checks
// =============================================================================
module sk_cyclic_shift_chk
  import sk_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic [ZC_W-1:0] zc,
    input logic [ZC_W-1:0] shift,
    input logic            out_valid
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------
  // The first two cycles after reset still carry the pipeline's reset state.
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[0], 1'b1};
    end
  end

  a_latency :
  assert property (@(posedge clk) settled[1] |-> out_valid == $past(in_valid, 2))
  else $error("shifter: out_valid is not in_valid delayed by two cycles");

  a_no_early_output :
  assert property (@(posedge clk) !settled[1] |-> !out_valid)
  else $error("shifter: output valid before the pipeline filled");

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  a_zc_range :
  assert property (@(posedge clk) in_valid |-> zc >= ZC_W'(2) && zc <= ZC_W'(ZC_MAX))
  else $error("shifter: zc %0d outside 2..%0d", zc, ZC_MAX);

  a_shift_range :
  assert property (@(posedge clk) in_valid |-> shift < zc)
  else $error("shifter: shift %0d not below zc %0d", shift, zc);

endmodule
