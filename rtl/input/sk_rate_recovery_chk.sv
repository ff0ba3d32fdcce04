// =============================================================================
// sk_rate_recovery_chk.sv : rate recovery handshake and store checks
// =============================================================================
module sk_rate_recovery_chk
  import sk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_ready,
    input logic                          beat_ready,
    input logic                          out_valid,
    input logic                          out_ready,
    input job_t                          out_job,
    input logic                          req_valid,
    input logic                          req_ready,
    input logic                          req_store,
    input logic                          rsp_valid,
    input logic                          rsp_ready,
    input logic [LLR_PER_BEAT*SUM_W-1:0] rsp_sum,
    input logic [      LLR_PER_BEAT-1:0] rsp_hit,
    input logic                          release_valid,
    input logic                          release_store,
    input logic [                   1:0] store_busy,
    input logic                          job_accept,
    input logic                          job_loaded,
    input logic                          job_stored,
    input logic                          beat_fire,
    input logic                          ingest_stored,
    input logic                          load_stored,
    input logic                          gather_idle,
    input logic                          free_store,
    input logic                          store_write,
    input logic                          store_written,
    input logic                          store_q,
    input logic                          rd_valid,
    input logic                          rd_store,
    input logic                          rsp_push,
    input logic                          rsp_full
);

  default clocking cb @(posedge clk);
  endclocking

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_job));

  a_rsp_stable :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_sum));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !beat_ready && !req_ready && !out_valid
                   && !rsp_valid);

  // ---------------------------------------------------------------------------
  // Store ownership
  // ---------------------------------------------------------------------------
  a_acquire_free :
  assert property (job_accept && job_loaded |-> !store_busy[free_store]);

  a_release_owned :
  assert property (release_valid && !load_stored |-> store_busy[release_store]);

  a_request_owned :
  assert property (req_valid && !load_stored |-> store_busy[req_store]);

  a_write_owned :
  assert property (store_write |-> store_busy[store_q]);

  a_no_read_while_write :
  assert property (store_write && rd_valid |-> rd_store != store_q);

  // ---------------------------------------------------------------------------
  // Store reads by the load stage
  // ---------------------------------------------------------------------------
  // The load stage holds the store of a loaded job from its hand-off to its
  // release. Responses come in request order, so a tag queue gives the store
  // of every open request.
  localparam int TAG_SLOTS = 16;

  logic [1:0] held;
  logic       tag_queue[TAG_SLOTS];
  logic       tag_zero [TAG_SLOTS];
  logic [3:0] tag_head;
  logic [3:0] tag_tail;
  logic [4:0] open     [        2];
  logic       req_fire;
  logic       rsp_fire;

  assign req_fire = req_valid && req_ready;
  assign rsp_fire = rsp_valid && rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      tag_head <= '0;
      tag_tail <= '0;
      open     <= '{default: '0};
      tag_zero <= '{default: 1'b0};
    end else begin
      for (int store = 0; store < 2; store++) begin
        if (out_valid && out_ready && out_job.status.code == ST_DECODED && !out_job.desc.stored
            && out_job.store == 1'(store)) begin
          held[store] <= 1'b1;
        end else if (release_valid && !load_stored && release_store == 1'(store)) begin
          held[store] <= 1'b0;
        end
        open[store] <= open[store] + 5'(req_fire && !load_stored && req_store == 1'(store))
                     - 5'(rsp_fire && !tag_zero[tag_head] && tag_queue[tag_head] == 1'(store));
      end
      if (req_fire) begin
        tag_queue[tag_tail] <= req_store;
        tag_zero[tag_tail]  <= load_stored;
        tag_tail            <= tag_tail + 4'd1;
      end
      if (rsp_fire) begin
        tag_head <= tag_head + 4'd1;
      end
    end
  end

  a_read_held :
  assert property (rd_valid |-> held[rd_store]);

  a_write_not_held :
  assert property (store_written |-> !held[store_q]);

  a_write_no_open_request :
  assert property (store_written |-> open[store_q] == '0);

  // ---------------------------------------------------------------------------
  // Stored jobs
  // ---------------------------------------------------------------------------
  // A stored job skips the ingest, so the ingest never holds one while a beat
  // is taken. The load stage takes one job at a time, so every request is
  // answered before the next job is handed on.
  a_stored_no_beat :
  assert property (beat_fire |-> !ingest_stored);

  a_stored_no_store :
  assert property (job_accept && job_stored |=> (store_busy & ~$past(store_busy)) == '0);

  a_stored_zero :
  assert property (rsp_fire && tag_zero[tag_head] |-> rsp_sum == '0 && rsp_hit == '0);

  a_stored_no_read :
  assert property (rd_valid |-> !load_stored);

  a_handoff_gather_idle :
  assert property (out_valid && out_ready |-> gather_idle);

  c_stored_job :
  cover property (job_accept && job_stored && job_loaded);

  c_stored_zero_response :
  cover property (rsp_fire && tag_zero[tag_head]);

  c_stream_behind_stored_ingest :
  cover property (beat_fire && load_stored);

  // ---------------------------------------------------------------------------
  // FIFOs
  // ---------------------------------------------------------------------------
  a_rsp_no_overflow :
  assert property (rsp_push |-> !rsp_full);

  c_both_stores_busy :
  cover property (store_busy == 2'b11);

endmodule

bind sk_rate_recovery sk_rate_recovery_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_ready     (job_in.ready),
    .beat_ready   (beat_in.ready),
    .out_valid    (job_out.valid),
    .out_ready    (job_out.ready),
    .out_job      (job_out.job),
    .req_valid    (cbuf.req_valid),
    .req_ready    (cbuf.req_ready),
    .req_store    (cbuf.req_store),
    .rsp_valid    (cbuf.rsp_valid),
    .rsp_ready    (cbuf.rsp_ready),
    .rsp_sum      (cbuf.rsp_sum),
    .rsp_hit      (cbuf.rsp_hit),
    .release_valid(cbuf.release_valid),
    .release_store(cbuf.release_store),
    .store_busy   (store_busy),
    .job_accept   (job_accept),
    .job_loaded   (job_loaded),
    .job_stored   (job_stored),
    .beat_fire    (beat_fire),
    .ingest_stored(job_q.desc.stored),
    .load_stored  (load_stored),
    .gather_idle  (u_gather.in_flight == '0),
    .free_store   (free_store),
    .store_write  (store_wr_valid),
    .store_written(store_wr_valid && (wr_en != '0)),
    .store_q      (store_q),
    .rd_valid     (rd_valid),
    .rd_store     (rd_store),
    .rsp_push     (u_gather.g3_valid && u_gather.g3_last),
    .rsp_full     (u_gather.rsp_full[0])
);
