// =============================================================================
// sk_out_stage_fv.sv : proof harness of the output stage
// =============================================================================
module sk_out_stage_fv
  import sk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,

    // decoder side, free
    input logic             claim,
    input logic             claim_buf,
    input logic             hd_valid,
    input logic             hd_buf_sel,
    input logic [COL_W-1:0] hd_col,
    input logic [LANES-1:0] hd_bits,

    // job handoff, free
    input logic             job_in_valid,
    input job_t             job_in_job,
    input logic             job_out_ready,

    // stream sink, free
    input logic             m_hd_tready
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
  sk_hd_if hd (.clk(clk), .rst_n(rst_n));
  sk_job_if job_in (.clk(clk), .rst_n(rst_n));
  sk_job_if job_out (.clk(clk), .rst_n(rst_n));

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
  // Buffer ownership
  // ===========================================================================
  // A buffer is owned from its claim until the output stage hands back the
  // job that carries it, and pending until that job enters the stage.
  logic [1:0] owned;
  logic [1:0] pending;
  logic       in_fire;
  logic       out_fire;
  logic       in_stage;
  logic       stage_hd_valid;
  logic       stage_hd_buf;

  assign in_fire  = job_in.valid && job_in.ready;
  assign out_fire = job_out.valid && job_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned    <= '0;
      pending  <= '0;
      in_stage <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (claim && claim_buf == b[0]) begin
          owned[b]   <= 1'b1;
          pending[b] <= 1'b1;
        end else begin
          if (out_fire && job_out.job.hd_valid && job_out.job.hd_buf == b[0]) begin
            owned[b] <= 1'b0;
          end
          if (in_fire && job_in_job.hd_valid && job_in_job.hd_buf == b[0]) begin
            pending[b] <= 1'b0;
          end
        end
      end
      if (in_fire) begin
        in_stage       <= 1'b1;
        stage_hd_valid <= job_in_job.hd_valid;
        stage_hd_buf   <= job_in_job.hd_buf;
      end else if (out_fire) begin
        in_stage <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Decoder and downstream rules
  // ===========================================================================
  // The decoder claims a free buffer, writes only buffers it holds, and hands
  // a job over with a stable token. Claims are one cycle apart.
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
      if (hd_valid) begin
        assume (pending[hd_buf_sel]);
      end
      if (job_in_valid && job_in_job.hd_valid) begin
        assume (pending[job_in_job.hd_buf]);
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
  // Stream reference
  // ===========================================================================
  logic                  stalled;
  logic [OUT_DATA_W-1:0] stalled_data;
  logic                  stalled_last;
  logic [OUT_USER_W-1:0] stalled_user;
  logic                  in_reset;

  always_ff @(posedge clk) begin
    stalled      <= rst_n && m_hd_tvalid && !m_hd_tready;
    stalled_data <= m_hd_tdata;
    stalled_last <= m_hd_tlast;
    stalled_user <= m_hd_tuser;
    in_reset     <= !rst_n;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin

      // a buffer is offered exactly while nobody owns it
      assert (hd.free == ~owned);
      assert ((pending & ~owned) == '0);

      // a released buffer was owned and its job had entered the stage
      if (out_fire && job_out.job.hd_valid) begin
        assert (owned[job_out.job.hd_buf] && !pending[job_out.job.hd_buf]);
      end

      // the job in the stage keeps its buffer
      assert (in_stage == !job_in.ready);
      if (in_stage) begin
        assert (job_out.job.hd_valid == stage_hd_valid);
        assert (job_out.job.hd_buf == stage_hd_buf);
        if (stage_hd_valid) begin
          assert (owned[stage_hd_buf] && !pending[stage_hd_buf]);
        end
      end

      // stream held under backpressure
      if (stalled) begin
        assert (m_hd_tvalid);
        assert (m_hd_tdata == stalled_data);
        assert (m_hd_tlast == stalled_last);
        assert (m_hd_tuser == stalled_user);
      end

      // nothing leaves the cycle after reset
      if (in_reset) begin
        assert (!m_hd_tvalid);
      end
    end
  end

endmodule
