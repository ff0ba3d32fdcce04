// =============================================================================
// sk_fe_cpl_writer.sv : completion records and traces over AXI
// =============================================================================
module sk_fe_cpl_writer (
    input logic clk,
    input logic rst_n,

    input  logic                      clear,
    input  logic [sk_pkg::ADDR_W-1:0] cring_base,
    input  logic [sk_pkg::RING_W-1:0] cring_size,
    input  logic [sk_pkg::RING_W-1:0] cring_head,
    output logic [sk_pkg::RING_W-1:0] cring_tail,

    sk_job_if.dst   done_in,
    sk_trace_if.dst done_trace,

    output logic                                 record_written,
    output sk_pkg::status_t                      record_status,
    output logic            [sk_pkg::ITER_W-1:0] record_iters,
    output logic            [               1:0] jobs_released,
    output logic                                 cpl_error,
    output logic                                 busy,
           sk_axi_if.mgr                         axi
);
  import sk_pkg::*;

  localparam int OPEN_MAX = 4;
  localparam int OPEN_W = 3;
  localparam int INFO_W = $clog2(OPEN_MAX);
  localparam int RING_MIN = 2;
  localparam int RECORD_SHIFT = $clog2(CPL_BYTES);
  localparam int STATUS_LSB = 16;
  localparam int ITERS_LSB = 32;

  localparam int QUEUE_DEPTH = TRACE_QUEUE_DEPTH;
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TRACE_W = TRACE_WORDS * TRACE_WORD_W;
  localparam int TRACE_ADDR_W = ADDR_W - TRACE_ALIGN_W;
  localparam int BEAT_W = $clog2(TRACE_BEATS);

  // one record and one trace outstanding per queued job at most
  localparam int ISSUED_DEPTH = OPEN_MAX + QUEUE_DEPTH;
  localparam int ISSUED_W = $clog2(ISSUED_DEPTH);

  typedef logic [SLOT_W-1:0] slot_t;

  // ---------------------------------------------------------------------------
  // Ring slots
  // ---------------------------------------------------------------------------
  logic [RING_W-1:0] write_ptr;
  logic [RING_W-1:0] write_next;
  logic [RING_W-1:0] tail_next;
  logic [OPEN_W-1:0] open_records;
  logic [OPEN_W-1:0] open_traces;
  logic              halted;
  logic              ring_full;
  logic              aw_pending;
  logic              w_pending;
  logic              channel_free;
  logic              record_room;

  assign write_next = (write_ptr == cring_size - 1'b1) ? '0 : write_ptr + 1'b1;
  assign tail_next = (cring_tail == cring_size - 1'b1) ? '0 : cring_tail + 1'b1;

  // Full is judged on the issue pointer, so slots with writes in flight count.
  // A ring below the minimum size counts as full.
  assign ring_full = write_next == cring_head || 32'(cring_size) < RING_MIN;

  // One write on the channel at a time, address and data offered together.
  // A ring clear comes only while the writer is idle, so no start looks at it.
  assign channel_free = !aw_pending && !w_pending;
  assign record_room = !halted && !ring_full && channel_free && 32'(open_records) < OPEN_MAX;

  // ---------------------------------------------------------------------------
  // Hand-on
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count;
  logic               queue_empty;
  logic               queue_room;
  logic               in_traced;
  logic               bypass;
  logic               enqueue;
  logic               discard;
  logic               drop;

  assign queue_empty = count == '0;
  assign queue_room = 32'(count) < QUEUE_DEPTH;
  assign in_traced = done_in.job.desc.trace && done_in.job.status.code != ST_INVALID;

  // An untraced job that finds the queue empty is taken only when its record
  // can start at once, so a run without traces keeps the timing it had
  // before the queue. Every other job waits in the queue.
  assign bypass = done_in.valid && queue_empty && !in_traced && record_room;
  assign enqueue = done_in.valid && !halted && (!queue_empty || in_traced) && queue_room;

  // After a write error the pipeline still drains. Queued jobs leave first,
  // one a cycle, then later hand-ons, so at most two entries return a cycle.
  assign drop = halted && !queue_empty;
  assign discard = done_in.valid && halted && queue_empty;

  assign done_in.ready = rst_n && (bypass || enqueue || discard);

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------
  logic  [       CPL_W-1:0] slot_record  [QUEUE_DEPTH];
  logic  [     TRACE_W-1:0] slot_words   [QUEUE_DEPTH];
  logic  [TRACE_ADDR_W-1:0] slot_addr    [QUEUE_DEPTH];
  logic  [ QUEUE_DEPTH-1:0] slot_traced;
  logic  [ QUEUE_DEPTH-1:0] slot_sent;
  logic  [ QUEUE_DEPTH-1:0] slot_done;
  slot_t                    head;
  slot_t                    tail;

  logic                     head_ready;
  logic                     record_pick;
  logic                     trace_pick;
  logic                     trace_found;
  slot_t                    trace_slot;
  slot_t                    reply_slot;
  logic                     pop;

  logic                     b_fire;
  logic                     b_bad;
  logic                     b_trace;
  logic                     record_reply;
  logic                     trace_reply;

  // Oldest queued trace not yet sent, and oldest sent trace still waiting for
  // its response. Both follow job order from the head.
  always_comb begin
    trace_found = 1'b0;
    trace_slot  = head;
    reply_slot  = head;
    for (int age = QUEUE_DEPTH - 1; age >= 0; age--) begin
      if (COUNT_W'(age) < count && slot_traced[head+slot_t'(age)]
          && !slot_sent[head+slot_t'(age)]) begin
        trace_found = 1'b1;
        trace_slot  = head + slot_t'(age);
      end
      if (COUNT_W'(age) < count && slot_sent[head+slot_t'(age)]
          && !slot_done[head+slot_t'(age)]) begin
        reply_slot = head + slot_t'(age);
      end
    end
  end

  assign head_ready = !queue_empty && (!slot_traced[head] || slot_done[head]);
  assign record_pick = head_ready && record_room;

  // A record ready to go takes the channel before a trace. No trace starts in
  // the cycle of a record's error response.
  assign trace_pick = trace_found && !record_pick && channel_free && !halted && !cpl_error;

  assign pop = record_pick || drop;

  always_ff @(posedge clk) begin
    if (enqueue) begin
      slot_record[tail] <= cpl_pack(done_in.job);
    end
    if (enqueue && in_traced) begin
      slot_addr[tail]  <= done_in.job.desc.trace_addr[ADDR_W-1:TRACE_ALIGN_W];
      slot_words[tail] <= done_trace.words;
    end
    if (trace_reply && !halted) begin
      slot_record[reply_slot][CPL_TRACE_ERROR] <= b_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head        <= '0;
      tail        <= '0;
      count       <= '0;
      slot_traced <= '0;
      slot_sent   <= '0;
      slot_done   <= '0;
    end else begin
      count <= count + COUNT_W'(enqueue) - COUNT_W'(pop);
      if (pop) begin
        head <= head + 1'b1;
      end
      if (enqueue) begin
        tail              <= tail + 1'b1;
        slot_traced[tail] <= in_traced;
        slot_sent[tail]   <= 1'b0;
        slot_done[tail]   <= 1'b0;
      end
      if (trace_pick) begin
        slot_sent[trace_slot] <= 1'b1;
      end
      if (trace_reply && !halted) begin
        slot_done[reply_slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic               record_start;
  logic  [ CPL_W-1:0] record_data;
  logic               send_trace;
  slot_t              send_slot;
  logic  [BEAT_W-1:0] send_beat;
  logic  [BEAT_W-1:0] next_beat;
  logic               w_fire;

  assign record_start = bypass || record_pick;
  assign record_data  = bypass ? cpl_pack(done_in.job) : slot_record[head];
  assign next_beat    = send_beat + 1'b1;
  assign w_fire       = axi.wvalid && axi.wready;

  always_ff @(posedge clk) begin
    if (record_start) begin
      axi.awaddr <= cring_base + (ADDR_W'(write_ptr) << RECORD_SHIFT);
      axi.wdata  <= AXI_DATA_W'(record_data);
    end else if (trace_pick) begin
      axi.awaddr <= {slot_addr[trace_slot], TRACE_ALIGN_W'(0)};
      axi.wdata  <= slot_words[trace_slot][0+:AXI_DATA_W];
    end else if (w_fire && !axi.wlast) begin
      axi.wdata <= slot_words[send_slot][AXI_DATA_W*next_beat+:AXI_DATA_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
      send_trace <= 1'b0;
      send_slot  <= '0;
      send_beat  <= '0;
    end else begin
      if (record_start || trace_pick) begin
        aw_pending <= 1'b1;
        w_pending  <= 1'b1;
        send_trace <= trace_pick;
        send_slot  <= trace_slot;
        send_beat  <= '0;
      end else begin
        if (axi.awready) begin
          aw_pending <= 1'b0;
        end
        if (w_fire) begin
          if (axi.wlast) begin
            w_pending <= 1'b0;
          end else begin
            send_beat <= next_beat;
          end
        end
      end
    end
  end

  assign axi.awvalid = aw_pending;
  assign axi.awid    = AXI_ID_CPL;
  assign axi.awlen   = send_trace ? AXI_LEN_TRACE : '0;
  assign axi.wvalid  = w_pending;
  assign axi.wstrb   = '1;
  assign axi.wlast   = !send_trace || send_beat == BEAT_W'(TRACE_BEATS - 1);
  assign axi.bready  = 1'b1;

  // ---------------------------------------------------------------------------
  // Writes in issue order
  // ---------------------------------------------------------------------------
  // Responses on the one ID come back in issue order, so a queue of write
  // kinds tells a trace response from a record response.
  logic [ISSUED_DEPTH-1:0] issued_trace;
  logic [    ISSUED_W-1:0] issued_wr;
  logic [    ISSUED_W-1:0] issued_rd;

  always_ff @(posedge clk) begin
    if (record_start || trace_pick) begin
      issued_trace[issued_wr] <= trace_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_wr <= '0;
      issued_rd <= '0;
    end else begin
      if (record_start || trace_pick) begin
        issued_wr <= issued_wr + 1'b1;
      end
      if (b_fire) begin
        issued_rd <= issued_rd + 1'b1;
      end
    end
  end

  // status and iterations of each record in flight, for the counters
  status_t              info_status[OPEN_MAX];
  logic    [ITER_W-1:0] info_iters [OPEN_MAX];
  logic    [INFO_W-1:0] info_wr;
  logic    [INFO_W-1:0] info_rd;

  always_ff @(posedge clk) begin
    if (record_start) begin
      info_status[info_wr] <= status_t'(record_data[STATUS_LSB+:$bits(status_t)]);
      info_iters[info_wr]  <= record_data[ITERS_LSB+:ITER_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_wr <= '0;
      info_rd <= '0;
    end else begin
      if (record_start) begin
        info_wr <= info_wr + 1'b1;
      end
      if (record_reply) begin
        info_rd <= info_rd + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Responses, tail and errors
  // ---------------------------------------------------------------------------
  assign b_fire       = axi.bvalid && axi.bready;
  assign b_bad        = axi.bresp != AXI_RESP_OKAY;
  assign b_trace      = issued_trace[issued_rd];
  assign record_reply = b_fire && !b_trace;
  assign trace_reply  = b_fire && b_trace;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      cring_tail   <= '0;
      open_records <= '0;
      open_traces  <= '0;
      halted       <= 1'b0;
    end else begin
      open_records <= open_records + OPEN_W'(record_start) - OPEN_W'(record_reply);
      open_traces  <= open_traces + OPEN_W'(trace_pick) - OPEN_W'(trace_reply);
      if (clear) begin
        write_ptr  <= '0;
        cring_tail <= '0;
        halted     <= 1'b0;
      end else begin
        if (record_start) begin
          write_ptr <= write_next;
        end
        if (record_reply && !halted) begin
          if (b_bad) begin
            halted <= 1'b1;
          end else begin
            cring_tail <= tail_next;
          end
        end
      end
    end
  end

  assign record_written = record_reply && !halted && !b_bad;
  assign record_status = info_status[info_rd];
  assign record_iters = info_iters[info_rd];
  assign cpl_error = record_reply && !halted && b_bad;
  assign jobs_released = 2'(record_reply) + 2'(drop || (discard && done_in.ready));
  assign busy = !queue_empty || open_records != '0 || open_traces != '0 || aw_pending
      || w_pending || done_in.valid;

  // ---------------------------------------------------------------------------
  // Unused read channels
  // ---------------------------------------------------------------------------
  assign axi.arvalid = 1'b0;
  assign axi.arid = AXI_ID_CPL;
  assign axi.araddr = '0;
  assign axi.arlen = '0;
  assign axi.rready = 1'b1;

endmodule
