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
    input logic                  job_in_ready,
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

endmodule

bind sk_out_stage sk_out_stage_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserved     (reserved),
    .hd_claim     (hd.claim),
    .hd_claim_buf (hd.claim_buf),
    .hd_valid     (hd.valid),
    .hd_buf_sel   (hd.buf_sel),
    .m_hd_tvalid  (m_hd_tvalid),
    .m_hd_tready  (m_hd_tready),
    .m_hd_tdata   (m_hd_tdata),
    .m_hd_tlast   (m_hd_tlast),
    .m_hd_tuser   (m_hd_tuser),
    .job_in_ready (job_in.ready),
    .job_out_valid(job_out.valid),
    .job_out_ready(job_out.ready),
    .job_out_job  (job_out.job)
);
