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
  // Buffer ownership and token order
  // ===========================================================================
  // A buffer is owned from its claim until the output stage hands on the job
  // that releases it, and pending until that job enters the stage. The queue
  // holds the buffer marks of the accepted tokens, oldest first.
  localparam int TOKENS = 2;

  typedef struct packed {
    logic hd_valid;
    logic hd_buf;
    logic frees;
  } mark_t;

  logic  [1:0] owned;
  logic  [1:0] pending;
  logic        in_fire;
  logic        out_fire;
  logic        in_frees;
  logic        out_frees;
  mark_t       in_mark;
  mark_t       out_mark;
  mark_t       next_mark;
  mark_t       queue     [TOKENS];
  logic  [1:0] count;
  logic  [1:0] in_slot;

  assign in_fire  = job_in.valid && job_in.ready;
  assign out_fire = job_out.valid && job_out.ready;

  // a job with a packet frees its buffer when it decoded alone or carries
  // hd_release
  function automatic logic frees(input job_t job);
    return job.hd_valid && job.hd_release;
  endfunction

  assign in_mark   = '{job_in_job.hd_valid, job_in_job.hd_buf, frees(job_in_job)};
  assign out_mark  = '{job_out.job.hd_valid, job_out.job.hd_buf, frees(job_out.job)};
  assign next_mark = '{u_dut.token[1].hd_valid, u_dut.token[1].hd_buf, frees(u_dut.token[1])};
  assign in_frees  = in_fire && frees(job_in_job);
  assign out_frees = out_fire && frees(job_out.job);
  assign in_slot   = count - 2'(out_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      pending <= '0;
      count   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (claim && claim_buf == b[0]) begin
          owned[b]   <= 1'b1;
          pending[b] <= 1'b1;
        end else begin
          if (out_frees && job_out.job.hd_buf == b[0]) begin
            owned[b] <= 1'b0;
          end
          if (in_frees && job_in_job.hd_buf == b[0]) begin
            pending[b] <= 1'b0;
          end
        end
      end
      count <= count + 2'(in_fire) - 2'(out_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire) begin
      queue[0] <= queue[1];
    end
    if (in_fire && in_slot < 2'(TOKENS)) begin
      queue[in_slot[0]] <= in_mark;
    end
  end

  // ===========================================================================
  // Decoder and downstream rules
  // ===========================================================================
  // The decoder claims a free buffer, writes only buffers whose releasing job
  // has not yet been handed over, hands over a job with a packet only on such
  // a buffer, and keeps a token stable until it is taken.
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

      // a released buffer was owned and its releasing job had entered
      if (out_frees) begin
        assert (owned[job_out.job.hd_buf] && !pending[job_out.job.hd_buf]);
      end

      // two tokens at most, handed on oldest first
      assert (job_in.ready == (count < 2'(TOKENS)));
      if (job_out.valid) begin
        assert (count != '0);
      end
      if (count != '0) begin
        assert (out_mark == queue[0]);
        assert (busy);
      end

      // The token slots follow the queue, and only a held job with hard
      // decisions is packed. The induction needs both.
      assert (count <= 2'(TOKENS));
      assert (u_dut.token_valid == ((count == 2'd0) ? 2'b00 : (count == 2'd1) ? 2'b01 : 2'b11));
      if (count == 2'd2) begin
        assert (next_mark == queue[1]);
      end
      if (u_dut.state != '0) begin
        assert (count != '0);
        if (!job_out.valid) begin
          assert (queue[0].hd_valid);
        end
      end

      // queued jobs keep their buffers, and a job behind a releasing job holds
      // the other buffer
      if (count == 2'd2 && queue[0].frees && queue[1].hd_valid) begin
        assert (queue[1].hd_buf != queue[0].hd_buf);
      end
      for (int i = 0; i < TOKENS; i++) begin
        if (count > 2'(i) && queue[i].hd_valid) begin
          assert (owned[queue[i].hd_buf]);
          if (queue[i].frees) begin
            assert (!pending[queue[i].hd_buf]);
          end
        end
      end

      // a packet belongs to the oldest token, which is handed on after it
      if (m_hd_tvalid) begin
        assert (count != '0 && queue[0].hd_valid);
        assert (!job_out.valid);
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
