// =============================================================================
// sk_rate_recovery.sv : LLR ingest, deinterleave stores and beat gather
// =============================================================================
module sk_rate_recovery
  import sk_pkg::*;
  import sk_input_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          sk_job_if.dst    job_in,
          sk_beat_if.dst   beat_in,
          sk_job_if.src    job_out,
          sk_cbuf_if.store cbuf
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LANE_N = LLR_PER_BEAT;
  localparam int STORE_DEPTH = E_MAX / LANE_N;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int BEAT_W = POS_W - 5;
  localparam int SETUP_CYCLES = 2;

  // (llr * scale + 8) >>> 4, saturated to +-31
  function automatic ch_t scale_llr(input llr_t llr, input logic [SCALE_W-1:0] scale);
    logic signed [LLR_W+SCALE_W:0] product;
    logic signed [LLR_W+SCALE_W:0] shifted;
    product = llr * $signed({1'b0, scale}) + 8;
    shifted = product >>> SCALE_FRAC;
    return sat_ch((SUM_W + 1)'(shifted));
  endfunction

  // ---------------------------------------------------------------------------
  // Ingest control
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    IN_IDLE,
    IN_SETUP,
    IN_DATA,
    IN_DRAIN,
    IN_FLUSH,
    IN_HAND
  } ingest_state_e;

  ingest_state_e              state;
  job_t                       job_q;
  logic                       store_q;
  logic          [       1:0] store_busy;
  logic          [       1:0] setup_count;
  logic          [BEAT_W-1:0] beat_count;
  logic          [BEAT_W-1:0] beat_total;
  logic                       length_error;

  logic                       job_accept;
  logic                       job_loaded;
  logic                       job_stored;
  logic                       job_ingest;
  logic                       hand_push;
  logic                       out_full;
  logic                       out_room;
  logic                       free_store;
  logic                       beat_fire;
  logic                       beat_final;
  logic                       corner_clear;
  logic                       corner_busy;
  logic                       store_wr_valid;
  logic                       raw_valid;
  logic                       scaled_valid;
  logic                       ingest_done;

  assign job_loaded    = (job_in.job.status.code == ST_DECODED);
  assign job_stored    = job_in.job.desc.stored;
  assign job_ingest    = job_loaded && !job_stored;
  assign free_store    = store_busy[0] ? 1'b1 : 1'b0;

  // Ready does not look at the offered job, because the front end's no-data
  // timer counts on it. A job that is not ingested therefore also waits for a
  // free store.
  assign job_in.ready  = rst_n && (state == IN_IDLE) && (store_busy != 2'b11) && out_room;
  assign job_accept    = job_in.valid && job_in.ready;

  assign beat_in.ready = rst_n && ((state == IN_DATA) || (state == IN_DRAIN));
  assign beat_fire     = beat_in.valid && beat_in.ready;
  assign beat_final    = (beat_count == beat_total - BEAT_W'(1));
  assign ingest_done   = !raw_valid && !scaled_valid && !corner_busy && !store_wr_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= IN_IDLE;
      store_q      <= 1'b0;
      setup_count  <= '0;
      beat_count   <= '0;
      length_error <= 1'b0;
    end else begin
      case (state)
        IN_IDLE: begin
          if (job_accept) begin
            store_q      <= free_store;
            setup_count  <= '0;
            beat_count   <= '0;
            length_error <= 1'b0;
            state        <= job_ingest ? IN_SETUP : IN_IDLE;
          end
        end
        IN_SETUP: begin
          setup_count <= setup_count + 2'd1;
          if (setup_count == 2'(SETUP_CYCLES - 1)) begin
            state <= IN_DATA;
          end
        end
        IN_DATA: begin
          if (beat_fire) begin
            beat_count <= beat_count + BEAT_W'(1);
            if (beat_in.last && beat_final) begin
              state <= IN_FLUSH;
            end else if (beat_in.last) begin
              length_error <= 1'b1;
              state        <= IN_HAND;
            end else if (beat_final) begin
              length_error <= 1'b1;
              state        <= IN_DRAIN;
            end
          end
        end
        IN_DRAIN: begin
          if (beat_fire && beat_in.last) begin
            state <= IN_HAND;
          end
        end
        IN_FLUSH: begin
          if (ingest_done) begin
            state <= IN_HAND;
          end
        end
        IN_HAND: begin
          if (!out_full) begin
            state <= IN_IDLE;
          end
        end
        default: state <= IN_IDLE;
      endcase
    end
  end

  // job fields
  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= job_in.job;
    end
  end

  assign beat_total   = BEAT_W'((job_q.desc.e + E_W'(LANE_N - 1)) >> 5);
  assign corner_clear = (state == IN_IDLE) || length_error;

  // store ownership
  logic release_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_busy <= '0;
    end else begin
      for (int store = 0; store < 2; store++) begin
        if (job_accept && job_ingest && free_store == 1'(store)) begin
          store_busy[store] <= 1'b1;
        end else if (hand_push && length_error && store_q == 1'(store)) begin
          store_busy[store] <= 1'b0;
        end else if (release_fire && cbuf.release_store == 1'(store)) begin
          store_busy[store] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job hand-off, in job order
  // ---------------------------------------------------------------------------
  // A stored job skips the ingest and queues its token at once. A stream job
  // queues its token once its store is written, and the job behind it enters
  // only when no stream token waits, unless a stored job lies ahead in the
  // load stage or the queue. Stream jobs alone therefore keep one token in
  // flight, while a stream job behind a stored job ingests during its load.
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic                   out_push;
  job_t                   out_push_job;
  logic                   out_pop;
  logic                   out_empty;
  job_t                   out_head;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W-1:0] out_stored;
  logic                   stream_waiting;
  logic                   stored_ahead;
  logic                   load_stored;

  assign hand_push      = (state == IN_HAND) && !out_full;
  assign out_push       = (job_accept && !job_ingest) || hand_push;
  assign out_pop        = job_out.valid && job_out.ready;
  assign stream_waiting = (out_count != out_stored);
  assign stored_ahead   = (out_stored != '0) || load_stored;
  assign out_room       = !out_full && (!stream_waiting || stored_ahead);

  always_comb begin
    if (hand_push) begin
      out_push_job       = job_q;
      out_push_job.store = store_q;
      if (length_error) begin
        out_push_job.status.code = ST_LENGTH_ERROR;
      end
    end else begin
      out_push_job = job_in.job;
    end
  end

  sk_input_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (out_push),
      .push_data(out_push_job),
      .pop      (out_pop),
      .head     (out_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  // stored tokens in the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_stored <= '0;
    end else begin
      out_stored <= out_stored + OUT_COUNT_W'(out_push && out_push_job.desc.stored)
                  - OUT_COUNT_W'(out_pop && out_head.desc.stored);
    end
  end

  // The load stage takes one job at a time, so the requests and the release
  // between two hand-offs are those of the last job handed on. A stored job
  // holds no store, so its requests read none and its release is ignored.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_stored <= 1'b0;
    end else if (out_pop) begin
      load_stored <= out_head.desc.stored;
    end
  end

  assign release_fire  = cbuf.release_valid && !load_stored;

  assign job_out.valid = !out_empty;
  assign job_out.job   = out_head;

  // ---------------------------------------------------------------------------
  // Position map of the ingested job
  // ---------------------------------------------------------------------------
  logic [  E_W-1:0] row_len;
  logic [POS_W-1:0] fill_lo;
  logic [POS_W-1:0] fill_hi;
  logic [POS_W-1:0] map_length_next;
  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] c0_next;
  logic [ E_W+16:0] third;

  assign third = job_q.desc.e[E_W-1:1] * 17'd43691;

  always_ff @(posedge clk) begin
    case (job_q.desc.qm)
      4'd1:    row_len <= job_q.desc.e;
      4'd2:    row_len <= job_q.desc.e >> 1;
      4'd4:    row_len <= job_q.desc.e >> 2;
      4'd6:    row_len <= E_W'(third >> 17);
      default: row_len <= job_q.desc.e >> 3;
    endcase
    fill_lo         <= POS_W'(job_q.kprime) - POS_W'({job_q.desc.zc, 1'b0});
    map_length_next <= job_q.desc.ncb - job_q.desc.filler;
    fill_hi         <= fill_lo + job_q.desc.filler;
    if (job_q.k0 >= fill_lo && job_q.k0 < fill_hi) begin
      first_pos <= fill_hi;
    end else begin
      first_pos <= job_q.k0;
    end
    c0_next <= (first_pos < fill_lo) ? first_pos : first_pos - job_q.desc.filler;
  end

  logic [  E_W-1:0] map_e      [2];
  logic [POS_W-1:0] map_ncb    [2];
  logic [POS_W-1:0] map_filler [2];
  logic [POS_W-1:0] map_fill_lo[2];
  logic [POS_W-1:0] map_fill_hi[2];
  logic [POS_W-1:0] map_first  [2];
  logic [POS_W-1:0] map_c0     [2];
  logic [POS_W-1:0] map_length [2];

  always_ff @(posedge clk) begin
    if (state == IN_FLUSH && ingest_done) begin
      map_e[store_q]       <= job_q.desc.e;
      map_ncb[store_q]     <= job_q.desc.ncb;
      map_filler[store_q]  <= job_q.desc.filler;
      map_fill_lo[store_q] <= fill_lo;
      map_fill_hi[store_q] <= fill_hi;
      map_first[store_q]   <= first_pos;
      map_c0[store_q]      <= c0_next;
      map_length[store_q]  <= map_length_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Scale and corner turn
  // ---------------------------------------------------------------------------
  // A beat is registered as it arrives and scaled in the next cycle, so that
  // the stream port, which carries the full input delay, feeds no multiplier.
  llr_t [ LANE_N-1:0] raw;
  logic [SCALE_W-1:0] raw_scale;
  logic               raw_end;
  ch_t  [ LANE_N-1:0] scaled;
  logic               scaled_end;

  always_ff @(posedge clk) begin
    if (!rst_n || corner_clear) begin
      raw_valid    <= 1'b0;
      raw_end      <= 1'b0;
      scaled_valid <= 1'b0;
      scaled_end   <= 1'b0;
    end else begin
      raw_valid    <= beat_fire && (state == IN_DATA);
      raw_end      <= beat_final;
      scaled_valid <= raw_valid;
      scaled_end   <= raw_end;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      raw       <= beat_in.data;
      raw_scale <= job_q.desc.llr_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (raw_valid) begin
      for (int lane = 0; lane < LANE_N; lane++) begin
        scaled[lane] <= scale_llr(raw[lane], raw_scale);
      end
    end
  end

  logic [LANE_N-1:0]                   wr_en;
  logic [LANE_N-1:0][STORE_ADDR_W-1:0] wr_addr;
  ch_t  [LANE_N-1:0]                   wr_data;

  sk_rr_corner #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_corner (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (corner_clear),
      .qm      (job_q.desc.qm),
      .row_len (row_len),
      .in_valid(scaled_valid),
      .in_data (scaled),
      .in_end  (scaled_end),
      .wr_valid(store_wr_valid),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .busy    (corner_busy)
  );

  // ---------------------------------------------------------------------------
  // Gather
  // ---------------------------------------------------------------------------
  logic                                rd_valid;
  logic                                rd_store;
  logic [LANE_N-1:0][STORE_ADDR_W-1:0] rd_addr;
  ch_t  [LANE_N-1:0]                   rd_data  [2];

  sk_rr_gather #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_gather (
      .clk        (clk),
      .rst_n      (rst_n),
      .map_e      (map_e),
      .map_ncb    (map_ncb),
      .map_filler (map_filler),
      .map_fill_lo(map_fill_lo),
      .map_fill_hi(map_fill_hi),
      .map_first  (map_first),
      .map_c0     (map_c0),
      .map_length (map_length),
      .req_valid  (cbuf.req_valid),
      .req_ready  (cbuf.req_ready),
      .req_store  (cbuf.req_store),
      .req_zero   (load_stored),
      .req_beat   (cbuf.req_beat),
      .rsp_valid  (cbuf.rsp_valid),
      .rsp_ready  (cbuf.rsp_ready),
      .rsp_sum    (cbuf.rsp_sum),
      .rsp_hit    (cbuf.rsp_hit),
      .rd_valid   (rd_valid),
      .rd_store   (rd_store),
      .rd_addr    (rd_addr),
      .rd_data    (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Deinterleave stores, one RAM per bank
  // ---------------------------------------------------------------------------
  for (genvar store = 0; store < 2; store++) begin : g_store
    for (genvar bank = 0; bank < LANE_N; bank++) begin : g_bank
      logic                    write;
      logic                    read;
      logic [STORE_ADDR_W-1:0] addr;

      assign write = store_wr_valid && wr_en[bank] && (store_q == 1'(store));
      assign read  = rd_valid && (rd_store == 1'(store));
      assign addr  = write ? wr_addr[bank] : rd_addr[bank];

      sk_ram_1p #(
          .DEPTH(STORE_DEPTH),
          .WIDTH(CH_W)
      ) u_ram (
          .clk  (clk),
          .en   (write || read),
          .we   (write),
          .addr (addr),
          .wdata(wr_data[bank]),
          .rdata(rd_data[store][bank])
      );
    end
  end

endmodule
