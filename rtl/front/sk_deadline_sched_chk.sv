// =============================================================================
// sk_deadline_sched_chk.sv : deadline scheduler timing assertions
// =============================================================================
module sk_deadline_sched_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic                      cap_valid,
    input logic [sk_pkg::ITER_W-1:0] cap,
    input logic [sk_pkg::ITER_W-1:0] max_iter
);
  import sk_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // cap exactly CAP_LATENCY cycles after start
  a_cap_latency :
  assert property (start |-> ##CAP_LATENCY cap_valid);

  a_cap_only_after_start :
  assert property (cap_valid |-> $past(start, CAP_LATENCY));

  a_cap_bound :
  assert property (cap_valid |-> cap <= $past(max_iter, CAP_LATENCY));

endmodule
