// =============================================================================
// sk_out_stage_chk.sv : assertions on the output stage
// =============================================================================
// Checks follow the reset as the unit's registers saw it at each edge,
// because the registered reset changes on the edge itself. The proofs read
// these checks too and have no sampled values, but their reset is a free
// input that the unit sees in the same cycle.
`ifdef FORMAL
`define SK_CHECKED_RESET rst_n
`else
`define SK_CHECKED_RESET $sampled(rst_n)
`endif

module sk_out_stage_chk
  import sk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic   [              1:0] reserved,
    input logic   [              1:0] token_valid,
    input logic                       engine_active,
    input logic                       hd_claim,
    input logic                       hd_claim_buf,
    input sides_t                     hd_valid,
    input logic                       hd_buf_sel,
    input logic                       m_hd_tvalid,
    input logic                       m_hd_tready,
    input logic   [   OUT_DATA_W-1:0] m_hd_tdata,
    input logic                       m_hd_tlast,
    input logic   [   OUT_USER_W-1:0] m_hd_tuser,
    input logic   [              1:0] hd_free,
    input logic                       job_in_valid,
    input logic                       job_in_ready,
    input logic                       job_in_hd_valid,
    input logic                       job_in_hd_buf,
    input logic                       job_in_hd_release,
    input logic   [     JOB_ID_W-1:0] job_in_job_id,
    input logic                       job_out_valid,
    input logic                       job_out_ready,
    input job_t                       job_out_job,
    input logic                       busy,
    input logic   [  TB_CONTEXTS-1:0] tb_open,
    input logic                       tb_step,
    input sides_t                     hd_trace_valid,
    input logic                       hd_trace_buf,
    input logic   [TRACE_INDEX_W-1:0] hd_trace_index,
    input sides_t                     hd_trace_done,
    input trace_t [        SIDES-1:0] out_slots,
    input trace_t                     trace_words
);

  localparam int TOKENS = 2;

  // Every property but a_reset_quiet is one expression without an
  // implication, so that the proof of sk_out_stage_fv reads the same checks.

  // stream held stable under backpressure
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !$past(
      rst_n && m_hd_tvalid && !m_hd_tready
  ) || m_hd_tvalid && {m_hd_tdata, m_hd_tlast, m_hd_tuser} == $past(
      {m_hd_tdata, m_hd_tlast, m_hd_tuser}
  ));

  // a claimed buffer must be free
  a_claim_free :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !hd_claim || !reserved[hd_claim_buf]);

  // hard decisions only into a reserved buffer
  a_write_reserved :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) hd_valid == '0 || reserved[hd_buf_sel]);

  // job held until the next stage takes it
  a_job_out_stable :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !$past(
      rst_n && job_out_valid && !job_out_ready
  ) || job_out_valid && job_out_job == $past(
      job_out_job
  ));

  // no token accepted in reset
  a_reset_no_accept :
  assert property (@(posedge clk) rst_n || !job_in_ready);

  // Nothing leaves in reset. This check has no one-expression form that
  // holds at the first clock, which has no past cycle, so the proof keeps its
  // own check of the cycle after reset.
`ifndef FORMAL
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_hd_tvalid);
`endif

  // ---------------------------------------------------------------------------
  // Buffer ownership and token order model
  // ---------------------------------------------------------------------------
  // A buffer is owned from its claim until the job that releases it is handed
  // on, and pending until that job enters the stage. A job with a packet
  // releases when it decoded alone or carries hd_release. The other job of a
  // pair can pass through the stage in between without touching either bit.
  typedef struct packed {
    logic                hd_valid;
    logic                hd_buf;
    logic                frees;
    logic [JOB_ID_W-1:0] job_id;
  } mark_t;

  logic  [       1:0] owned;
  logic  [       1:0] pending;
  logic               in_fire;
  logic               out_fire;
  logic               in_frees;
  logic               out_frees;
  mark_t              in_mark;
  mark_t              out_mark;
  mark_t [TOKENS-1:0] queue;
  logic  [       1:0] count;
  logic  [       1:0] in_slot;

  assign in_fire = job_in_valid && job_in_ready;
  assign out_fire = job_out_valid && job_out_ready;
  assign in_frees = job_in_hd_valid && job_in_hd_release;
  assign out_frees = job_out_job.hd_valid && job_out_job.hd_release;
  assign in_mark = '{job_in_hd_valid, job_in_hd_buf, in_frees, job_in_job_id};
  assign out_mark = '{job_out_job.hd_valid, job_out_job.hd_buf, out_frees, job_out_job.desc.job_id};
  assign in_slot = count - 2'(out_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      pending <= '0;
      count   <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (hd_claim && hd_claim_buf == b[0]) begin
          owned[b]   <= 1'b1;
          pending[b] <= 1'b1;
        end else begin
          if (out_fire && out_frees && job_out_job.hd_buf == b[0]) begin
            owned[b] <= 1'b0;
          end
          if (in_fire && in_frees && job_in_hd_buf == b[0]) begin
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

  // ---------------------------------------------------------------------------
  // Ownership properties
  // ---------------------------------------------------------------------------
  a_free_not_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) hd_free == ~owned)
  else $error("out stage: free %b with owned buffers %b", hd_free, owned);

  a_pending_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) (pending & ~owned) == '0);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(out_fire && out_frees) || owned[job_out_job.hd_buf] && !pending[job_out_job.hd_buf])
  else
    $error(
        "out stage: release of buffer %0d that is not held by an accepted job", job_out_job.hd_buf
    );

  // Every queued job with a packet has its buffer held, and a job behind a
  // releasing job holds the other buffer.
  a_stage_buffer_owned :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    (!(count >= 2'd1 && queue[0].hd_valid) || owned[queue[0].hd_buf])
    && (!(count >= 2'd2 && queue[1].hd_valid) || owned[queue[1].hd_buf])
    && (!(count >= 2'd2 && queue[0].frees && queue[1].hd_valid)
        || queue[1].hd_buf != queue[0].hd_buf));

  // a queued releasing job has taken its buffer out of pending
  a_stage_release_entered :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    (!(count >= 2'd1 && queue[0].hd_valid && queue[0].frees) || !pending[queue[0].hd_buf])
    && (!(count >= 2'd2 && queue[1].hd_valid && queue[1].frees)
        || !pending[queue[1].hd_buf]));

  // ---------------------------------------------------------------------------
  // Token queue properties
  // ---------------------------------------------------------------------------
  // Tokens are accepted while fewer than two are held. The reset term keeps
  // the property true in the last reset cycle, whose edge the registered
  // reset no longer disables.
  a_queue_ready :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    job_in_ready == (rst_n && (count < 2'(TOKENS))))
  else $error("out stage: ready %b with %0d tokens held", job_in_ready, count);

  // the token slots follow the model, and only a held job with a packet is packed
  a_queue_tracked :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    count <= 2'(TOKENS)
    && token_valid == ((count == 2'd0) ? 2'b00 : (count == 2'd1) ? 2'b01 : 2'b11)
    && (engine_active -> count != '0)
    && (engine_active && !job_out_valid -> queue[0].hd_valid));

  a_handoff_queued :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !job_out_valid || count != '0);

  // the oldest token leaves first, with the buffer marks it came with
  a_queue_order :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) count == '0 || out_mark == queue[0])
  else
    $error("out stage: job %0d offered ahead of job %0d", job_out_job.desc.job_id, queue[0].job_id);

  // A packet belongs to the oldest token, which has hard decisions and is
  // handed on only after the packet's last beat has left.
  a_packet_of_head :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !m_hd_tvalid || count != '0 && queue[0].hd_valid
                    && m_hd_tuser[JOB_ID_W-1:0] == queue[0].job_id && !job_out_valid);

  // a NO_BUFFER job sends no packet
  a_no_buffer_no_packet :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(m_hd_tvalid && count != '0 && job_out_job.status.code == ST_NO_BUFFER))
  else $error("out stage: packet of NO_BUFFER job %0d", job_out_job.desc.job_id);

  a_busy_queued :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) count == '0 || busy);

  // ---------------------------------------------------------------------------
  // Transport blocks
  // ---------------------------------------------------------------------------
  // The token offered for hand-off is the head token at every cycle, so the
  // TB flags are checked on it while it is held, before and after the step.
  localparam int USER_FLAGS = JOB_ID_W + 4;
  localparam int SHARE_BEATS_W = 16;

  logic                     head_held;
  logic                     head_marked;
  logic                     head_last;
  logic [SHARE_BEATS_W-1:0] packet_beats;
  logic [SHARE_BEATS_W-1:0] share_beats;

  // beats of a marked packet, from the lengths of the share
  function automatic logic [SHARE_BEATS_W-1:0] share_beats_of(
      input logic [KP_W-1:0] kprime, input logic [CB_W-1:0] cb_index,
      input logic [CB_W-1:0] cb_count, input logic [1:0] crc_type);
    int crc_bits;
    int tb_crc_bits;
    int share;
    crc_bits    = (cb_count > CB_W'(1)) ? 24 : 0;
    tb_crc_bits = (cb_count > CB_W'(1) || crc_type == CRC_24A) ? 24 : 16;
    share       = int'(kprime) - crc_bits;
    if (cb_index == cb_count - CB_W'(1)) share = share - tb_crc_bits;
    return SHARE_BEATS_W'((share + OUT_DATA_W - 1) / OUT_DATA_W);
  endfunction

  assign head_held = count != '0;
  assign head_marked = job_out_job.desc.tb_mark && job_out_job.status.code != ST_INVALID;
  assign head_last = job_out_job.desc.cb_index == job_out_job.desc.cb_count - CB_W'(1);
  assign share_beats = share_beats_of(
      job_out_job.kprime,
      job_out_job.desc.cb_index,
      job_out_job.desc.cb_count,
      job_out_job.desc.crc_type
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_beats <= '0;
    end else if (m_hd_tvalid && m_hd_tready) begin
      packet_beats <= m_hd_tlast ? '0 : packet_beats + SHARE_BEATS_W'(1);
    end
  end

  // a context closes only on the step of its TB's last codeblock
  a_tb_close_last :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET) !$past(
      rst_n
  ) || ($past(
      tb_open
  ) & ~tb_open) == '0 || $past(
      tb_step && head_last
  ) && ($past(
      tb_open
  ) & ~tb_open) == (TB_CONTEXTS'(1) << $past(
      job_out_job.desc.tb_context
  )));

  a_tb_closed_last :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(head_held && job_out_job.status.flags[FL_TB_CLOSED]) || head_last);

  a_tb_crc_fail_closed :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    (!(head_held && job_out_job.status.flags[FL_TB_CRC_FAIL])
     || job_out_job.status.flags[FL_TB_CLOSED])
    && (!(m_hd_tvalid && m_hd_tlast && m_hd_tuser[USER_FLAGS+FL_TB_CRC_FAIL])
        || m_hd_tuser[USER_FLAGS+FL_TB_CLOSED]));

  // a marked job that was not decoded leaves its TB incomplete
  a_tb_not_decoded_incomplete :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(head_held && head_marked && job_out_job.status.code != ST_DECODED
      && job_out_job.status.flags[FL_TB_CLOSED]) || job_out_job.status.flags[FL_TB_INCOMPLETE]);

  // no TB flag on an unmarked or INVALID job, in its token or its TUSER
  a_tb_flags_marked :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    (!(head_held && !head_marked)
     || job_out_job.status.flags[FL_TB_INCOMPLETE:FL_TB_CLOSED] == '0)
    && (!(m_hd_tvalid && head_held && !head_marked)
        || m_hd_tuser[USER_FLAGS+FL_TB_CLOSED+:3] == '0));

  a_tb_packet_beats :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(m_hd_tvalid && m_hd_tready && m_hd_tlast && head_held && head_marked)
    || packet_beats + SHARE_BEATS_W'(1) == share_beats)
  else
    $error(
        "out stage: marked job %0d sent %0d beats, share has %0d",
        job_out_job.desc.job_id,
        packet_beats + SHARE_BEATS_W'(1),
        share_beats
    );

  // ---------------------------------------------------------------------------
  // Trace slots
  // ---------------------------------------------------------------------------
  // A slot settles at its trace_done and opens again at the claim of its
  // buffer. out_slots are the two slots of the offered job's buffer, of which
  // an upper half job reads the upper one and any other job the lower.
  logic        [1:0][SIDES-1:0] slot_settled;
  logic                         out_side;
  logic                         out_decoded;
  logic                         out_settled;
  trace_t                       out_slot;
  trace_word_t                  out_last_word;
  trace_t                       words_kept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_settled <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (hd_claim && hd_claim_buf == b[0]) begin
          slot_settled[b] <= '0;
        end else if (hd_trace_buf == b[0]) begin
          slot_settled[b] <= slot_settled[b] | hd_trace_done;
        end
      end
    end
  end

  assign out_side      = job_out_job.sides == SIDES_UPPER;
  assign out_decoded   = job_out_job.status.code == ST_DECODED;
  assign out_settled   = job_out_job.hd_valid && slot_settled[job_out_job.hd_buf][out_side];
  assign out_slot      = out_slots[out_side];
  assign out_last_word = out_slot[TRACE_INDEX_W'(job_out_job.iters-ITER_W'(1))];

  always_comb begin
    for (int w = 0; w < TRACE_WORDS; w++) begin
      words_kept[w] = (out_decoded && w < int'(job_out_job.iters)) ? '1 : '0;
    end
  end

  // a slot write stays within the slot
  a_trace_index :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    hd_trace_valid == SIDES_NONE || int'(hd_trace_index) < TRACE_WORDS);

  // no trace write into a settled slot
  a_trace_write_open :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    (hd_trace_valid & slot_settled[hd_trace_buf]) == SIDES_NONE)
  else
    $error(
        "out stage: trace write on sides %b of settled buffer %0d", hd_trace_valid, hd_trace_buf
    );

  // a traced decode is offered only from its settled slot
  a_trace_settled :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(job_out_valid && job_out_job.desc.trace && out_decoded) || out_settled)
  else $error("out stage: traced job %0d offered before its slot settled", job_out_job.desc.job_id);

  // no word past the iterations run, and none without a decode
  a_trace_masked :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !job_out_valid || (trace_words & ~words_kept) == '0)
  else
    $error(
        "out stage: job %0d, code %0d, hands on trace words past its %0d iterations",
        job_out_job.desc.job_id,
        job_out_job.status.code,
        job_out_job.iters
    );

  // Unless layer-level termination is on, NOT_CONFIRMED is set exactly when
  // the last iteration run left a flip or an odd parity. Only a settled slot is
  // sure to hold that word, so an untraced job handed on before its slot
  // settles goes unchecked. The proof leaves the decoder's words and flags
  // free and does not read this check.
`ifndef FORMAL
  a_trace_not_confirmed :
  assert property (@(posedge clk) disable iff (!`SK_CHECKED_RESET)
    !(out_fire && out_decoded && !(job_out_job.desc.et_enable && job_out_job.desc.et_layer)
      && job_out_job.iters != '0 && out_settled)
    || job_out_job.status.flags[FL_NOT_CONFIRMED] == (out_last_word != '0))
  else
    $error(
        "out stage: job %0d NOT_CONFIRMED %b with word %0d of its trace %h",
        job_out_job.desc.job_id,
        job_out_job.status.flags[FL_NOT_CONFIRMED],
        job_out_job.iters - ITER_W'(1),
        out_last_word
    );
`endif

endmodule

bind sk_out_stage sk_out_stage_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .reserved         (reserved),
    .token_valid      (token_valid),
    .engine_active    (state != S_IDLE),
    .hd_claim         (hd.claim),
    .hd_claim_buf     (hd.claim_buf),
    .hd_valid         (hd.valid),
    .hd_buf_sel       (hd.buf_sel),
    .m_hd_tvalid      (m_hd_tvalid),
    .m_hd_tready      (m_hd_tready),
    .m_hd_tdata       (m_hd_tdata),
    .m_hd_tlast       (m_hd_tlast),
    .m_hd_tuser       (m_hd_tuser),
    .hd_free          (hd.free),
    .job_in_valid     (job_in.valid),
    .job_in_ready     (job_in.ready),
    .job_in_hd_valid  (job_in.job.hd_valid),
    .job_in_hd_buf    (job_in.job.hd_buf),
    .job_in_hd_release(job_in.job.hd_release),
    .job_in_job_id    (job_in.job.desc.job_id),
    .job_out_valid    (job_out.valid),
    .job_out_ready    (job_out.ready),
    .job_out_job      (job_out.job),
    .busy             (busy),
    .tb_open          (tb_open),
    .tb_step          (tb_step),
    .hd_trace_valid   (hd.trace_valid),
    .hd_trace_buf     (hd.trace_buf),
    .hd_trace_index   (hd.trace_index),
    .hd_trace_done    (hd.trace_done),
    .out_slots        (trace_store[job_out.job.hd_buf]),
    .trace_words      (trace_out.words)
);

`undef SK_CHECKED_RESET
