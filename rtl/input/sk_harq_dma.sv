// =============================================================================
// sk_harq_dma.sv : HARQ combine, soft-buffer DMA and APP bank load
// =============================================================================
module sk_harq_dma
  import sk_pkg::*;
  import sk_input_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sk_job_if.dst         job_in,
          sk_job_if.src         job_out,
          sk_cbuf_if.load       cbuf,
          sk_app_load_if.loader app,
          sk_axi_if.mgr         axi
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int LANE_N = LLR_PER_BEAT;
  localparam int BURSTS_MAX = 8;
  localparam int BUF_DEPTH = BURSTS_MAX * BURST_MAX;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int SB_BEAT_W = POS_W - 4;
  localparam int BEAT_W = POS_W - 5;
  localparam int W_DEPTH = 8;
  localparam int GEAR_DEPTH = 4;
  localparam int PARAM_STEPS = 4;
  localparam int REQ_WINDOW = 12;
  localparam int DROP_W = 5;
  localparam int COLS_BG1 = 68;
  localparam int COLS_BG2 = 52;
  localparam int KB_BG1 = 22;
  localparam int KB_BG2 = 10;

  typedef enum logic [4:0] {
    DMA_IDLE,
    DMA_PARAM,
    DMA_CLAIM,
    DMA_HDR_WAIT,
    DMA_HDR_CHECK,
    DMA_COV_WAIT,
    DMA_PEND,
    DMA_PEND_B,
    DMA_WALK,
    DMA_RESTART_WAIT,
    DMA_RESTART,
    DMA_WALK_END,
    DMA_FINAL,
    DMA_FINAL_B,
    DMA_RELEASE,
    DMA_FLUSH,
    DMA_OUT,
    DMA_DROP,
    DMA_DRAIN
  } dma_state_e;

  dma_state_e                 state;
  job_t                       job_q;
  logic                       loaded_q;
  logic       [          2:0] param_count;

  // ---------------------------------------------------------------------------
  // Job geometry
  // ---------------------------------------------------------------------------
  logic       [   BEAT_W-1:0] data_beats;
  logic       [   BEAT_W-1:0] stored_beats;
  logic       [SB_BEAT_W-1:0] buffer_beats;
  logic       [    POS_W-1:0] fill_lo;
  logic       [    POS_W-1:0] fill_hi;
  logic       [    POS_W-1:0] first_pos;
  logic       [    POS_W-1:0] c0;
  logic       [    POS_W-1:0] length;
  logic       [    COL_W-1:0] columns;
  logic       [    COL_W-1:0] kb;

  always_ff @(posedge clk) begin
    data_beats   <= BEAT_W'((job_q.desc.ncb + NCB_W'(LANE_N - 1)) >> 5);
    buffer_beats <= SB_BEAT_W'(stored_beats) + SB_BEAT_W'(1);
    fill_lo      <= POS_W'(job_q.kprime) - POS_W'({job_q.desc.zc, 1'b0});
    fill_hi      <= fill_lo + job_q.desc.filler;
    length       <= job_q.desc.ncb - job_q.desc.filler;
    first_pos    <= (job_q.k0 >= fill_lo && job_q.k0 < fill_hi) ? fill_hi : job_q.k0;
    c0           <= (first_pos < fill_lo) ? first_pos : first_pos - job_q.desc.filler;
    columns      <= job_q.desc.bg ? COL_W'(COLS_BG2) : COL_W'(COLS_BG1);
    kb           <= job_q.desc.bg ? COL_W'(KB_BG2) : COL_W'(KB_BG1);
  end

  // stored data beats, half the walk beats in the 4-bit format
  always_ff @(posedge clk) begin
    if (job_q.desc.sb_format == SB_FORMAT_NIBBLE) begin
      stored_beats <= (data_beats + BEAT_W'(1)) >> 1;
    end else begin
      stored_beats <= data_beats;
    end
  end

  // ---------------------------------------------------------------------------
  // Submodule wiring
  // ---------------------------------------------------------------------------
  logic                  rd_start;
  logic                  rd_abort;
  logic                  rd_halt;
  logic [ SB_BEAT_W-1:0] rd_consumed;
  logic [ SB_BEAT_W-1:0] rd_arrived;
  logic                  rd_error;
  logic                  rd_idle;
  logic                  buf_re;
  logic [BUF_ADDR_W-1:0] buf_raddr;
  logic [AXI_DATA_W-1:0] buf_rdata;

  logic                  aw_push;
  logic [AXI_ADDR_W-1:0] aw_push_addr;
  logic [ AXI_LEN_W-1:0] aw_push_len;
  logic [           2:0] aw_count;
  logic                  w_push;
  logic [AXI_DATA_W-1:0] w_push_data;
  logic                  w_push_last;
  logic [           3:0] w_count;
  logic                  wr_resp;
  logic                  wr_resp_error;
  logic                  wr_idle;

  logic                  cov_start;
  logic                  cov_done;
  logic [  NCOL_MAX-1:0] cov_new;

  logic                  gear_start;
  logic                  gear_restart;
  logic                  gear_finish;
  logic                  gear_push;
  app_t [    LANE_N-1:0] gear_data;
  logic [           2:0] gear_count;
  logic                  gear_idle;
  logic                  gear_done;

  sk_harq_rd #(
      .BURSTS_MAX(BURSTS_MAX)
  ) u_rd (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (rd_start),
      .base     (job_q.desc.sb_addr),
      .beats    (buffer_beats),
      .abort    (rd_abort),
      .halt     (rd_halt),
      .consumed (rd_consumed),
      .arrived  (rd_arrived),
      .error    (rd_error),
      .idle     (rd_idle),
      .buf_re   (buf_re),
      .buf_raddr(buf_raddr),
      .buf_rdata(buf_rdata),
      .arvalid  (axi.arvalid),
      .arready  (axi.arready),
      .arid     (axi.arid),
      .araddr   (axi.araddr),
      .arlen    (axi.arlen),
      .rvalid   (axi.rvalid),
      .rready   (axi.rready),
      .rdata    (axi.rdata),
      .rresp    (axi.rresp),
      .rlast    (axi.rlast)
  );

  sk_harq_wr #(
      .W_DEPTH (W_DEPTH),
      .AW_DEPTH(4)
  ) u_wr (
      .clk         (clk),
      .rst_n       (rst_n),
      .aw_push     (aw_push),
      .aw_push_addr(aw_push_addr),
      .aw_push_len (aw_push_len),
      .aw_count    (aw_count),
      .w_push      (w_push),
      .w_push_data (w_push_data),
      .w_push_last (w_push_last),
      .w_count     (w_count),
      .resp_valid  (wr_resp),
      .resp_error  (wr_resp_error),
      .idle        (wr_idle),
      .awvalid     (axi.awvalid),
      .awready     (axi.awready),
      .awid        (axi.awid),
      .awaddr      (axi.awaddr),
      .awlen       (axi.awlen),
      .wvalid      (axi.wvalid),
      .wready      (axi.wready),
      .wdata       (axi.wdata),
      .wstrb       (axi.wstrb),
      .wlast       (axi.wlast),
      .bvalid      (axi.bvalid),
      .bready      (axi.bready),
      .bid         (axi.bid),
      .bresp       (axi.bresp)
  );

  sk_harq_cov u_cov (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (cov_start),
      .zc      (job_q.desc.zc),
      .columns (columns),
      .e       (job_q.desc.e),
      .fill_lo (fill_lo),
      .filler  (job_q.desc.filler),
      .c0      (c0),
      .length  (length),
      .done    (cov_done),
      .coverage(cov_new)
  );

  sk_harq_app #(
      .IN_DEPTH(GEAR_DEPTH)
  ) u_app (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (gear_start),
      .restart  (gear_restart),
      .finish   (gear_finish),
      .zc       (job_q.desc.zc),
      .columns  (columns),
      .in_push  (gear_push),
      .in_data  (gear_data),
      .in_count (gear_count),
      .idle     (gear_idle),
      .done     (gear_done),
      .col_valid(app.valid),
      .col_index(app.col),
      .col_data (app.data)
  );

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  logic                old_zero;
  logic                hdr_reject;
  logic                read_error;
  logic                write_error_any;
  logic                write_error_data;
  logic                data_off;
  logic                gear_started;
  logic                final_pushed;
  logic                b_seen;
  logic [NCOL_MAX-1:0] old_cov;
  logic [NCOL_MAX-1:0] cov_final;
  logic [   ROW_W-1:0] rows;
  // writer and zero_old of the old header are informational only
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                old_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                hdr_usable;

  assign old_hdr = hdr_unpack(buf_rdata);
  assign hdr_usable = hdr_magic_ok(
      buf_rdata
  ) && !old_hdr.pending && !old_hdr.write_error && (old_hdr.bg == job_q.desc.bg) &&
      (old_hdr.zc == job_q.desc.zc) && (old_hdr.ncb == job_q.desc.ncb) &&
      (old_hdr.filler == job_q.desc.filler) && (old_hdr.sb_format == job_q.desc.sb_format) &&
      (job_q.desc.sb_format == SB_FORMAT_BYTE || old_hdr.sb_levels == job_q.desc.sb_levels);

  // a stored job takes its coverage from the header alone
  assign cov_final = (old_zero ? '0 : old_cov) | (job_q.desc.stored ? '0 : cov_new);

  // active rows from the highest covered column
  // A host-written header can cover columns past the graph, and those take
  // the graph's full row count.
  always_ff @(posedge clk) begin
    logic [COL_W-1:0] highest;
    highest = '0;
    for (int col = 0; col < NCOL_MAX; col++) begin
      if (cov_final[col]) begin
        highest = COL_W'(col);
      end
    end
    if (highest < kb + COL_W'(ROWS_MIN - 1)) begin
      rows <= ROW_W'(ROWS_MIN);
    end else if (highest >= columns) begin
      rows <= ROW_W'(columns - kb);
    end else begin
      rows <= ROW_W'(highest - kb + COL_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Walk: stage 0 issues a walk beat, the code stages combine and store it
  // ---------------------------------------------------------------------------
  // In the 4-bit format walk beats 2j and 2j + 1 share stored beat j + 1, in
  // its lower and upper half.
  logic [   BEAT_W-1:0] walk_beat;
  logic [SB_BEAT_W-1:0] walk_sb_beat;
  logic                 walk_nibble;
  logic                 walk_upper;
  logic                 walk_beat_end;
  logic [SB_BEAT_W-1:0] burst_last;
  logic                 burst_first;
  logic                 restart_due;
  logic                 old_ready;
  logic                 room;
  logic                 walk_fire;
  logic [   BEAT_W-1:0] req_beat;
  logic [   DROP_W-1:0] req_open;
  logic [   DROP_W-1:0] drop;
  logic                 rsp_live;
  logic                 req_enable;

  assign walk_nibble = (job_q.desc.sb_format == SB_FORMAT_NIBBLE);
  assign walk_upper = walk_nibble && walk_beat[0];
  assign walk_sb_beat = walk_nibble ? SB_BEAT_W'(walk_beat >> 1) + SB_BEAT_W'(1)
                                    : SB_BEAT_W'(walk_beat) + SB_BEAT_W'(1);
  assign walk_beat_end = !walk_nibble || walk_beat[0] || (walk_beat == data_beats - BEAT_W'(1));
  assign burst_first = (walk_beat == '0) || (walk_sb_beat[3:0] == 4'd0 && !walk_upper);
  assign burst_last   = ((walk_sb_beat | SB_BEAT_W'(BURST_MAX - 1)) < buffer_beats)
                      ? (walk_sb_beat | SB_BEAT_W'(BURST_MAX - 1)) : buffer_beats - SB_BEAT_W'(1);
  assign restart_due = rd_error && !old_zero;
  assign old_ready = old_zero || (walk_sb_beat < rd_arrived);
  assign rsp_live = cbuf.rsp_valid && (drop == '0);

  logic       w1_valid;
  logic [1:0] code_in_flight;
  assign room = (32'(w_count) + 32'(code_in_flight) < W_DEPTH) && (32'(gear_count) + 32'(w1_valid) < GEAR_DEPTH)
             && (!burst_first || aw_count < 3'd4);

  // Once the old buffer is taken as zero the walk stops waiting for reads, so
  // a burst waits while a discarded read is still at the AR port.
  logic read_waiting;
  assign read_waiting = old_zero && axi.arvalid;

  // A stored job stops at its first read error, wherever the walk is, because
  // it writes nothing that would have to end on a burst.
  assign walk_fire = (state == DMA_WALK) && (walk_beat < data_beats) && rsp_live && old_ready
                  && room && !((burst_first || job_q.desc.stored) && (restart_due || read_waiting));

  // circular-buffer beat requests run ahead of the walk
  assign req_enable      = (state == DMA_COV_WAIT) || (state == DMA_PEND) || (state == DMA_PEND_B)
                        || (state == DMA_WALK)
                        || (state == DMA_HDR_WAIT) || (state == DMA_HDR_CHECK);
  assign cbuf.req_valid  = rst_n && req_enable && (req_beat < data_beats) && (req_open < DROP_W'(REQ_WINDOW));
  assign cbuf.req_store = job_q.store;
  assign cbuf.req_beat = req_beat;
  assign cbuf.rsp_ready = rst_n && (walk_fire || (drop != '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_beat <= '0;
      req_open <= '0;
      drop     <= '0;
    end else if (state == DMA_CLAIM) begin
      req_beat <= '0;
      req_open <= '0;
      drop     <= '0;
    end else if (state == DMA_RESTART || state == DMA_DROP) begin
      // responses already asked for are dropped before the walk starts over
      req_beat <= '0;
      req_open <= '0;
      drop     <= req_open;
    end else begin
      if (cbuf.req_valid && cbuf.req_ready) begin
        req_beat <= req_beat + BEAT_W'(1);
      end
      req_open <= req_open + DROP_W'(cbuf.req_valid && cbuf.req_ready) - DROP_W'(walk_fire);
      if (drop != '0 && cbuf.rsp_valid) begin
        drop <= drop - DROP_W'(1);
      end
    end
  end

  assign buf_re    = (walk_fire && !old_zero) || (state == DMA_HDR_WAIT && !old_zero && rd_arrived != '0);
  assign buf_raddr = (state == DMA_HDR_WAIT) ? '0 : BUF_ADDR_W'(walk_sb_beat);

  // code stages
  logic                    walk_burst_end;
  lanes_t                  walk_in_range;
  lanes_t                  walk_filler;
  logic                    beat_valid;
  logic   [AXI_DATA_W-1:0] beat_data;
  logic                    beat_last;
  app_t   [    LANE_N-1:0] combined;

  assign walk_burst_end = walk_beat_end && (walk_sb_beat == burst_last);
  assign walk_in_range  = below(walk_beat, job_q.desc.ncb);
  assign walk_filler    = below(walk_beat, fill_hi) & ~below(walk_beat, fill_lo);

  sk_harq_code u_code (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_format     (job_q.desc.sb_format),
      .sb_levels     (job_q.desc.sb_levels),
      .fire          (walk_fire),
      .old_zero      (old_zero),
      .upper         (walk_upper),
      .beat_end      (walk_beat_end),
      .burst_end     (walk_burst_end),
      .new_sum       (cbuf.rsp_sum),
      .in_range      (walk_in_range),
      .filler        (walk_filler),
      .old_beat      (buf_rdata),
      .combined_valid(w1_valid),
      .combined      (combined),
      .in_flight     (code_in_flight),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_last     (beat_last)
  );

  assign gear_push = w1_valid;
  assign gear_data = combined;

  // ---------------------------------------------------------------------------
  // Write path: headers and data beats
  // ---------------------------------------------------------------------------
  logic header_push;
  logic header_pending;
  hdr_t header;

  assign header_push = !job_q.desc.stored
                    && (state == DMA_PEND || state == DMA_FLUSH || (state == DMA_FINAL && rd_idle && wr_idle))
                    && (aw_count < 3'd4) && (32'(w_count) < W_DEPTH) && (code_in_flight == '0);
  assign header_pending = (state != DMA_FINAL);

  always_comb begin
    header.bg          = job_q.desc.bg;
    header.pending     = header_pending;
    header.write_error = header_pending ? 1'b0 : (write_error_data || data_off);
    header.zero_old    = old_zero && !header_pending && !job_q.desc.new_data;
    header.zc          = job_q.desc.zc;
    header.ncb         = job_q.desc.ncb;
    header.filler      = job_q.desc.filler;
    header.writer      = job_q.desc.job_id;
    header.coverage    = (state == DMA_FLUSH) ? '0 : cov_final;
    header.sb_format   = job_q.desc.sb_format;
    header.sb_levels   = (job_q.desc.sb_format == SB_FORMAT_NIBBLE) ? job_q.desc.sb_levels : '0;
  end

  always_comb begin
    aw_push      = 1'b0;
    aw_push_addr = job_q.desc.sb_addr;
    aw_push_len  = '0;
    if (header_push) begin
      aw_push = 1'b1;
    end else if (walk_fire && burst_first && !data_off) begin
      aw_push      = 1'b1;
      aw_push_addr = job_q.desc.sb_addr + AXI_ADDR_W'({walk_sb_beat, 5'd0});
      aw_push_len  = AXI_LEN_W'(burst_last - walk_sb_beat);
    end
  end

  always_comb begin
    w_push      = header_push || (beat_valid && !data_off);
    w_push_last = header_push || beat_last;
    if (header_push) begin
      w_push_data = hdr_pack(header);
    end else begin
      w_push_data = beat_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic job_loaded;
  logic flush_wanted;

  assign job_loaded = (job_in.job.status.code == ST_DECODED);
  assign flush_wanted = job_in.job.desc.new_data && !job_in.job.desc.stored
                     && (job_in.job.status.code == ST_NO_DATA || job_in.job.status.code == ST_LENGTH_ERROR);

  assign job_in.ready = rst_n && (state == DMA_IDLE);

  // ---------------------------------------------------------------------------
  // Half-bank claim
  // ---------------------------------------------------------------------------
  // One claim per job, made while the job is in hand, keeps the claims in job
  // order. A job that is not loaded makes its NEED_NONE claim from the cycle
  // after it is taken, alongside any flush, and is handed on once it is granted.
  logic claimed;
  logic claim_fire;
  logic load_claim;

  assign app.claim_valid = rst_n && !claimed
                        && (loaded_q ? (state == DMA_CLAIM) && rd_idle : (state != DMA_IDLE));
  assign app.claim_need = !loaded_q ? NEED_NONE
                        : (job_q.desc.zc <= ZC_W'(HALF_LANES)) ? NEED_HALF : NEED_FULL;
  assign claim_fire = app.claim_valid && app.claim_ready;
  assign load_claim = claim_fire && (state == DMA_CLAIM);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed <= 1'b0;
    end else if (state == DMA_IDLE && job_in.valid) begin
      claimed <= 1'b0;
    end else if (claim_fire) begin
      claimed <= 1'b1;
    end
  end

  // the gearbox ends once in each load, after its last column write
  assign app.done = (state == DMA_WALK_END) && gear_done;

  // Once a stored job's buffer is known to be unusable, its walk has stopped,
  // its reads are in and its beat requests are answered.
  logic drained;
  assign drained = rd_idle && (drop == '0) && (code_in_flight == '0);

  assign rd_start = load_claim && !job_q.desc.new_data;
  assign cov_start = load_claim && !job_q.desc.stored;
  assign gear_start = ((state == DMA_PEND) && (header_push || job_q.desc.stored))
                   || ((state == DMA_DROP) && !gear_started);
  assign gear_restart = (state == DMA_RESTART);
  assign gear_finish = (state == DMA_WALK_END);
  assign rd_abort     = (state == DMA_HDR_CHECK && !hdr_usable)
                     || (state == DMA_HDR_WAIT && rd_arrived != '0 && rd_error)
                     || (state == DMA_RESTART) || (state == DMA_DROP);

  // A stored job issues no read burst after its first error beat or a
  // rejected header, not even one decided in the cycle of the event. Issue
  // holds from the header beat until the check, whatever its result, which
  // keeps the header compare off the read address path.
  assign rd_halt = job_q.desc.stored
                && (rd_error || (axi.rvalid && axi.rresp != AXI_RESP_OKAY)
                    || (state == DMA_HDR_WAIT && (axi.rvalid || rd_arrived != '0))
                    || (state == DMA_HDR_CHECK));

  assign cbuf.release_valid = (state == DMA_RELEASE);
  assign cbuf.release_store = job_q.store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= DMA_IDLE;
      loaded_q         <= 1'b0;
      param_count      <= '0;
      walk_beat        <= '0;
      rd_consumed      <= '0;
      old_zero         <= 1'b0;
      hdr_reject       <= 1'b0;
      read_error       <= 1'b0;
      write_error_any  <= 1'b0;
      write_error_data <= 1'b0;
      data_off         <= 1'b0;
      gear_started     <= 1'b0;
      final_pushed     <= 1'b0;
      b_seen           <= 1'b0;
      old_cov          <= '0;
    end else begin
      if (gear_start) begin
        gear_started <= 1'b1;
      end

      // write responses, in issue order: pending header, data bursts, final header
      if (wr_resp) begin
        b_seen <= 1'b1;
        if (wr_resp_error) begin
          write_error_any <= 1'b1;
          if (b_seen && !final_pushed) begin
            write_error_data <= 1'b1;
          end
        end
      end

      case (state)
        DMA_IDLE: begin
          if (job_in.valid) begin
            loaded_q         <= job_loaded;
            param_count      <= '0;
            walk_beat        <= '0;
            rd_consumed      <= '0;
            old_zero         <= job_in.job.desc.new_data;
            hdr_reject       <= 1'b0;
            read_error       <= 1'b0;
            write_error_any  <= 1'b0;
            write_error_data <= 1'b0;
            data_off         <= job_in.job.desc.stored;
            gear_started     <= 1'b0;
            final_pushed     <= 1'b0;
            b_seen           <= 1'b0;
            old_cov          <= '0;
            if (job_loaded || flush_wanted) begin
              state <= DMA_PARAM;
            end else begin
              state <= DMA_OUT;
            end
          end
        end
        DMA_PARAM: begin
          param_count <= param_count + 3'd1;
          if (param_count == 3'(PARAM_STEPS - 1)) begin
            state <= loaded_q ? DMA_CLAIM : DMA_FLUSH;
          end
        end
        DMA_CLAIM: begin
          if (load_claim) begin
            state <= DMA_HDR_WAIT;
          end
        end
        DMA_HDR_WAIT: begin
          if (old_zero) begin
            state <= DMA_COV_WAIT;
          end else if (rd_arrived != '0) begin
            if (rd_error && job_q.desc.stored) begin
              read_error <= 1'b1;
              state      <= DMA_DROP;
            end else if (rd_error) begin
              old_zero   <= 1'b1;
              read_error <= 1'b1;
              state      <= DMA_COV_WAIT;
            end else begin
              state <= DMA_HDR_CHECK;
            end
          end
        end
        DMA_HDR_CHECK: begin
          rd_consumed <= SB_BEAT_W'(1);
          if (hdr_usable) begin
            old_cov <= old_hdr.coverage;
            state   <= job_q.desc.stored ? DMA_PEND : DMA_COV_WAIT;
          end else if (job_q.desc.stored) begin
            hdr_reject <= 1'b1;
            state      <= DMA_DROP;
          end else begin
            old_zero   <= 1'b1;
            hdr_reject <= 1'b1;
            state      <= DMA_COV_WAIT;
          end
        end
        DMA_COV_WAIT: begin
          if (cov_done) begin
            state <= DMA_PEND;
          end
        end
        // Data writes wait for the pending header's response. After an error
        // on it the walk still loads the APP bank, but writes no data, so the
        // old data stays under a header that the next job rejects.
        // a stored job writes no header and walks at once
        DMA_PEND: begin
          if (job_q.desc.stored) begin
            state <= DMA_WALK;
          end else if (header_push) begin
            state <= DMA_PEND_B;
          end
        end
        DMA_PEND_B: begin
          if (wr_idle) begin
            data_off <= write_error_any;
            state    <= DMA_WALK;
          end
        end
        DMA_WALK: begin
          // a read buffer slot is freed once both of its walk beats are issued
          if (walk_fire) begin
            walk_beat   <= walk_beat + BEAT_W'(1);
            rd_consumed <= walk_sb_beat + SB_BEAT_W'(walk_beat_end);
          end else if (job_q.desc.stored && restart_due && code_in_flight == '0) begin
            read_error <= 1'b1;
            state      <= DMA_DROP;
          end else if (code_in_flight == '0 && (walk_beat == data_beats || (burst_first && restart_due))
                       && (rd_idle || !job_q.desc.stored)) begin
            // A stored job's last walk beat has its beat in, so the reader is
            // idle here. The guard states that a stored job is handed on only
            // after its last read beat, which later writes rely on.
            state <= restart_due ? DMA_RESTART_WAIT : DMA_WALK_END;
          end
        end
        DMA_RESTART_WAIT: begin
          // the walk starts over once the APP gearbox has drained its beats
          if (gear_idle) begin
            state <= DMA_RESTART;
          end
        end
        DMA_RESTART: begin
          old_zero   <= 1'b1;
          read_error <= 1'b1;
          walk_beat  <= '0;
          state      <= DMA_WALK;
        end
        DMA_WALK_END: begin
          if (gear_done) begin
            state <= job_q.desc.stored ? DMA_RELEASE : DMA_FINAL;
          end
        end
        DMA_FINAL: begin
          if (header_push) begin
            final_pushed <= 1'b1;
            state        <= DMA_FINAL_B;
          end
        end
        DMA_FLUSH: begin
          if (header_push) begin
            state <= DMA_FINAL_B;
          end
        end
        DMA_FINAL_B: begin
          if (wr_idle) begin
            state <= loaded_q ? DMA_RELEASE : DMA_OUT;
          end
        end
        DMA_RELEASE: begin
          state <= DMA_OUT;
        end
        DMA_OUT: begin
          if (claimed && job_out.ready) begin
            state <= DMA_IDLE;
          end
        end
        // NO_BUFFER: answer the open beat requests and take in every burst
        // already issued, then close the load through the APP gearbox
        DMA_DROP: begin
          state <= DMA_DRAIN;
        end
        DMA_DRAIN: begin
          if (drained) begin
            state <= DMA_WALK_END;
          end
        end
        default: state <= DMA_IDLE;
      endcase
    end
  end

  // job fields
  always_ff @(posedge clk) begin
    if (state == DMA_IDLE && job_in.valid) begin
      job_q <= job_in.job;
    end else begin
      if (claim_fire) begin
        job_q.sides      <= app.claim_sides;
        job_q.bank_index <= app.claim_index;
      end
      if (state == DMA_RELEASE || (state == DMA_FINAL_B && wr_idle && !loaded_q)) begin
        if (loaded_q) begin
          job_q.rows <= rows;
        end
        if (job_q.desc.stored && (hdr_reject || read_error)) begin
          job_q.status.code <= ST_NO_BUFFER;
        end
        job_q.status.flags[FL_ZERO_OLD]    <= (hdr_reject || read_error) && !job_q.desc.stored;
        job_q.status.flags[FL_READ_ERROR]  <= read_error;
        job_q.status.flags[FL_WRITE_ERROR] <= write_error_any;
        job_q.status.flags[FL_HDR_REJECT]  <= hdr_reject;
      end
    end
  end

  assign job_out.valid = rst_n && (state == DMA_OUT) && claimed;
  assign job_out.job   = job_q;

endmodule
