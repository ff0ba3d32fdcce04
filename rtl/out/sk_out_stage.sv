// =============================================================================
// sk_out_stage.sv : hard-decision buffers, output stream and CRC checks
// =============================================================================
module sk_out_stage
  import sk_pkg::*;
  import sk_crc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sk_hd_if.output_stage hd,
    sk_job_if.dst         job_in,
    sk_job_if.src         job_out,
    sk_trace_if.src       trace_out,

    output logic                  m_hd_tvalid,
    input  logic                  m_hd_tready,
    output logic [OUT_DATA_W-1:0] m_hd_tdata,
    output logic                  m_hd_tlast,
    output logic [OUT_USER_W-1:0] m_hd_tuser,

    output logic busy
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int BUFFERS = 2;
  localparam int TOKENS = 2;
  localparam int HD_DEPTH = BUFFERS * KB_MAX;
  localparam int HD_ADDR_W = $clog2(HD_DEPTH);
  localparam int ACC_W = OUT_DATA_W + LANES;
  localparam int CNT_W = $clog2(ACC_W + 1);
  localparam int BEAT_W = KP_W - $clog2(OUT_DATA_W) + 1;
  localparam int BEAT_SHIFT = $clog2(OUT_DATA_W);
  localparam logic [KP_W:0] BITS_ROUND = (KP_W + 1)'(OUT_DATA_W - 1);

  // A token can arrive while the last hard-decision writes of its job are
  // still in the inverse shifter, so the first column read waits SETTLE cycles.
  localparam int SETTLE = 4;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SETTLE,
    S_PACK,
    S_MERGE,
    S_CLOSE,
    S_DRAIN,
    S_HANDOFF
  } state_e;

  // ===========================================================================
  // Buffer reservation
  // ===========================================================================
  logic [BUFFERS-1:0] reserved;
  logic               release_valid;
  logic               release_buf;

  assign hd.free = ~reserved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (hd.claim && hd.claim_buf == b[0]) begin
          reserved[b] <= 1'b1;
        end else if (release_valid && release_buf == b[0]) begin
          reserved[b] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Token queue
  // ===========================================================================
  // Slot 0 holds the job being streamed or handed on, slot 1 the job after it,
  // so the second job of a pair can be handed on while the first streams.
  job_t                 token         [TOKENS];
  logic    [TOKENS-1:0] token_valid;
  logic                 token_push;
  logic                 token_pop;
  logic                 status_update;
  job_t                 head;
  status_t              final_status;

  assign head         = token[0];
  assign job_in.ready = rst_n && !token_valid[TOKENS-1];
  assign token_push   = job_in.valid && job_in.ready;
  assign token_pop    = job_out.valid && job_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= '0;
    end else begin
      case ({
        token_push, token_pop
      })
        2'b10:   token_valid <= {token_valid[0], 1'b1};
        2'b01:   token_valid <= {1'b0, token_valid[1]};
        default: token_valid <= token_valid;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (token_pop) begin
      token[0] <= token_valid[1] ? token[1] : job_in.job;
    end else if (token_push && !token_valid[0]) begin
      token[0] <= job_in.job;
    end else if (status_update) begin
      token[0].status <= final_status;
    end
    if (token_push && token_valid[0] && !token_pop) begin
      token[1] <= job_in.job;
    end
  end

  // ===========================================================================
  // Hard-decision store, one RAM per side
  // ===========================================================================
  logic                                 rd_en;
  logic [    SIDES-1:0]                 side_rd_en;
  logic [HD_ADDR_W-1:0]                 rd_addr;
  logic [    SIDES-1:0][HALF_LANES-1:0] side_rd_data;
  logic [    LANES-1:0]                 rd_data;
  logic [HD_ADDR_W-1:0]                 wr_addr;

  assign wr_addr = hd.buf_sel ? HD_ADDR_W'(KB_MAX) + HD_ADDR_W'(hd.col) : HD_ADDR_W'(hd.col);

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    assign side_rd_en[s] = rd_en && head.sides[s];

    sk_ram_1r1w #(
        .DEPTH(HD_DEPTH),
        .WIDTH(HALF_LANES)
    ) u_store (
        .clk  (clk),
        .re   (side_rd_en[s]),
        .raddr(rd_addr),
        .rdata(side_rd_data[s]),
        .we   (hd.valid[s]),
        .waddr(wr_addr),
        .wdata(hd.bits[s*HALF_LANES+:HALF_LANES])
    );
  end

  // An upper half job reads lanes H to H + Zc - 1 as its bits 0 to Zc - 1.
  assign rd_data = (head.sides == SIDES_UPPER) ? LANES'(side_rd_data[SIDE_UPPER]) : side_rd_data;

  // ===========================================================================
  // Trace store, one slot per side of each buffer
  // ===========================================================================
  // A slot is claimed with its buffer and settles at trace_done, from which
  // its words are final. A full job keeps its trace in the lower slot.
  trace_t [BUFFERS-1:0][SIDES-1:0] trace_store;
  logic   [BUFFERS-1:0][SIDES-1:0] settled;
  logic                            head_side;
  trace_t                          head_slot;
  trace_t                          head_words;
  logic                            head_traced;
  logic                            trace_ready;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (hd.trace_valid[s]) begin
        trace_store[hd.trace_buf][s][hd.trace_index] <= hd.trace_word[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int s = 0; s < SIDES; s++) begin
          if (hd.claim && hd.claim_buf == b[0]) begin
            settled[b][s] <= 1'b0;
          end else if (hd.trace_done[s] && hd.trace_buf == b[0]) begin
            settled[b][s] <= 1'b1;
          end
        end
      end
    end
  end

  assign head_side = (head.sides == SIDES_UPPER) ? 1'(SIDE_UPPER) : 1'(SIDE_LOWER);
  assign head_slot = trace_store[head.hd_buf][head_side];

  // words of iterations that did not run, and every word without a decode, are 0
  always_comb begin
    for (int w = 0; w < TRACE_WORDS; w++) begin
      head_words[w] = (head.status.code == ST_DECODED && w < int'(head.iters)) ? head_slot[w] : '0;
    end
  end

  assign trace_out.words = head_words;

  // a traced decode is handed on once its slot has settled
  assign head_traced = head.desc.trace && head.status.code == ST_DECODED;
  assign trace_ready = !head_traced || settled[head.hd_buf][head_side];

  // ===========================================================================
  // Packing state
  // ===========================================================================
  state_e                  state;
  logic   [     ACC_W-1:0] acc;
  logic   [     CNT_W-1:0] cnt;
  logic   [      KP_W-1:0] load_left;
  logic   [     COL_W-1:0] col_next;
  logic   [           2:0] settle_count;
  logic   [     CRC_W-1:0] crc;
  logic   [      ZC_W-1:0] col_bits;
  logic   [     LANES-1:0] col_mask;
  logic   [     ACC_W-1:0] merged;
  logic   [    BEAT_W-1:0] beat_index;
  logic   [OUT_DATA_W-1:0] tail;

  // output register
  logic                    o_valid;
  logic   [OUT_DATA_W-1:0] o_data;
  logic                    o_last;
  logic   [OUT_USER_W-1:0] o_user;

  logic                    beat_avail;
  logic                    beat_last;
  logic                    beat_take;
  logic                    beat_shown;
  logic                    beat_tail;
  logic                    close_take;
  logic                    o_load;
  logic   [     CRC_W-1:0] crc_next;
  logic   [     CRC_W-1:0] crc_final;

  // ===========================================================================
  // CRC over one beat, first bit in bit 0
  // ===========================================================================
  localparam crc_taps_t TAPS_24A = crc_taps(CRC_24A);
  localparam crc_taps_t TAPS_24B = crc_taps(CRC_24B);
  localparam crc_taps_t TAPS_16 = crc_taps(CRC_16);

  function automatic crc_t crc_beat(input crc_t state_in, input beat_t data,
                                    input logic [1:0] crc_type);
    case (crc_type)
      CRC_24A: return crc_apply(TAPS_24A, state_in, data);
      CRC_24B: return crc_apply(TAPS_24B, state_in, data);
      default: return crc_apply(TAPS_16, state_in, data);
    endcase
  endfunction

  // ===========================================================================
  // Transport-block share and TB check
  // ===========================================================================
  logic                   tb_job;
  logic                   tb_step_alone;
  logic                   tb_start;
  logic                   tb_step;
  logic                   tb_beat;
  logic [            2:0] tb_pad;
  logic [    FLAGS_W-1:0] tb_flags;
  logic [TB_CONTEXTS-1:0] tb_open;
  logic                   cb_last;
  logic [       KP_W-1:0] part_bits;
  logic [       KP_W-1:0] share_bits;
  logic [       KP_W-1:0] tb_crc_bits;
  logic [     BEAT_W-1:0] part_beats;
  logic [     BEAT_W-1:0] share_beats;
  logic [ OUT_DATA_W-1:0] share_mask;

  assign tb_job = head.desc.tb_mark && (head.status.code != ST_INVALID);
  assign cb_last = head.desc.cb_index == head.desc.cb_count - CB_W'(1);
  assign tb_crc_bits = tb_crc_length(head.desc.cb_count, head.desc.crc_type);
  assign part_bits = head.kprime - tb_cb_crc_length(head.desc.cb_count);
  assign share_bits = cb_last ? part_bits - tb_crc_bits : part_bits;
  assign part_beats = BEAT_W'(({1'b0, part_bits} + BITS_ROUND) >> BEAT_SHIFT);
  assign share_beats = BEAT_W'(({1'b0, share_bits} + BITS_ROUND) >> BEAT_SHIFT);

  // Parts and shares are whole bytes, so the last beat of each keeps
  // share_bits[5:3] bytes, or all eight when that is zero.
  always_comb begin
    for (int i = 0; i < OUT_DATA_W; i++) begin
      share_mask[i] = (share_bits[5:3] == '0) || ((i / 8) < int'(share_bits[5:3]));
    end
  end

  assign tb_pad = (beat_index == part_beats - BEAT_W'(1)) ? 3'(-part_bits[5:3]) : 3'd0;
  assign tb_beat = beat_take && tb_job && (beat_index < part_beats);

  // a marked job without a packet takes its step as it is picked up
  assign tb_step_alone = (state == S_IDLE) && token_valid[0] && !head.hd_valid && tb_job;
  assign tb_start = (state == S_IDLE) && token_valid[0] && head.hd_valid && tb_job;
  assign tb_step = tb_step_alone || close_take;

  sk_tb_check u_tb_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .mark        (head.desc.tb_mark),
      .tb_context  (head.desc.tb_context),
      .cb_index    (head.desc.cb_index),
      .cb_count    (head.desc.cb_count),
      .kprime      (head.kprime),
      .crc_type    (head.desc.crc_type),
      .code        (head.status.code),
      .start       (tb_start),
      .beat_valid  (tb_beat),
      .beat_data   (acc[OUT_DATA_W-1:0]),
      .beat_pad    (tb_pad),
      .step        (tb_step),
      .flags       (tb_flags),
      .context_open(tb_open)
  );

  // ===========================================================================
  // Beat formation
  // ===========================================================================
  assign col_bits = (load_left < KP_W'(head.desc.zc)) ? ZC_W'(load_left) : head.desc.zc;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      col_mask[i] = (i < int'(col_bits));
    end
  end

  assign merged = acc | (ACC_W'(rd_data & col_mask) << cnt);

  // A marked job sends only its share. Beats past the share are packed and
  // checked but not sent, and the last share beat waits in the tail register
  // until both CRC results are known.
  assign beat_avail   = (state == S_PACK)
                        && ((cnt >= CNT_W'(OUT_DATA_W)) || (load_left == '0 && cnt != '0));
  assign beat_last = (load_left == '0) && (cnt <= CNT_W'(OUT_DATA_W));
  assign beat_shown = !tb_job || (beat_index < share_beats - BEAT_W'(1));
  assign beat_tail = tb_job && (beat_index == share_beats - BEAT_W'(1));
  assign beat_take = beat_avail && (!beat_shown || !o_valid || m_hd_tready);
  assign close_take = (state == S_CLOSE) && (!o_valid || m_hd_tready);
  assign o_load = (beat_take && beat_shown) || close_take;
  assign crc_next = crc_beat(crc, acc[OUT_DATA_W-1:0], head.desc.crc_type);
  assign crc_final = (state == S_CLOSE) ? crc : crc_next;

  assign status_update = (beat_take && beat_last && !tb_job) || close_take || tb_step_alone;

  always_comb begin
    final_status = head.status;
    if (state != S_IDLE && head.desc.crc_type != CRC_NONE && crc_final != '0) begin
      final_status.flags[FL_CRC_FAIL] = 1'b1;
    end
    final_status.flags = final_status.flags | tb_flags;
  end

  assign rd_en   = (state == S_PACK) && !beat_avail && (load_left != '0);
  assign rd_addr = head.hd_buf ? HD_ADDR_W'(KB_MAX) + HD_ADDR_W'(col_next) : HD_ADDR_W'(col_next);

  // ===========================================================================
  // Control
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= S_IDLE;
      acc          <= '0;
      cnt          <= '0;
      load_left    <= '0;
      col_next     <= '0;
      settle_count <= '0;
      crc          <= '0;
      beat_index   <= '0;
    end else begin
      case (state)
        // a job without hard decisions sends no packet
        S_IDLE: begin
          if (token_valid[0]) begin
            acc          <= '0;
            cnt          <= '0;
            load_left    <= head.kprime;
            col_next     <= '0;
            crc          <= '0;
            beat_index   <= '0;
            settle_count <= '0;
            state        <= head.hd_valid ? S_SETTLE : S_HANDOFF;
          end
        end

        S_SETTLE: begin
          settle_count <= settle_count + 3'd1;
          if (settle_count == 3'(SETTLE - 1)) begin
            state <= S_PACK;
          end
        end

        S_PACK: begin
          if (beat_take) begin
            acc        <= acc >> OUT_DATA_W;
            cnt        <= (cnt >= CNT_W'(OUT_DATA_W)) ? cnt - CNT_W'(OUT_DATA_W) : '0;
            crc        <= crc_next;
            beat_index <= beat_index + BEAT_W'(1);
            if (beat_last) begin
              state <= tb_job ? S_CLOSE : S_DRAIN;
            end
          end else if (rd_en) begin
            state <= S_MERGE;
          end
        end

        S_MERGE: begin
          acc       <= merged;
          cnt       <= cnt + CNT_W'(col_bits);
          load_left <= load_left - KP_W'(col_bits);
          col_next  <= col_next + COL_W'(1);
          state     <= S_PACK;
        end

        // both CRC results known, the tail beat goes out with TLAST
        S_CLOSE: begin
          if (close_take) begin
            state <= S_DRAIN;
          end
        end

        // wait for the last beat to leave the output register and for the
        // trace of a traced decode
        S_DRAIN: begin
          if ((!o_valid || m_hd_tready) && trace_ready) begin
            state <= S_HANDOFF;
          end
        end

        S_HANDOFF: begin
          if (job_out.ready) begin
            state <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
      o_data  <= '0;
      o_last  <= 1'b0;
      o_user  <= '0;
    end else if (o_load) begin
      o_valid <= 1'b1;
      o_data  <= close_take ? tail : acc[OUT_DATA_W-1:0];
      o_last  <= close_take || (beat_last && !tb_job);
      o_user  <= {status_update ? final_status : status_t'('0), head.desc.job_id};
    end else if (m_hd_tready) begin
      o_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && beat_tail) begin
      tail <= acc[OUT_DATA_W-1:0] & share_mask;
    end
  end

  // The output register clears only at the end of the last reset cycle, so
  // the unit's reset closes the stream while it is asserted.
  assign m_hd_tvalid   = rst_n && o_valid;
  assign m_hd_tdata    = o_data;
  assign m_hd_tlast    = o_last;
  assign m_hd_tuser    = o_user;

  // ===========================================================================
  // Handoff and release
  // ===========================================================================
  // A job decoded alone frees its buffer at its handoff, after its TLAST. Of a
  // pair only the job marked hd_release frees it, so the buffer stays held for
  // the second packet.
  assign job_out.valid = (state == S_HANDOFF);
  assign job_out.job   = head;

  assign release_valid = token_pop && head.hd_valid && head.hd_release;
  assign release_buf   = head.hd_buf;

  assign busy          = (|token_valid) || o_valid;

endmodule
