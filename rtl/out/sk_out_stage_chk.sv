// =============================================================================
// sk_out_stage_chk.sv : assertions on the output stage
// =============================================================================
module sk_out_stage_chk
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] reserved,
    input logic                  hd_claim,
    input logic                  hd_claim_buf,
    input logic                  hd_valid,
    input logic                  hd_buf_sel,
    input logic                  m_hd_tvalid,
    input logic                  m_hd_tready,
    input logic [OUT_DATA_W-1:0] m_hd_tdata,
    input logic                  m_hd_tlast,
    input logic [OUT_USER_W-1:0] m_hd_tuser,
    input logic [           1:0] hd_free,
    input logic                  job_in_valid,
    input logic                  job_in_ready,
    input logic                  job_in_hd_valid,
    input logic                  job_in_hd_buf,
    input logic                  job_out_valid,
    input logic                  job_out_ready,
    input job_t                  job_out_job
);

  // stream held stable under backpressure
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_hd_tvalid && !m_hd_tready |=> m_hd_tvalid && $stable(
      {m_hd_tdata, m_hd_tlast, m_hd_tuser}
  ));

  // a claimed buffer must be free
  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) hd_claim |-> !reserved[hd_claim_buf]);

  // hard decisions only into a reserved buffer
  a_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid |-> reserved[hd_buf_sel]);

  // job held until the next stage takes it
  a_job_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_out_valid && !job_out_ready |=> job_out_valid && $stable(
      job_out_job
  ));

  // nothing leaves in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_hd_tvalid);

  a_reset_no_accept :
  assert property (@(posedge clk) !rst_n |-> !job_in_ready);

  // ---------------------------------------------------------------------------
  // Buffer ownership model
  // ---------------------------------------------------------------------------
  // A buffer is owned from its claim until the job that carries it is handed
  // on, and pending until that job enters the stage.
  logic [1:0] owned;
  logic [1:0] pending;
  logic       in_fire;
  logic       out_fire;
  logic       in_stage;
  logic       stage_hd_valid;
  logic       stage_hd_buf;

  assign in_fire  = job_in_valid && job_in_ready;
  assign out_fire = job_out_valid && job_out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned          <= '0;
      pending        <= '0;
      in_stage       <= 1'b0;
      stage_hd_valid <= 1'b0;
      stage_hd_buf   <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (hd_claim && hd_claim_buf == b[0]) begin
          owned[b]   <= 1'b1;
          pending[b] <= 1'b1;
        end else begin
          if (out_fire && job_out_job.hd_valid && job_out_job.hd_buf == b[0]) begin
            owned[b] <= 1'b0;
          end
          if (in_fire && job_in_hd_valid && job_in_hd_buf == b[0]) begin
            pending[b] <= 1'b0;
          end
        end
      end
      if (in_fire) begin
        in_stage       <= 1'b1;
        stage_hd_valid <= job_in_hd_valid;
        stage_hd_buf   <= job_in_hd_buf;
      end else if (out_fire) begin
        in_stage <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership properties
  // ---------------------------------------------------------------------------
  a_free_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) hd_free == ~owned)
  else $error("out stage: free %b with owned buffers %b", hd_free, owned);

  a_pending_owned :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~owned) == '0);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && job_out_job.hd_valid |-> owned[job_out_job.hd_buf] && !pending[job_out_job.hd_buf])
  else
    $error(
        "out stage: release of buffer %0d that is not held by an accepted job", job_out_job.hd_buf
    );

  a_stage_busy :
  assert property (@(posedge clk) disable iff (!rst_n) in_stage == !job_in_ready);

  a_stage_keeps_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_stage |-> job_out_job.hd_valid == stage_hd_valid && job_out_job.hd_buf == stage_hd_buf);

  a_stage_buffer_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_stage && stage_hd_valid |-> owned[stage_hd_buf] && !pending[stage_hd_buf]);

endmodule

bind sk_out_stage sk_out_stage_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reserved       (reserved),
    .hd_claim       (hd.claim),
    .hd_claim_buf   (hd.claim_buf),
    .hd_valid       (hd.valid[SIDE_LOWER]),
    .hd_buf_sel     (hd.buf_sel),
    .m_hd_tvalid    (m_hd_tvalid),
    .m_hd_tready    (m_hd_tready),
    .m_hd_tdata     (m_hd_tdata),
    .m_hd_tlast     (m_hd_tlast),
    .m_hd_tuser     (m_hd_tuser),
    .hd_free        (hd.free),
    .job_in_valid   (job_in.valid),
    .job_in_ready   (job_in.ready),
    .job_in_hd_valid(job_in.job.hd_valid),
    .job_in_hd_buf  (job_in.job.hd_buf),
    .job_out_valid  (job_out.valid),
    .job_out_ready  (job_out.ready),
    .job_out_job    (job_out.job)
);
