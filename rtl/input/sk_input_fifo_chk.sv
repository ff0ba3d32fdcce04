// =============================================================================
// sk_input_fifo_chk.sv : input datapath FIFO overflow and underflow checks
// =============================================================================
module sk_input_fifo_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  a_no_overflow :
  assert property (push && full |-> pop);

  a_no_underflow :
  assert property (pop |-> !empty);

endmodule

bind sk_input_fifo sk_input_fifo_chk u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
