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

    // trace slot writes, free
    input sides_t                          trace_valid,
    input logic                            trace_buf,
    input logic        [TRACE_INDEX_W-1:0] trace_index,
    input trace_word_t [        SIDES-1:0] trace_word,
    input sides_t                          trace_done,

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
  sk_hd_if hd ();
  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_trace_if trace_out ();

  logic                  m_hd_tvalid;
  logic [OUT_DATA_W-1:0] m_hd_tdata;
  logic                  m_hd_tlast;
  logic [OUT_USER_W-1:0] m_hd_tuser;
  logic                  busy;

  assign hd.claim       = claim;
  assign hd.claim_buf   = claim_buf;
  assign hd.valid       = hd_valid;
  assign hd.buf_sel     = hd_buf_sel;
  assign hd.col         = hd_col;
  assign hd.bits        = hd_bits;
  assign hd.trace_valid = trace_valid;
  assign hd.trace_buf   = trace_buf;
  assign hd.trace_index = trace_index;
  assign hd.trace_word  = trace_word;
  assign hd.trace_done  = trace_done;
  assign job_in.valid   = job_in_valid;
  assign job_in.job     = job_in_job;
  assign job_out.ready  = job_out_ready;

  sk_out_stage u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .hd         (hd),
      .job_in     (job_in),
      .job_out    (job_out),
      .trace_out  (trace_out),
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
  // keeps a token stable until it is taken. It writes no trace word into a
  // settled slot.
  logic held_job;
  job_t held_token;

  // A marked job that is not INVALID meets the validity rules of the front
  // end: r < C, CRC24B with C > 1, CRC24A or CRC16 with C = 1, whole-byte
  // parts and a share of at least one byte.
  function automatic logic tb_valid(input job_t job);
    int   part;
    int   share;
    logic count_ok;
    logic crc_ok;
    part  = int'(job.kprime) - ((job.desc.cb_count > CB_W'(1)) ? 24 : 0);
    share = part;
    if (job.desc.cb_index == job.desc.cb_count - CB_W'(1)) begin
      share = share - ((job.desc.cb_count > CB_W'(1) || job.desc.crc_type == CRC_24A) ? 24 : 16);
    end
    count_ok = job.desc.cb_count != '0 && job.desc.cb_index < job.desc.cb_count;
    crc_ok = (job.desc.cb_count > CB_W'(1)) ? job.desc.crc_type == CRC_24B
                                            : job.desc.crc_type == CRC_24A || job.desc.crc_type == CRC_16;
    return !job.desc.tb_mark || job.status.code == ST_INVALID
        || count_ok && crc_ok && part % 8 == 0 && share >= 8;
  endfunction

  // The status entering the stage carries no TB flag, and the lifting size
  // is one the build supports.
  function automatic logic tb_clean(input job_t job);
    return job.status.flags[FL_TB_INCOMPLETE:FL_TB_CLOSED] == '0 && job.desc.zc <= ZC_W'(ZC_MAX);
  endfunction

  // A NO_BUFFER job has no decode start and so no hard decisions, and a
  // decoded job has them.
  function automatic logic buffer_clean(input job_t job);
    return (job.status.code != ST_NO_BUFFER || !job.hd_valid)
        && (job.status.code != ST_DECODED || job.hd_valid);
  endfunction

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
      assume ((trace_valid & u_dut.u_chk.slot_settled[trace_buf]) == SIDES_NONE);
      if (job_in_valid) begin
        assume (tb_valid(job_in_job) && tb_clean(job_in_job) && buffer_clean(job_in_job));
      end
    end
  end

  // ===========================================================================
  // Design view
  // ===========================================================================
  // The second token slot of the design holds the marks of the second queued
  // job, and the settled flags follow the checker's. The induction needs it.
  always_comb begin
    if (rst_n) begin
      assert (u_dut.settled == u_dut.u_chk.slot_settled);
    end
    if (rst_n && u_dut.u_chk.count == 2'd2) begin
      assert (u_dut.token[1].hd_valid == u_dut.u_chk.queue[1].hd_valid);
      assert (u_dut.token[1].hd_buf == u_dut.u_chk.queue[1].hd_buf);
      assert ((u_dut.token[1].hd_valid && u_dut.token[1].hd_release) == u_dut.u_chk.queue[1].frees);
      assert (u_dut.token[1].desc.job_id == u_dut.u_chk.queue[1].job_id);
    end
  end

  // Queued tokens keep the TB rules, and the head takes its TB flags only in
  // its step. The packet of a marked head follows its share: the beats sent
  // or in the output register match the beats packed, the last share beat
  // waiting in the tail register.
  // state codes of sk_out_stage, in the order of its state_e
  localparam logic [2:0] PACK_IDLE = 3'd0;
  localparam logic [2:0] PACK_SETTLE = 3'd1;
  localparam logic [2:0] PACK_PACK = 3'd2;
  localparam logic [2:0] PACK_MERGE = 3'd3;
  localparam logic [2:0] PACK_CLOSE = 3'd4;
  localparam logic [2:0] PACK_DRAIN = 3'd5;
  localparam logic [2:0] PACK_HANDOFF = 3'd6;

  logic [ 2:0] state;
  logic [31:0] packed_bits;
  logic [31:0] shown_beats;

  assign state = u_dut.state;

  assign packed_bits = 32'(u_dut.beat_index) * OUT_DATA_W + 32'(u_dut.cnt) + 32'(u_dut.load_left);

  assign shown_beats = (u_dut.tb_job && u_dut.beat_index >= u_dut.share_beats)
                       ? 32'(u_dut.share_beats) - 1 : 32'(u_dut.beat_index);

  always_comb begin
    if (rst_n && u_dut.u_chk.count != '0) begin
      assert (tb_valid(u_dut.token[0]) && u_dut.token[0].desc.zc <= ZC_W'(ZC_MAX));
      assert (buffer_clean(u_dut.token[0]));
      if (state != PACK_DRAIN && state != PACK_HANDOFF) begin
        assert (tb_clean(u_dut.token[0]));
      end
    end
    if (rst_n && u_dut.u_chk.count == 2'd2) begin
      assert (tb_valid(u_dut.token[1]) && tb_clean(u_dut.token[1]) && buffer_clean(u_dut.token[1]));
    end
    if (rst_n && (state == PACK_IDLE || state == PACK_SETTLE || state == PACK_HANDOFF)) begin
      assert (!u_dut.o_valid && u_dut.u_chk.packet_beats == '0);
    end
    if (rst_n && state == PACK_SETTLE) begin
      assert (u_dut.beat_index == '0 && u_dut.cnt == '0 && u_dut.load_left == u_dut.head.kprime);
    end
    if (rst_n && (state == PACK_PACK || state == PACK_MERGE)) begin
      assert (packed_bits == 32'(u_dut.head.kprime));
      assert (32'(u_dut.u_chk.packet_beats) + 32'(u_dut.o_valid) == shown_beats);
    end
    if (rst_n && state == PACK_CLOSE) begin
      assert (u_dut.tb_job);
      assert (32'(u_dut.u_chk.packet_beats) + 32'(u_dut.o_valid) == 32'(u_dut.share_beats) - 1);
    end
    if (rst_n && (state == PACK_PACK || state == PACK_MERGE || state == PACK_CLOSE)) begin
      assert (!u_dut.o_valid || !u_dut.o_last);
    end
    if (rst_n && state == PACK_DRAIN) begin
      assert (!u_dut.o_valid || u_dut.o_last);
      assert (!u_dut.o_valid || !u_dut.tb_job
              || 32'(u_dut.u_chk.packet_beats) + 1 == 32'(u_dut.share_beats));
      assert (u_dut.o_valid || u_dut.u_chk.packet_beats == '0);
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
