// =============================================================================
// sk_front_end_chk.sv : APB, stream and ring pointer assertions
// =============================================================================
module sk_front_end_chk
  import sk_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 8,
    localparam int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic               s_llr_tvalid,
    input logic               s_llr_tready,
    input logic [IN_ID_W-1:0] s_llr_tid,
    input logic               s_llr_tlast,
    input logic               job_valid,
    input logic               job_ready,
    input job_t               job,
    input logic               beat_valid,
    input logic               beat_ready,
    input logic               beat_last,
    input logic               done_valid,
    input logic               done_ready,

    input logic [ RING_W-1:0] dring_size,
    input logic [ RING_W-1:0] dring_head,
    input logic [ RING_W-1:0] cring_size,
    input logic [ RING_W-1:0] cring_tail,
    input logic [ RING_W-1:0] cring_write_ptr,
    input logic [        2:0] open_writes,
    input logic               cpl_halted,
    input logic [COUNT_W-1:0] queue_count,
    input logic [COUNT_W-1:0] pending,
    input logic [COUNT_W-1:0] entries,
    input logic               irq
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  // requester side of the protocol
  a_apb_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_apb_access_stable :
  assert property (psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_apb_no_wait_states :
  assert property (rst_n |-> pready);

  a_apb_error_in_access :
  assert property (pslverr |-> psel && penable);

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !pready && !s_llr_tready && !job_valid
                   && !beat_valid && !done_ready && !irq);

  // ---------------------------------------------------------------------------
  // Stream and handoff handshakes
  // ---------------------------------------------------------------------------
  a_llr_source_stable :
  assert property (s_llr_tvalid && !s_llr_tready |=> s_llr_tvalid && $stable(
      s_llr_tid
  ) && $stable(
      s_llr_tlast
  ));

  a_job_stable :
  assert property (job_valid && !job_ready |=> job_valid && $stable(job));

  a_beat_stable :
  assert property (beat_valid && !beat_ready |=> beat_valid && $stable(beat_last));

  // ---------------------------------------------------------------------------
  // Ring pointers
  // ---------------------------------------------------------------------------
  // a ring below two entries is disabled and keeps its pointers at 0
  a_dring_head_in_ring :
  assert property (dring_head < dring_size || dring_head == '0);

  a_cring_tail_in_ring :
  assert property (cring_tail < cring_size || cring_tail == '0);

  // queue entries cover the reads in flight and the jobs awaiting data
  a_queue_bound :
  assert property (32'(entries) <= QUEUE_DEPTH && 32'(queue_count) + 32'(pending) <= 32'(entries));

  a_cpl_open_bound :
  assert property (open_writes <= 3'd4);

  // Slots between the tail and the issue pointer are exactly the writes
  // still waiting for their response.
  a_cpl_slots_open :
  assert property (!cpl_halted && cring_size >= 16'd2 |->
                   (32'(cring_write_ptr) + 32'(cring_size) - 32'(cring_tail)) % 32'(cring_size)
                   == 32'(open_writes));

  logic unused_done;
  assign unused_done = done_valid;

endmodule
