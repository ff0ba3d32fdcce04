// =============================================================================
// sk_deadline_sched_chk.sv : deadline scheduler timing assertions
// =============================================================================
module sk_deadline_sched_chk
  import sk_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic                             pair,
    input logic                             cap_valid,
    input logic [JOB_SLOTS-1:0][ITER_W-1:0] cap,
    input logic [JOB_SLOTS-1:0]             skip,
    input logic [JOB_SLOTS-1:0][ITER_W-1:0] max_iter,
    input logic [JOB_SLOTS-1:0]             proceed,
    input logic [JOB_SLOTS-1:0]             late
);

  localparam int SLOT_A = 0;
  localparam int SLOT_B = 1;

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // both caps exactly CAP_LATENCY cycles after start
  a_cap_latency :
  assert property (start |-> ##CAP_LATENCY cap_valid);

  a_cap_only_after_start :
  assert property (cap_valid |-> $past(start, CAP_LATENCY));

  a_cap_bound :
  assert property (cap_valid |-> cap[SLOT_A] <= $past(max_iter[SLOT_A], CAP_LATENCY));

  a_cap_bound_pair :
  assert property (cap_valid && $past(
      pair, CAP_LATENCY
  ) |-> cap[SLOT_B] <= $past(
      max_iter[SLOT_B], CAP_LATENCY
  ));

  // a start without a pair leaves slot B capped at 0 and skipped
  a_single_slot_b :
  assert property (cap_valid && !$past(pair, CAP_LATENCY) |-> cap[SLOT_B] == '0 && skip[SLOT_B]);

  a_slots_known :
  assert property (cap_valid |-> !$isunknown({cap, skip, proceed, late}));

endmodule
