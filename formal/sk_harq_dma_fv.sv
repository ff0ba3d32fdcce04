// =============================================================================
// sk_harq_dma_fv.sv : proof harness of the soft-buffer order
// =============================================================================
module sk_harq_dma_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job hand-off, free
    input logic job_in_valid,
    input job_t job_in_job,
    input logic job_out_ready,

    // rate recovery side, free
    input logic                    req_ready,
    input logic                    rsp_valid,
    input sum_t [LLR_PER_BEAT-1:0] rsp_sum,
    input logic [LLR_PER_BEAT-1:0] rsp_hit,

    // APP half-bank claims, free
    input logic        claim_ready,
    input sides_t      claim_sides,
    input bank_index_t claim_index,

    // subordinate, free within the AXI rules below
    input logic                  arready,
    input logic                  rvalid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  awready,
    input logic                  wready,
    input logic                  bvalid,
    input logic [           1:0] bresp,

    // watched beat address, fixed for the run
    input logic [AXI_ADDR_W-1:0] watch_in
);

  // ===========================================================================
  // Reset at the first step only
  // ===========================================================================
  // The subordinate is not reset with the unit, so reset stays low after the
  // first step.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started);
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_cbuf_if cbuf ();
  sk_app_load_if app ();
  sk_axi_if axi ();

  assign job_in.valid    = job_in_valid;
  assign job_in.job      = job_in_job;
  assign job_out.ready   = job_out_ready;
  assign cbuf.req_ready  = req_ready;
  assign cbuf.rsp_valid  = rsp_valid;
  assign cbuf.rsp_sum    = rsp_sum;
  assign cbuf.rsp_hit    = rsp_hit;
  assign app.claim_ready = claim_ready;
  assign app.claim_sides = claim_sides;
  assign app.claim_index = claim_index;
  assign axi.arready     = arready;
  assign axi.rvalid      = rvalid;
  assign axi.rid         = AXI_ID_SOFT;
  assign axi.rdata       = rdata;
  assign axi.rresp       = rresp;
  assign axi.rlast       = rlast;
  assign axi.awready     = awready;
  assign axi.wready      = wready;
  assign axi.bvalid      = bvalid;
  assign axi.bid         = AXI_ID_SOFT;
  assign axi.bresp       = bresp;

  sk_harq_dma u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job_in (job_in),
      .job_out(job_out),
      .cbuf   (cbuf),
      .app    (app),
      .axi    (axi)
  );

  // ===========================================================================
  // Job rules
  // ===========================================================================
  // Buffers sit at one of four 512-byte blocks and span at most two, so
  // buffers of different jobs overlap in part or in full. Each job's stored
  // format, level table and stored bit are free. A stored job with new data
  // ends INVALID upstream, so a loaded stored job has none.
  localparam int NCB_LIMIT = 992;

  logic job_fire;
  logic out_fire;

  assign job_fire = job_in.valid && job_in.ready;
  assign out_fire = job_out.valid && job_out.ready;

  always_comb begin
    assume (job_in_job.desc.sb_addr[8:0] == '0);
    assume (job_in_job.desc.sb_addr[AXI_ADDR_W-1:11] == '0);
    assume (job_in_job.desc.ncb != '0);
    assume (job_in_job.desc.ncb <= NCB_W'(NCB_LIMIT));
    if (job_in_job.desc.stored && job_in_job.status.code == ST_DECODED) begin
      assume (!job_in_job.desc.new_data);
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n && $past(rst_n) && $past(job_in_valid && !job_in.ready)) begin
      assume (job_in_valid);
      assume (job_in_job == $past(job_in_job));
    end
  end

  // ===========================================================================
  // Circular-buffer side: one response for each accepted request
  // ===========================================================================
  logic [5:0] cbuf_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cbuf_open <= '0;
    end else begin
      cbuf_open <= cbuf_open + 6'(cbuf.req_valid && cbuf.req_ready)
                 - 6'(cbuf.rsp_valid && cbuf.rsp_ready);
    end
  end

  always_comb begin
    if (cbuf_open == '0) begin
      assume (!rsp_valid);
    end
  end

  // ===========================================================================
  // AXI rules of the subordinate
  // ===========================================================================
  localparam int READS = 16;
  localparam int WRITES = 16;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire  = axi.rvalid && axi.rready;
  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire  = axi.wvalid && axi.wready;
  assign b_fire  = axi.bvalid && axi.bready;

  // the job in hand, and whether a read covers the watched beat
  logic [AXI_ADDR_W-1:0] job_addr;
  logic                  job_stored;
  logic                  ar_covers;

  // reads: R beats follow accepted bursts, TLAST on the last beat of each
  logic [AXI_LEN_W-1:0] read_len   [READS];
  logic                 read_stored[READS];
  logic                 read_cover [READS];
  logic [AXI_ADDR_W-1:0] read_base [READS];
  logic [          3:0] read_head;
  logic [          3:0] read_tail;
  logic [          4:0] reads_open;
  logic [AXI_LEN_W-1:0] r_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_head  <= '0;
      read_tail  <= '0;
      reads_open <= '0;
      r_beat     <= '0;
    end else begin
      if (ar_fire) begin
        read_len[read_tail]    <= axi.arlen;
        read_stored[read_tail] <= job_stored;
        read_cover[read_tail]  <= ar_covers;
        read_base[read_tail]   <= job_addr;
        read_tail              <= read_tail + 4'd1;
      end
      if (r_fire) begin
        r_beat <= axi.rlast ? '0 : r_beat + AXI_LEN_W'(1);
        if (axi.rlast) begin
          read_head <= read_head + 4'd1;
        end
      end
      reads_open <= reads_open + 5'(ar_fire) - 5'(r_fire && axi.rlast);
    end
  end

  always_comb begin
    if (reads_open == '0) begin
      assume (!rvalid);
    end
    if (rvalid) begin
      assume (rlast == (r_beat == read_len[read_head]));
    end
  end

  // writes: a response only for a burst whose address and last beat are in
  logic [4:0] aw_done;
  logic [4:0] w_done;
  logic [4:0] b_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_done <= '0;
      w_done  <= '0;
      b_done  <= '0;
    end else begin
      aw_done <= aw_done + 5'(aw_fire);
      w_done  <= w_done + 5'(w_fire && axi.wlast);
      b_done  <= b_done + 5'(b_fire);
    end
  end

  always_comb begin
    if (aw_done == b_done || w_done == b_done) begin
      assume (!bvalid);
    end
  end

  // ===========================================================================
  // Write record: kind and watched-beat cover of every open write
  // ===========================================================================
  typedef enum logic [1:0] {
    WR_DATA,
    WR_PENDING,
    WR_FINAL
  } write_kind_e;

  logic        [AXI_ADDR_W-1:0] watch;
  logic                         job_open;
  logic        [           1:0] headers;
  logic                         pending_okay;
  logic                         pending_seen;
  write_kind_e                  kind_queue   [WRITES];
  logic                         cover_queue  [WRITES];
  logic        [           3:0] aw_ptr;
  logic        [           3:0] w_ptr;
  logic        [           3:0] b_ptr;
  logic        [           4:0] writes_open;
  logic        [           4:0] watched_open;

  always_ff @(posedge clk) begin
    watch <= started ? watch : watch_in;
  end

  always_comb begin
    assume (watch[4:0] == '0);
  end

  logic        aw_header;
  write_kind_e aw_kind;
  logic        aw_covers;

  assign aw_header = (axi.awaddr == job_addr) && (axi.awlen == '0);
  assign aw_kind = !aw_header ? WR_DATA : (headers == 2'd0) ? WR_PENDING : WR_FINAL;
  assign aw_covers = (watch >= axi.awaddr)
                  && (watch < axi.awaddr + AXI_ADDR_W'({axi.awlen, 5'd0}) + AXI_ADDR_W'(BEAT_BYTES));
  assign ar_covers = (watch >= axi.araddr)
                  && (watch < axi.araddr + AXI_ADDR_W'({axi.arlen, 5'd0}) + AXI_ADDR_W'(BEAT_BYTES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open     <= 1'b0;
      headers      <= '0;
      pending_okay <= 1'b0;
      pending_seen <= 1'b0;
      aw_ptr       <= '0;
      w_ptr        <= '0;
      b_ptr        <= '0;
      writes_open  <= '0;
      watched_open <= '0;
    end else begin
      if (job_fire) begin
        job_open     <= 1'b1;
        job_addr     <= job_in.job.desc.sb_addr;
        job_stored   <= job_in.job.desc.stored;
        headers      <= '0;
        pending_okay <= 1'b0;
        pending_seen <= 1'b0;
      end else if (out_fire) begin
        job_open <= 1'b0;
      end

      if (aw_fire) begin
        kind_queue[aw_ptr]  <= aw_kind;
        cover_queue[aw_ptr] <= aw_covers;
        aw_ptr              <= aw_ptr + 4'd1;
        if (aw_header) begin
          headers <= headers + 2'd1;
        end
      end
      if (w_fire && axi.wlast) begin
        w_ptr <= w_ptr + 4'd1;
      end
      if (b_fire) begin
        b_ptr <= b_ptr + 4'd1;
        if (kind_queue[b_ptr] == WR_PENDING) begin
          pending_seen <= 1'b1;
          pending_okay <= (axi.bresp == AXI_RESP_OKAY);
        end
      end
      writes_open  <= writes_open + 5'(aw_fire) - 5'(b_fire);
      watched_open <= watched_open + 5'(aw_fire && aw_covers) - 5'(b_fire && cover_queue[b_ptr]);
    end
  end

  // open read bursts of stored jobs, over the watched beat and at the job's buffer
  int stored_watched_reads;
  int stored_same_reads;

  always_comb begin
    stored_watched_reads = 0;
    stored_same_reads    = 0;
    for (int e = 0; e < READS; e++) begin
      if (5'(4'(4'(e) - read_head)) < reads_open && read_stored[e]) begin
        if (read_cover[e]) begin
          stored_watched_reads = stored_watched_reads + 1;
        end
        if (read_base[e] == job_addr) begin
          stored_same_reads = stored_same_reads + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      // no read of a beat while a write to it has no response
      if (axi.arvalid && ar_covers) begin
        assert (watched_open == '0);
      end

      // the header read waits for every earlier write-back
      if (axi.arvalid && axi.araddr == job_addr) begin
        assert (writes_open == '0);
      end

      // no write of a beat while a stored job's read of it lacks its last beat
      if (axi.awvalid && aw_covers) begin
        assert (stored_watched_reads == 0);
      end

      // no write to a buffer while a stored job's read of it is open
      if (axi.awvalid) begin
        assert (stored_same_reads == 0);
      end

      // writes belong to the job in hand, which is not a stored job
      if (axi.awvalid) begin
        assert (job_open);
        assert (!job_stored);
      end

      // pending header first, once the earlier write-back has ended
      if (aw_fire && aw_kind == WR_PENDING) begin
        assert (writes_open == '0);
      end

      // data only after the pending header's OKAY response
      if (aw_fire && aw_kind == WR_DATA) begin
        assert (headers == 2'd1 && pending_seen && pending_okay);
      end

      // final header after every data response, and no third header
      if (aw_fire && aw_kind == WR_FINAL) begin
        assert (headers == 2'd1 && pending_seen && writes_open == '0);
      end

      // header beats carry the pending bit of their place
      if (w_fire && kind_queue[w_ptr] != WR_DATA) begin
        assert (axi.wlast);
        assert (axi.wdata[15:0] == HDR_MAGIC);
        assert (axi.wdata[17] == (kind_queue[w_ptr] == WR_PENDING));
      end
    end
  end

  // ===========================================================================
  // Invariants that close the induction
  // ===========================================================================
  // Job states of the unit, in its own encoding
  localparam logic [4:0] S_IDLE = 5'd0;
  localparam logic [4:0] S_PARAM = 5'd1;
  localparam logic [4:0] S_CLAIM = 5'd2;
  localparam logic [4:0] S_HDR_WAIT = 5'd3;
  localparam logic [4:0] S_HDR_CHECK = 5'd4;
  localparam logic [4:0] S_COV_WAIT = 5'd5;
  localparam logic [4:0] S_PEND = 5'd6;
  localparam logic [4:0] S_PEND_B = 5'd7;
  localparam logic [4:0] S_WALK = 5'd8;
  localparam logic [4:0] S_RESTART_WAIT = 5'd9;
  localparam logic [4:0] S_RESTART = 5'd10;
  localparam logic [4:0] S_WALK_END = 5'd11;
  localparam logic [4:0] S_FINAL = 5'd12;
  localparam logic [4:0] S_FINAL_B = 5'd13;
  localparam logic [4:0] S_RELEASE = 5'd14;
  localparam logic [4:0] S_FLUSH = 5'd15;
  localparam logic [4:0] S_OUT = 5'd16;
  localparam logic [4:0] S_DROP = 5'd17;
  localparam logic [4:0] S_DRAIN = 5'd18;

  // end of the highest beat queued for writing in the job
  logic [AXI_ADDR_W-1:0] data_end;
  logic [AXI_ADDR_W-1:0] push_end;

  assign push_end = u_dut.aw_push_addr + AXI_ADDR_W'({u_dut.aw_push_len, 5'd0})
                  + AXI_ADDR_W'(BEAT_BYTES);

  always_ff @(posedge clk) begin
    if (job_fire) begin
      data_end <= job_in.job.desc.sb_addr + AXI_ADDR_W'(BEAT_BYTES);
    end else if (u_dut.aw_push && push_end > data_end) begin
      data_end <= push_end;
    end
  end

  // state groups
  logic [4:0] state;
  logic       in_job;
  logic       writer_quiet;
  logic       header_wait;
  logic       walking;
  logic       reader_quiet;
  logic       walk_zero;
  logic       read_phase;

  assign state = u_dut.state;
  assign in_job = (state != S_IDLE);
  assign writer_quiet = (state <= S_PEND) || (state == S_FLUSH) || (state == S_RELEASE)
                     || (state >= S_OUT);
  assign header_wait = (state == S_PEND_B) || (state == S_FINAL_B);
  assign walking = (state >= S_WALK) && (state <= S_FINAL);
  assign reader_quiet = (state <= S_CLAIM) || (state >= S_FINAL_B && state <= S_OUT);
  assign walk_zero = (state >= S_PARAM && state <= S_PEND_B) || (state == S_FLUSH);
  assign read_phase = (state >= S_HDR_WAIT) && (state <= S_FINAL);

  // views of the writer, the reader and the walk
  int                    aw_count;
  int                    w_count;
  int                    b_pending;
  int                    w_allowed;
  int                    sb_base;
  int                    next_burst;
  int                    arrived;
  int                    outstanding;
  int                    data_end_int;
  int                    walk_beat;
  int                    walk_stored;
  int                    walk_firsts;
  int                    pass_firsts;
  int                    watched_sum;
  logic [AXI_ADDR_W-1:0] aw_entry_addr[4];
  logic [ AXI_LEN_W-1:0] aw_entry_len [4];

  assign aw_count     = int'(u_dut.u_wr.aw_count);
  assign w_count      = int'(u_dut.u_wr.w_count);
  assign b_pending    = int'(u_dut.u_wr.b_pending);
  assign w_allowed    = int'(u_dut.u_wr.w_allowed);
  assign sb_base      = int'(u_dut.job_q.desc.sb_addr[11:0]);
  assign next_burst   = int'(u_dut.u_rd.next_burst);
  assign arrived      = int'(u_dut.u_rd.arrived);
  assign outstanding  = int'(u_dut.u_rd.outstanding);
  assign data_end_int = int'(data_end[15:0]);
  assign walk_beat    = int'(u_dut.walk_beat);
  assign walk_stored  = u_dut.walk_nibble ? (walk_beat + 1) / 2 : walk_beat;
  assign walk_firsts  = int'(walk_stored > 0) + walk_stored / BURST_MAX;
  assign pass_firsts  = int'(u_dut.stored_beats != '0) + int'(u_dut.stored_beats) / BURST_MAX;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      {aw_entry_addr[i], aw_entry_len[i]} =
          u_dut.u_wr.u_aw_fifo.mem[2'(u_dut.u_wr.u_aw_fifo.rd_ptr + 2'(i))];
    end
  end

  always_comb begin
    watched_sum = 0;
    for (int e = 0; e < WRITES; e++) begin
      if (5'(4'(4'(e) - b_ptr)) < writes_open && cover_queue[e]) begin
        watched_sum = watched_sum + 1;
      end
    end
  end

  // job and walk
  always_comb begin
    if (rst_n) begin
      assert (state <= S_DRAIN);
      assert (job_open == in_job);
      if (state != S_WALK) begin
        assert (!u_dut.w1_valid && !u_dut.u_code.w2_valid);
      end
      if (in_job) begin
        assert (job_addr == u_dut.job_q.desc.sb_addr);
        assert (job_addr[8:0] == '0 && job_addr[AXI_ADDR_W-1:11] == '0);
        assert (u_dut.job_q.desc.ncb != '0 && u_dut.job_q.desc.ncb <= NCB_W'(NCB_LIMIT));
        assert (data_end[AXI_ADDR_W-1:16] == '0);
        assert (data_end_int >= sb_base + BEAT_BYTES);
        assert (data_end_int <= sb_base + 32 * BEAT_BYTES);
      end
      if ((state >= S_CLAIM && state <= S_FLUSH) || state >= S_DROP) begin
        assert (u_dut.data_beats == 11'((u_dut.job_q.desc.ncb + 16'd31) >> 5));
        if (u_dut.walk_nibble) begin
          assert (u_dut.stored_beats == (u_dut.data_beats + 11'd1) >> 1);
        end else begin
          assert (u_dut.stored_beats == u_dut.data_beats);
        end
        assert (u_dut.buffer_beats == 12'(u_dut.stored_beats) + 12'd1);
      end
      if (state == S_FLUSH) begin
        assert (!u_dut.loaded_q);
      end
      if ((state >= S_CLAIM && state <= S_FINAL) || state >= S_DROP) begin
        assert (u_dut.loaded_q);
      end

      if (walk_zero) begin
        assert (walk_beat == 0);
      end
      if ((state >= S_WALK && state <= S_RESTART) || state >= S_DROP) begin
        assert (walk_beat <= int'(u_dut.data_beats));
      end
      if ((state == S_WALK_END && !(job_stored && (u_dut.read_error || u_dut.hdr_reject)))
          || state == S_FINAL) begin
        assert (walk_beat == int'(u_dut.data_beats));
      end

      if (state == S_PARAM || state == S_CLAIM || state == S_HDR_WAIT) begin
        assert (u_dut.old_zero == u_dut.job_q.desc.new_data);
      end
      if (in_job && u_dut.job_q.desc.new_data) begin
        assert (u_dut.old_zero);
      end
      if (in_job && !u_dut.old_zero && !job_stored) begin
        assert (!u_dut.read_error);
      end
      if (state == S_RESTART_WAIT || state == S_RESTART) begin
        assert (!u_dut.old_zero && u_dut.rd_error);
      end

      // stored jobs: no write phase, and NO_BUFFER only after an event
      if (in_job) begin
        assert (job_stored == u_dut.job_q.desc.stored);
      end
      if (in_job && job_stored) begin
        assert (u_dut.data_off);
        assert (!u_dut.gear_started || state >= S_WALK);
        assert (state != S_COV_WAIT && state != S_PEND_B && state != S_RESTART_WAIT
                && state != S_RESTART && state != S_FINAL && state != S_FINAL_B
                && state != S_FLUSH);
        if (state != S_OUT) begin
          assert (u_dut.loaded_q);
        end
        if (u_dut.loaded_q) begin
          assert (!u_dut.job_q.desc.new_data && !u_dut.old_zero);
        end
        if (state < S_WALK_END) begin
          assert (!u_dut.read_error && !u_dut.hdr_reject);
        end
        if (u_dut.read_error) begin
          assert (u_dut.rd_error);
        end
        if (state >= S_DROP || (state >= S_WALK_END && (u_dut.read_error || u_dut.hdr_reject))) begin
          assert (u_dut.read_error != u_dut.hdr_reject);
        end
        if (state == S_WALK_END) begin
          assert (!u_dut.u_rd.active && !u_dut.u_rd.arvalid && outstanding == 0);
        end
        if (state == S_DRAIN || (state == S_WALK_END && (u_dut.read_error || u_dut.hdr_reject))) begin
          assert (!u_dut.u_rd.active && u_dut.gear_started);
        end
      end
      if (state >= S_DROP) begin
        assert (job_stored);
        assert (!u_dut.w1_valid && !u_dut.u_code.w2_valid);
      end
      if (!u_dut.old_zero && state >= S_HDR_CHECK && state <= S_FINAL
          && !(job_stored && (u_dut.read_error || u_dut.hdr_reject))) begin
        assert (walk_stored < arrived);
      end
    end
  end

  // write queues against the record
  always_comb begin
    if (rst_n) begin
      assert (u_dut.u_wr.u_aw_fifo.wr_ptr == 2'(u_dut.u_wr.u_aw_fifo.rd_ptr + 2'(aw_count)));
      assert (u_dut.u_wr.u_w_fifo.wr_ptr == 3'(u_dut.u_wr.u_w_fifo.rd_ptr + 3'(w_count)));
      assert (aw_count <= 4 && w_count <= 8);
      assert (b_pending == int'(writes_open));
      assert (w_allowed <= b_pending);
      assert (5'(aw_done - b_done) == writes_open);
      assert (5'(aw_done - w_done) == 5'(w_allowed));
      assert (aw_ptr == aw_done[3:0] && w_ptr == w_done[3:0] && b_ptr == b_done[3:0]);
      assert (int'(watched_open) == watched_sum);

      for (int e = 0; e < WRITES; e++) begin
        if (5'(4'(4'(e) - b_ptr)) < writes_open) begin
          if (cover_queue[e]) begin
            assert (watch < data_end);
          end
          if (walking) begin
            assert (kind_queue[e] == WR_DATA);
          end
          if (state == S_PEND_B || (state == S_FINAL_B && !u_dut.loaded_q)) begin
            assert (kind_queue[e] == WR_PENDING);
          end
          if (state == S_FINAL_B && u_dut.loaded_q) begin
            assert (kind_queue[e] == WR_FINAL);
          end
        end
      end

      for (int i = 0; i < 4; i++) begin
        if (i < aw_count) begin
          assert (aw_entry_addr[i] >= job_addr);
          assert (aw_entry_addr[i][AXI_ADDR_W-1:12] == '0);
          assert (aw_entry_len[i] < AXI_LEN_W'(BURST_MAX));
          assert (aw_entry_addr[i] + AXI_ADDR_W'({aw_entry_len[i], 5'd0})
                  + AXI_ADDR_W'(BEAT_BYTES) <= data_end);
          if (walking) begin
            assert (aw_entry_addr[i] >= job_addr + AXI_ADDR_W'(BEAT_BYTES));
          end
        end
      end
    end
  end

  // writes per job phase
  always_comb begin
    if (rst_n) begin
      if (writer_quiet) begin
        assert (aw_count == 0 && w_count == 0 && b_pending == 0 && w_allowed == 0);
      end
      if (in_job && job_stored) begin
        assert (aw_count == 0 && w_count == 0 && b_pending == 0 && w_allowed == 0);
        assert (writes_open == '0 && headers == 2'd0 && !pending_seen);
        assert (!u_dut.write_error_any);
        assert (data_end_int == sb_base + BEAT_BYTES);
      end
      if (in_job && writer_quiet && state != S_RELEASE && state != S_OUT) begin
        assert (headers == 2'd0 && !pending_seen);
        assert (!u_dut.write_error_any);
        assert (data_end_int == sb_base + BEAT_BYTES);
      end

      // one header from its push to its response
      if (header_wait) begin
        assert ((aw_count == 1 && w_count == 1 && b_pending == 0 && w_allowed == 0)
             || (aw_count == 0 && w_count == 1 && b_pending == 1 && w_allowed == 1)
             || (aw_count == 0 && w_count == 0 && b_pending == 1 && w_allowed == 0)
             || (aw_count == 0 && w_count == 0 && b_pending == 0 && w_allowed == 0));
        if (aw_count == 1) begin
          assert (aw_entry_addr[0] == job_addr && aw_entry_len[0] == '0);
        end
        if (w_count == 1) begin
          assert (u_dut.u_wr.wlast);
          assert (u_dut.u_wr.wdata[15:0] == HDR_MAGIC);
          assert (u_dut.u_wr.wdata[17] == (state == S_PEND_B || !u_dut.loaded_q));
        end
      end
      if (state == S_PEND_B) begin
        assert (headers == 2'(aw_count == 0));
        assert (pending_seen == (aw_count == 0 && w_count == 0 && b_pending == 0));
        assert (u_dut.write_error_any == (pending_seen && !pending_okay));
      end
      if (state == S_FINAL_B && u_dut.loaded_q) begin
        assert (headers == 2'd1 + 2'(aw_count == 0));
        assert (pending_seen);
      end
      if (state == S_FINAL_B && !u_dut.loaded_q) begin
        assert (headers == 2'(aw_count == 0));
      end

      // data bursts, at most two for each pass of the walk
      if (walking && !job_stored) begin
        assert (headers == 2'd1 && pending_seen);
        assert (u_dut.data_off == !pending_okay);
        if (u_dut.data_off) begin
          assert (aw_count == 0 && w_count == 0 && b_pending == 0 && w_allowed == 0);
        end
        assert (aw_count + b_pending <= walk_firsts + (u_dut.read_error ? pass_firsts : 0));
      end
    end
  end

  // reads against the walk and the queued writes
  always_comb begin
    if (rst_n) begin
      assert (reads_open == 5'(u_dut.u_rd.outstanding));
      assert (outstanding + int'(u_dut.u_rd.arvalid) <= 8);
      assert (read_tail == 4'(read_head + 4'(reads_open)));
      if (reads_open == '0) begin
        assert (r_beat == '0);
      end else begin
        assert (r_beat <= read_len[read_head]);
      end
      for (int e = 0; e < READS; e++) begin
        if (5'(4'(4'(e) - read_head)) < reads_open) begin
          assert (read_len[e] < AXI_LEN_W'(BURST_MAX));
          assert (read_stored[e] == job_stored && read_base[e] == job_addr);
        end
      end

      // beats in hand never pass the bursts asked for
      assert (next_burst <= 2);
      assert (arrived + BURST_MAX * (int'(u_dut.u_rd.arvalid) + outstanding)
              <= BURST_MAX * next_burst + int'(r_beat));

      assert (!(u_dut.u_rd.active && u_dut.u_rd.discard));
      if (reader_quiet) begin
        assert (!u_dut.u_rd.active && !u_dut.u_rd.arvalid && outstanding == 0);
      end
      if (u_dut.old_zero && read_phase) begin
        assert (!u_dut.u_rd.active);
      end
      if (state == S_HDR_WAIT && u_dut.old_zero) begin
        assert (!u_dut.u_rd.arvalid && outstanding == 0);
      end

      // the next burst lies above every queued write
      if (u_dut.u_rd.active) begin
        assert (BURST_MAX * next_burst < int'(u_dut.buffer_beats));
        if (next_burst == 0) begin
          assert (state == S_HDR_WAIT);
        end
        if (!u_dut.u_rd.discard && next_burst != 0) begin
          assert (data_end_int <= sb_base + BURST_MAX * BEAT_BYTES * next_burst);
        end
      end

      // the burst at the port, and only the header read below every write
      if (u_dut.u_rd.arvalid && u_dut.u_rd.araddr != job_addr) begin
        assert (u_dut.u_rd.araddr >= data_end);
      end
      if (u_dut.u_rd.arvalid) begin
        assert (next_burst >= 1);
        assert (u_dut.u_rd.araddr
                == job_addr + AXI_ADDR_W'(BURST_MAX * BEAT_BYTES * (next_burst - 1)));
        assert (u_dut.u_rd.arlen < AXI_LEN_W'(BURST_MAX));
        if (state != S_HDR_WAIT) begin
          assert (next_burst >= 2);
          assert (u_dut.u_rd.araddr >= data_end);
        end
      end
    end
  end

endmodule
