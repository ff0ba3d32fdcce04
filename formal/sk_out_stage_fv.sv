// =============================================================================
// sk_out_stage_fv.sv : proof harness of the output stage
// =============================================================================
module sk_out_stage_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decoder side, free
    input logic               claim,
    input logic               claim_buf,
    input sides_t             hd_valid,
    input logic               hd_buf_sel,
    input logic   [COL_W-1:0] hd_col,
    input logic   [LANES-1:0] hd_bits,

    // job handoff, free
    input logic job_in_valid,
    input job_t job_in_job,
    input logic job_out_ready,

    // stream sink, free
    input logic m_hd_tready
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  sk_hd_if hd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_job_if job_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_job_if job_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                  m_hd_tvalid;
  logic [OUT_DATA_W-1:0] m_hd_tdata;
  logic                  m_hd_tlast;
  logic [OUT_USER_W-1:0] m_hd_tuser;
  logic                  busy;

  assign hd.claim      = claim;
  assign hd.claim_buf  = claim_buf;
  assign hd.valid      = hd_valid;
  assign hd.buf_sel    = hd_buf_sel;
  assign hd.col        = hd_col;
  assign hd.bits       = hd_bits;
  assign job_in.valid  = job_in_valid;
  assign job_in.job    = job_in_job;
  assign job_out.ready = job_out_ready;

  sk_out_stage u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .hd         (hd),
      .job_in     (job_in),
      .job_out    (job_out),
      .m_hd_tvalid(m_hd_tvalid),
      .m_hd_tready(m_hd_tready),
      .m_hd_tdata (m_hd_tdata),
      .m_hd_tlast (m_hd_tlast),
      .m_hd_tuser (m_hd_tuser),
      .busy       (busy)
  );

  // ===========================================================================
  // Decoder and downstream rules
  // ===========================================================================
  // The buffer ownership and token queue model is that of the bound checker
  // u_dut.u_chk, whose assertions this proof closes. The decoder claims a
  // free buffer, writes only buffers whose releasing job has not yet been
  // handed over, hands over a job with a packet only on such a buffer, and
  // keeps a token stable until it is taken.
  logic held_job;
  job_t held_token;

  always_ff @(posedge clk) begin
    held_job   <= rst_n && job_in_valid && !job_in.ready;
    held_token <= job_in_job;
  end

  always_comb begin
    if (rst_n) begin
      if (claim) begin
        assume (hd.free[claim_buf]);
      end
      if (hd_valid != SIDES_NONE) begin
        assume (u_dut.u_chk.pending[hd_buf_sel]);
      end
      if (job_in_valid && job_in_job.hd_valid) begin
        assume (u_dut.u_chk.pending[job_in_job.hd_buf]);
      end
      if (claim && job_in_valid && job_in_job.hd_valid) begin
        assume (claim_buf != job_in_job.hd_buf);
      end
      if (held_job) begin
        assume (job_in_valid && job_in_job == held_token);
      end
    end
  end

  // ===========================================================================
  // Design view
  // ===========================================================================
  // The second token slot of the design holds the marks of the second queued
  // job. The induction needs it.
  always_comb begin
    if (rst_n && u_dut.u_chk.count == 2'd2) begin
      assert (u_dut.token[1].hd_valid == u_dut.u_chk.queue[1].hd_valid);
      assert (u_dut.token[1].hd_buf == u_dut.u_chk.queue[1].hd_buf);
      assert ((u_dut.token[1].hd_valid && u_dut.token[1].hd_release)
              == u_dut.u_chk.queue[1].frees);
      assert (u_dut.token[1].desc.job_id == u_dut.u_chk.queue[1].job_id);
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The checker's reset check is not read here, so nothing leaves the cycle
  // after reset is checked by the harness.
  logic in_reset;

  always_ff @(posedge clk) begin
    in_reset <= !rst_n;
  end

  always_comb begin
    if (rst_n && in_reset) begin
      assert (!m_hd_tvalid);
    end
  end

endmodule
