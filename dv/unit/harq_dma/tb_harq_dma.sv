// =============================================================================
// tb_harq_dma.sv : HARQ combiner and soft-buffer DMA unit testbench
// =============================================================================
module tb_harq_dma;
  import sk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 3_000_000;
  localparam int BUFFERS = 4;
  localparam int LAT_MIN = 60;
  localparam int LAT_MAX = 200;

  typedef struct {
    job_t job;
    int rd_error_burst;
    bit rd_error_first;
    int wr_error_burst;
    bit hold_second_read;
    bit ties;
    bit at_once;
    bit slow_reads;
    bit fast_reads;
    logic [255:0] corrupt;
    logic [NCOL_MAX-1:0] host_cover;
    int stall_bursts[$];
    int pos_sum[];
    bit pos_hit[];
  } case_t;

  logic clk;
  logic rst_n;

  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_cbuf_if cbuf ();
  sk_app_load_if app ();
  sk_axi_if axi ();

  sk_harq_dma dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job_in (job_in.dst),
      .job_out(job_out.src),
      .cbuf   (cbuf.load),
      .app    (app.loader),
      .axi    (axi.mgr)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int cycle = 0;
  int lat_min = 60;
  int lat_max = 200;
  bit throughput = 0;
  always @(posedge clk) cycle++;

  task automatic fail(input string text);
    if (errors < 30) $error("%s (cycle %0d)", text, cycle);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // DRAM model: one ID, in-order responses, writes land at their response
  // ---------------------------------------------------------------------------
  logic  [255:0] mem                 [longint];
  int            ar_of_job = 0;
  int            ar_beats_of_job = 0;
  int            aw_of_job = 0;
  case_t         current;
  bit            have_current = 0;

  typedef struct {
    longint beat;
    int     len;
    int     ready_at;
    bit     error;
    bit     error_first;
    bit     stored;
  } burst_t;

  burst_t         rd_queue           [$];
  burst_t         wr_queue           [$];
  burst_t         b_queue            [$];
  logic   [255:0] b_data             [$]       [$];
  logic   [255:0] w_collect          [$];
  int             pending_write_beats[longint];
  int             max_reads_open = 0;
  int             reads_open = 0;

  function automatic logic [255:0] mem_read(input longint beat);
    if (!mem.exists(beat))
      mem[beat] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    return mem[beat];
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // A case may hold the job's second read burst at the port until the walk has
  // sent two data bursts, or for at most HOLD_CYCLES.
  localparam int HOLD_CYCLES = 2000;
  int hold_start = 0;
  bit holding;

  assign holding = have_current && current.hold_second_read && (ar_of_job == 1) && (aw_of_job < 3)
                && (cycle < hold_start + HOLD_CYCLES);

  always @(posedge clk) begin
    axi.arready <= !holding && (throughput || ($urandom_range(3) != 0));
    axi.awready <= throughput || ($urandom_range(3) != 0);
    axi.wready  <= throughput || ($urandom_range(4) != 0);
  end

  // address channels
  always @(posedge clk) begin
    if (rst_n && axi.arvalid && axi.arready) begin
      burst_t burst;
      burst.beat        = longint'(axi.araddr) >> 5;
      burst.len         = int'(axi.arlen) + 1;
      burst.ready_at    = cycle + (current.slow_reads ? 4 : 1) * latency();
      burst.error       = have_current && (ar_of_job == current.rd_error_burst);
      burst.error_first = current.rd_error_first;
      burst.stored      = have_current && current.job.desc.stored;
      if (current.fast_reads) burst.ready_at = cycle + 2;
      if (rd_queue.size() != 0 && burst.ready_at < rd_queue[$].ready_at)
        burst.ready_at = rd_queue[$].ready_at;
      if (axi.arid != AXI_ID_SOFT) fail("read with a wrong ID");
      if (axi.araddr[8:0] + 32 * burst.len > 512 && axi.araddr[8:0] != 0)
        fail("read burst crosses a 512-byte boundary");
      if (((axi.araddr & 40'h1ff) + 40'(32 * burst.len)) > 40'h200)
        fail("read burst crosses 512 bytes");
      for (int b = 0; b < burst.len; b++) begin
        if (pending_write_beats.exists(burst.beat + b)) begin
          fail($sformatf("read of beat %0h overtakes an outstanding write", burst.beat + b));
        end
      end
      ar_of_job++;
      ar_beats_of_job += burst.len;
      reads_open++;
      if (reads_open > max_reads_open) max_reads_open = reads_open;
      rd_queue.push_back(burst);
    end
    if (rst_n && axi.awvalid && axi.awready) begin
      burst_t burst;
      burst.beat     = longint'(axi.awaddr) >> 5;
      burst.len      = int'(axi.awlen) + 1;
      burst.error    = have_current && (aw_of_job == current.wr_error_burst);
      burst.ready_at = 0;
      if (axi.awid != AXI_ID_SOFT) fail("write with a wrong ID");
      if (((axi.awaddr & 40'h1ff) + 40'(32 * burst.len)) > 40'h200)
        fail("write burst crosses 512 bytes");
      for (int b = 0; b < burst.len; b++) begin
        if (pending_write_beats.exists(burst.beat + b)) pending_write_beats[burst.beat+b]++;
        else pending_write_beats[burst.beat+b] = 1;
      end
      foreach (rd_queue[r]) begin
        if (rd_queue[r].stored && burst.beat < rd_queue[r].beat + rd_queue[r].len
            && rd_queue[r].beat < burst.beat + burst.len) begin
          fail($sformatf(
               "write of beat %0h overtakes a stored job's read of beat %0h",
               burst.beat,
               rd_queue[r].beat
               ));
        end
      end
      if (have_current && current.job.desc.stored) fail("write issued for a stored job");
      aw_of_job++;
      wr_queue.push_back(burst);
    end
  end

  // read data
  int r_index = 0;
  initial begin
    axi.rvalid = 1'b0;
    axi.rlast  = 1'b0;
    axi.rdata  = '0;
    axi.rresp  = '0;
    axi.rid    = AXI_ID_SOFT;
    forever begin
      @(posedge clk);
      if (axi.rvalid && axi.rready) begin
        if (axi.rlast) begin
          void'(rd_queue.pop_front());
          reads_open--;
          r_index = 0;
        end else begin
          r_index++;
        end
      end
      if (rd_queue.size() != 0 && rd_queue[0].ready_at <= cycle) begin
        burst_t burst;
        burst = rd_queue[0];
        axi.rvalid <= 1'b1;
        axi.rdata <= mem_read(burst.beat + r_index);
        axi.rlast <= (r_index == burst.len - 1);
        axi.rresp  <= (burst.error && (burst.error_first ? r_index == 0 : r_index == burst.len - 1))
                    ? 2'b10 : 2'b00;
      end else begin
        axi.rvalid <= 1'b0;
      end
    end
  end

  // write data and responses
  always @(posedge clk) begin
    if (rst_n && axi.wvalid && axi.wready) begin
      if (wr_queue.size() == 0) begin
        fail("W beat before its address");
      end else begin
        w_collect.push_back(axi.wdata);
        if (axi.wstrb != '1) fail("partial write strobe");
        if (axi.wlast != (w_collect.size() == wr_queue[0].len)) fail("WLAST does not match AWLEN");
        if (axi.wlast) begin
          burst_t burst;
          burst = wr_queue.pop_front();
          burst.ready_at = cycle + latency();
          if (b_queue.size() != 0 && burst.ready_at < b_queue[$].ready_at)
            burst.ready_at = b_queue[$].ready_at;
          b_queue.push_back(burst);
          b_data.push_back(w_collect);
          w_collect.delete();
        end
      end
    end
  end

  initial begin
    axi.bvalid = 1'b0;
    axi.bresp  = '0;
    axi.bid    = AXI_ID_SOFT;
    forever begin
      @(posedge clk);
      if (axi.bvalid && axi.bready) begin
        burst_t         burst;
        logic   [255:0] data  [$];
        axi.bvalid <= 1'b0;
        burst = b_queue.pop_front();
        data  = b_data.pop_front();
        for (int b = 0; b < burst.len; b++) begin
          mem[burst.beat+b] = data[b];
          pending_write_beats[burst.beat+b]--;
          if (pending_write_beats[burst.beat+b] == 0) pending_write_beats.delete(burst.beat + b);
        end
      end else if (!axi.bvalid && b_queue.size() != 0 && b_queue[0].ready_at <= cycle) begin
        axi.bvalid <= 1'b1;
        axi.bresp  <= b_queue[0].error ? 2'b10 : 2'b00;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // No read burst after a stored job's first event
  // ---------------------------------------------------------------------------
  // The event is the header beat when it has an error response or is not
  // usable, or any later beat with an error response. A burst decided in the
  // cycle of the event shows as ARVALID rising one cycle later, so it counts.
  bit   stored_event = 0;
  bit   stored_header_in = 0;
  logic arvalid_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n && have_current && current.job.desc.stored) begin
      if (stored_event && axi.arvalid && !arvalid_before) begin
        fail($sformatf(
             "stored job %0d issues a read burst at %h after its first event",
             current.job.desc.job_id,
             axi.araddr
             ));
      end
      if (axi.rvalid && axi.rready) begin
        if (axi.rresp != 2'b00 || (!stored_header_in && !ref_usable(current.job, axi.rdata))) begin
          stored_event = 1;
        end
        stored_header_in = 1;
      end
    end
    arvalid_before = axi.arvalid;
  end

  // ---------------------------------------------------------------------------
  // Circular-buffer model
  // ---------------------------------------------------------------------------
  int rsp_tags[$];
  bit released = 0;

  // A stall case holds the new sums of the lower and then the upper half of the
  // last stored beat of each listed read burst, for twice the longest read
  // latency each. The first hold lets the reads fill the read buffer. The second
  // keeps the walk between the two halves while the next burst could land.
  localparam int READ_BUFFER_BEATS = 8 * BURST_MAX;
  bit stall_start;
  int stall_until = 0;
  int stall_held = -1;
  int stall_lower_cycle = 0;
  int stall_lower_reads = 0;
  int stalls_seen = 0;

  function automatic int stall_burst(input int beat);
    if (!current.job.desc.sb_format || (beat % (2 * BURST_MAX)) / 2 != BURST_MAX - 2) return -1;
    foreach (current.stall_bursts[i]) begin
      if (current.stall_bursts[i] == beat / (2 * BURST_MAX)) return current.stall_bursts[i];
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    cbuf.req_ready <= throughput || ($urandom_range(4) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && cbuf.req_valid && cbuf.req_ready) begin
      if (cbuf.req_store != current.job.store) fail("request names the wrong store");
      rsp_tags.push_back(int'(cbuf.req_beat));
    end
    if (rst_n && cbuf.release_valid) begin
      if (cbuf.release_store != current.job.store || released) fail("unexpected store release");
      released = 1;
    end
  end

  initial begin
    cbuf.rsp_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (cbuf.rsp_valid && cbuf.rsp_ready) note_stall(rsp_tags.pop_front());
      stall_start = rsp_tags.size() != 0 && rsp_tags[0] > stall_held
                 && !(cbuf.rsp_valid && !cbuf.rsp_ready);
      if (stall_start && stall_burst(rsp_tags[0]) >= 0) begin
        stall_held  = rsp_tags[0];
        stall_until = cycle + 2 * lat_max;
      end
      if (rsp_tags.size() != 0 && cycle >= stall_until && (throughput || $urandom_range(
              3
          ) != 0 || cbuf.rsp_valid && !cbuf.rsp_ready)) begin
        int beat;
        beat = rsp_tags[0];
        for (int l = 0; l < 32; l++) begin
          int p;
          p = beat * 32 + l;
          cbuf.rsp_sum[l] <= (p < current.job.desc.ncb) ? SUM_W'(current.pos_sum[p]) : '0;
          cbuf.rsp_hit[l] <= (p < current.job.desc.ncb) ? current.pos_hit[p] : 1'b0;
        end
        cbuf.rsp_valid <= 1'b1;
      end else begin
        cbuf.rsp_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APP half-bank model
  // ---------------------------------------------------------------------------
  // A claim is granted after a random wait, or in its first cycle when the
  // grant is already open, with random sides and index within its need. The
  // granted load takes the column writes until done.
  localparam int GRANT_WAIT_MAX = 40;

  app_t        bank_mem           [NCOL_MAX] [LANES];
  bit          col_written        [NCOL_MAX];
  bit          loading;
  int          claims_of_job;
  int          done_of_job;
  bit          done_seen_now;
  int          grant_wait;
  logic        grant_open;
  logic        grant_upper;
  bank_index_t grant_index;
  sides_t      granted_sides;
  bank_index_t granted_index;
  claim_need_e granted_need;
  int          need_count         [       3];
  int          first_cycle_grants;
  bit          claim_waiting;

  assign app.claim_ready = app.claim_valid && grant_open;
  assign app.claim_index = grant_index;
  always_comb begin
    unique case (app.claim_need)
      NEED_FULL: app.claim_sides = SIDES_FULL;
      NEED_HALF: app.claim_sides = grant_upper ? SIDES_UPPER : SIDES_LOWER;
      default:   app.claim_sides = SIDES_NONE;
    endcase
  end

  function automatic claim_need_e need_of(input job_t job);
    if (job.status.code != ST_DECODED) return NEED_NONE;
    if (int'(job.desc.zc) <= HALF_LANES) return NEED_HALF;
    return NEED_FULL;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_open <= 1'b0;
      grant_wait = -1;
    end else if (app.claim_valid && app.claim_ready) begin
      if (!have_current) fail("claim with no job in hand");
      if (app.claim_need != need_of(current.job)) begin
        fail($sformatf(
             "job %0d claims need %0d, expected %0d",
             current.job.desc.job_id,
             app.claim_need,
             need_of(
                 current.job
             )
             ));
      end
      if (loading) fail("claim while the previous load has not ended");
      claims_of_job++;
      need_count[int'(app.claim_need)]++;
      if (!claim_waiting) first_cycle_grants++;
      claim_waiting = 0;
      granted_sides = app.claim_sides;
      granted_index = app.claim_index;
      granted_need  = app.claim_need;
      if (app.claim_need != NEED_NONE) begin
        loading = 1;
        foreach (col_written[c]) col_written[c] = 0;
      end
      grant_open  <= throughput;
      grant_upper <= $urandom_range(1);
      grant_index <= bank_index_t'($urandom_range(3));
      grant_wait = -1;
    end else if (app.claim_valid) begin
      claim_waiting = 1;
      if (grant_wait < 0) grant_wait = throughput ? 0 : $urandom_range(GRANT_WAIT_MAX);
      if (grant_wait == 0) grant_open <= 1'b1;
      else grant_wait--;
    end else if (!throughput) begin
      grant_open <= ($urandom_range(3) == 0);
    end
  end

  always @(posedge clk) begin
    done_seen_now = 0;
    if (rst_n && app.done) begin
      if (!loading) fail("done without a load in progress");
      if (app.valid) fail("done in the cycle of a column write");
      loading = 0;
      done_of_job++;
      done_seen_now = 1;
    end
    if (rst_n && app.valid) begin
      if (!loading && !done_seen_now) fail("column write without a granted load");
      for (int l = 0; l < LANES; l++) bank_mem[app.col][l] = app.data[l];
      col_written[app.col] = 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  // Stored data beats of a buffer: one byte a position, or one nibble a
  // position in the 4-bit format (low nibble for an even position).
  typedef struct {
    status_t      status;
    int           rows;
    bit           touched;
    logic [255:0] header;
    logic [255:0] beats[];
    app_t         columns[NCOL_MAX][LANES];
    int           tie_count;
  } expect_t;

  typedef int levels_t[8];

  function automatic int sat31(input int value);
    if (value > 31) return 31;
    if (value < -31) return -31;
    return value;
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic levels_t levels_of(input job_t job);
    levels_t level;
    level[0] = 0;
    for (int i = 1; i < 8; i++) level[i] = int'(job.desc.sb_levels[i]);
    return level;
  endfunction

  function automatic int threshold(input levels_t level, input int i);
    return (level[i-1] + level[i] + 1) / 2;
  endfunction

  // nearest level, a tie going to the larger magnitude
  function automatic logic [3:0] ref_code(input int value, input levels_t level);
    int m;
    int q;
    m = magnitude(value);
    q = 0;
    for (int i = 1; i < 8; i++) begin
      if (magnitude(m - level[i]) <= magnitude(m - level[q])) q = i;
    end
    return {value < 0 && q > 0, 3'(q)};
  endfunction

  function automatic int ref_value(input logic [3:0] code, input levels_t level);
    return code[3] ? -level[code[2:0]] : level[code[2:0]];
  endfunction

  function automatic int positions_per_beat(input job_t job);
    return job.desc.sb_format ? 64 : 32;
  endfunction

  function automatic int stored_beats(input job_t job);
    return (int'(job.desc.ncb) + positions_per_beat(job) - 1) / positions_per_beat(job);
  endfunction

  // stored value of position p in the buffer at beat address base
  function automatic int ref_old(input job_t job, input longint base, input int p);
    logic [255:0] beat;
    beat = mem_read(base + 1 + p / positions_per_beat(job));
    if (job.desc.sb_format) return ref_value(beat[(p%64)*4+:4], levels_of(job));
    return $signed(beat[(p%32)*8+:8]);
  endfunction

  function automatic bit ref_usable(input job_t job, input logic [255:0] old_header);
    bit usable;
    usable = old_header[15:0] == 16'h5342 && !old_header[17] && !old_header[18]
          && old_header[16] == job.desc.bg && old_header[40:32] == job.desc.zc
          && old_header[63:48] == job.desc.ncb && old_header[79:64] == job.desc.filler
          && old_header[20] == job.desc.sb_format;
    if (job.desc.sb_format) begin
      for (int i = 1; i < 8; i++) begin
        if (old_header[192+8*i+:5] != job.desc.sb_levels[i]) usable = 0;
      end
    end
    return usable;
  endfunction

  function automatic int ref_k0(input int bg, input int rv, input int ncb, input int zc);
    int num [4];
    int den;
    if (bg == 0) begin
      num = '{0, 17, 33, 56};
      den = 66 * zc;
    end else begin
      num = '{0, 13, 25, 43};
      den = 50 * zc;
    end
    return ((num[rv] * ncb) / den) * zc;
  endfunction

  function automatic void ref_new(input job_t job, output int sums[], output bit hits[]);
    int e_len, ncb, fill_lo, fill_hi, k, j;
    e_len   = job.desc.e;
    ncb     = job.desc.ncb;
    fill_lo = job.kprime - 2 * job.desc.zc;
    fill_hi = fill_lo + job.desc.filler;
    sums    = new[ncb];
    hits    = new[ncb];
    foreach (sums[p]) begin
      sums[p] = 0;
      hits[p] = 0;
    end
    k = 0;
    j = 0;
    while (k < e_len) begin
      int p;
      p = (job.k0 + j) % ncb;
      if (!(p >= fill_lo && p < fill_hi)) begin
        sums[p] += $urandom_range(62) - 31;
        hits[p] = 1;
        k++;
      end
      j++;
    end
  endfunction

  function automatic logic [255:0] ref_header(input job_t job, input bit pending,
                                              input bit write_error, input bit zero_old,
                                              input logic [67:0] coverage);
    logic [255:0] raw;
    raw          = '0;
    raw[15:0]    = 16'h5342;
    raw[16]      = job.desc.bg;
    raw[17]      = pending;
    raw[18]      = write_error;
    raw[19]      = zero_old;
    raw[20]      = job.desc.sb_format;
    raw[40:32]   = job.desc.zc;
    raw[63:48]   = job.desc.ncb;
    raw[79:64]   = job.desc.filler;
    raw[111:96]  = job.desc.job_id;
    raw[195:128] = coverage;
    if (job.desc.sb_format) begin
      for (int i = 1; i < 8; i++) raw[192+8*i+:5] = job.desc.sb_levels[i];
    end
    return raw;
  endfunction

  function automatic expect_t reference(input case_t c);
    expect_t         x;
    job_t            job;
    longint          base;
    logic    [255:0] old_header;
    levels_t         level;
    bit              zero;
    bit              reject;
    bit              rd_error;
    int              stored;
    int              per_beat;
    int              bursts;
    int              ncol;
    int              kb;
    int              highest;
    int              fill_lo;
    int              combined   [];
    logic    [ 67:0] coverage;
    job         = c.job;
    base        = longint'(job.desc.sb_addr) >> 5;
    level       = levels_of(job);
    x.status    = job.status;
    x.rows      = 0;
    x.touched   = 0;
    x.tie_count = 0;
    stored      = stored_beats(job);
    per_beat    = positions_per_beat(job);
    bursts      = (stored + 1 + 15) / 16;
    ncol        = job.desc.bg ? 52 : 68;
    kb          = job.desc.bg ? 10 : 22;
    fill_lo     = job.kprime - 2 * job.desc.zc;
    if (job.status.code != ST_DECODED) begin
      if (job.desc.new_data && (job.status.code == ST_NO_DATA || job.status.code == ST_LENGTH_ERROR))
      begin
        x.touched = 1;
        x.header  = ref_header(job, 1, 0, 0, '0);
        x.beats   = new[0];
        if (c.wr_error_burst == 0) x.status.flags[FL_WRITE_ERROR] = 1;
      end
      return x;
    end
    old_header = mem_read(base);
    zero = 0;
    reject = 0;
    rd_error = 0;

    // A stored job leaves its buffer as it was, and ends NO_BUFFER on the
    // first event of its walk instead of taking the old buffer as zero.
    if (job.desc.stored) begin
      x.touched = 1;
      x.header  = old_header;
      x.beats   = new[stored];
      foreach (x.beats[j]) x.beats[j] = mem_read(base + 1 + j);
      if (c.rd_error_burst == 0 && c.rd_error_first) begin
        x.status.code = ST_NO_BUFFER;
        x.status.flags[FL_READ_ERROR] = 1;
      end else if (!ref_usable(job, old_header)) begin
        x.status.code = ST_NO_BUFFER;
        x.status.flags[FL_HDR_REJECT] = 1;
      end else if (c.rd_error_burst >= 0 && c.rd_error_burst < bursts) begin
        x.status.code = ST_NO_BUFFER;
        x.status.flags[FL_READ_ERROR] = 1;
      end
      if (x.status.code == ST_NO_BUFFER) return x;
    end
    if (job.desc.new_data) begin
      zero = 1;
    end else if (c.rd_error_burst == 0 && c.rd_error_first) begin
      zero     = 1;
      rd_error = 1;
    end else if (!ref_usable(job, old_header)) begin
      zero   = 1;
      reject = 1;
    end else if (c.rd_error_burst >= 0 && c.rd_error_burst < bursts) begin
      zero     = 1;
      rd_error = 1;
    end
    x.status.flags[FL_ZERO_OLD] = reject || rd_error;
    x.status.flags[FL_READ_ERROR] = rd_error;
    x.status.flags[FL_HDR_REJECT] = reject;

    // combined values
    x.touched = 1;
    combined = new[job.desc.ncb];
    foreach (combined[p]) begin
      if (p >= fill_lo && p < fill_lo + job.desc.filler) combined[p] = 31;
      else combined[p] = sat31((zero ? 0 : ref_old(job, base, p)) + c.pos_sum[p]);
      if (job.desc.sb_format) begin
        for (int i = 1; i < 8; i++) begin
          if (magnitude(combined[p]) == threshold(level, i)) x.tie_count++;
        end
      end
    end

    // stored beats
    x.beats = new[stored];
    foreach (x.beats[j]) begin
      x.beats[j] = '0;
      for (int n = 0; n < per_beat; n++) begin
        int p;
        p = j * per_beat + n;
        if (p < job.desc.ncb) begin
          if (job.desc.sb_format) x.beats[j][n*4+:4] = ref_code(combined[p], level);
          else x.beats[j][n*8+:8] = 8'(combined[p]);
        end
      end
    end

    // coverage and rows
    coverage = zero ? '0 : old_header[195:128];
    for (int p = 0; p < job.desc.ncb; p++) begin
      if (c.pos_hit[p]) coverage[p/job.desc.zc+2] = 1;
    end
    highest = 0;
    for (int col = 0; col < 68; col++) if (coverage[col]) highest = col;
    x.rows = (highest - kb + 1 < 4) ? 4 : highest - kb + 1;
    if (x.rows > (job.desc.bg ? 42 : 46)) x.rows = job.desc.bg ? 42 : 46;

    // write errors: the pending header is burst 0, the final header comes last
    if (c.wr_error_burst >= 0 && c.wr_error_burst <= bursts + 1) x.status.flags[FL_WRITE_ERROR] = 1;
    x.header = ref_header(job, 0, c.wr_error_burst >= 0 && c.wr_error_burst <= bursts,
                          reject || rd_error, coverage);

    // APP columns hold the combined values, never their stored form
    for (int col = 0; col < NCOL_MAX; col++) begin
      for (int l = 0; l < LANES; l++) begin
        int p;
        p = (col - 2) * job.desc.zc + l;
        x.columns[col][l] = 0;
        if (col >= 2 && col < ncol && l < job.desc.zc && p < job.desc.ncb)
          x.columns[col][l] = app_t'(combined[p]);
      end
    end

    // an error on the pending header leaves the old data in place
    if (c.wr_error_burst == 0 || job.desc.stored) begin
      foreach (x.beats[j]) x.beats[j] = mem_read(base + 1 + j);
    end
    if (job.desc.stored) x.header = old_header;
    return x;
  endfunction

  // ---------------------------------------------------------------------------
  // Job list
  // ---------------------------------------------------------------------------
  // Each buffer is one HARQ process with its own format and level table. A
  // byte-format process draws new level bits for every job, since they are
  // reserved and ignored there.
  case_t   cases          [          $];
  expect_t expected;
  int      geometry_zc    [BUFFERS + 1];
  int      geometry_bg    [BUFFERS + 1];
  int      geometry_ncb   [BUFFERS + 1];
  int      geometry_filler[BUFFERS + 1];
  bit      process_nibble [BUFFERS + 1];
  levels_t process_levels [BUFFERS + 1];
  int      fixed_e = 0;
  int      case_id = 0;

  localparam levels_t LEVELS_LOW = '{0, 1, 2, 3, 4, 5, 6, 7};
  localparam levels_t LEVELS_HIGH = '{0, 25, 26, 27, 28, 29, 30, 31};
  localparam levels_t LEVELS_WIDE = '{0, 1, 3, 7, 12, 18, 24, 31};
  localparam levels_t LEVELS_SPREAD = '{0, 2, 4, 7, 11, 16, 22, 31};

  function automatic levels_t random_levels();
    levels_t level;
    int      chosen;
    bit      taken  [32];
    // seven distinct magnitudes out of 1 to 31, in increasing order
    foreach (taken[m]) taken[m] = 0;
    chosen = 0;
    while (chosen < 7) begin
      int m;
      m = $urandom_range(31, 1);
      if (!taken[m]) begin
        taken[m] = 1;
        chosen++;
      end
    end
    level[0] = 0;
    chosen   = 1;
    for (int m = 1; m < 32; m++) begin
      if (taken[m]) level[chosen++] = m;
    end
    return level;
  endfunction

  function automatic void set_process(input int buffer, input bit nibble, input levels_t level);
    process_nibble[buffer] = nibble;
    process_levels[buffer] = level;
  endfunction

  function automatic case_t make_case(input int id, input int buffer, input bit new_data,
                                      input status_code_e code, input int rd_error_burst,
                                      input bit rd_error_first, input int wr_error_burst,
                                      input bit mismatch);
    case_t c;
    int zc, bg, kb, ncb, filler, length, e_len, rv;
    c.job  = '0;
    zc     = geometry_zc[buffer];
    bg     = geometry_bg[buffer];
    ncb    = geometry_ncb[buffer];
    filler = geometry_filler[buffer];
    if (mismatch) ncb = ncb - 1;
    kb     = bg ? 10 : 22;
    length = ncb - filler;
    rv     = $urandom_range(3);
    case ($urandom_range(
        2
    ))
      0: e_len = $urandom_range(length, 1);
      1: e_len = $urandom_range(E_MAX, length);
      default: e_len = $urandom_range(E_MAX, 2 * length);
    endcase
    if (e_len > E_MAX) e_len = E_MAX;
    if (fixed_e != 0) e_len = fixed_e;
    c.job.desc.job_id    = 16'(id);
    c.job.desc.bg        = 1'(bg);
    c.job.desc.zc        = ZC_W'(zc);
    c.job.desc.filler    = 16'(filler);
    c.job.desc.ncb       = NCB_W'(ncb);
    c.job.desc.e         = E_W'(e_len);
    c.job.desc.qm        = 4'd2;
    c.job.desc.rv        = 2'(rv);
    c.job.desc.new_data  = new_data;
    c.job.desc.sb_addr   = ADDR_W'(40'h10_0000 + buffer * 40'h2000);
    c.job.desc.sb_format = process_nibble[buffer];
    for (int i = 1; i < 8; i++) begin
      c.job.desc.sb_levels[i] = process_nibble[buffer] ? MAG_W'(process_levels[buffer][i])
                                                       : MAG_W'($urandom_range(31));
    end
    c.job.k0          = POS_W'(ref_k0(bg, rv, ncb, zc));
    c.job.kprime      = KP_W'(kb * zc - filler);
    c.job.store       = 1'(id % 2);
    c.job.status.code = code;
    c.rd_error_burst  = rd_error_burst;
    c.rd_error_first  = rd_error_first;
    c.wr_error_burst  = wr_error_burst;
    c.ties            = 0;
    c.host_cover      = '0;
    ref_new(c.job, c.pos_sum, c.pos_hit);
    return c;
  endfunction

  // A tie case's new sums are set when it is driven, so that each combined
  // value lands on a threshold, one below it or on a level, in both signs.
  function automatic void set_ties(input job_t job, inout int sums[], input bit hits[]);
    longint          base;
    levels_t         level;
    logic    [255:0] old_header;
    bit              usable;
    int              targets    [$];
    int              next;
    base       = longint'(job.desc.sb_addr) >> 5;
    level      = levels_of(job);
    old_header = mem_read(base);
    usable     = !job.desc.new_data && ref_usable(job, old_header);
    for (int i = 1; i < 8; i++) begin
      targets.push_back(threshold(level, i));
      targets.push_back(-threshold(level, i));
      targets.push_back(threshold(level, i) - 1);
      targets.push_back(-threshold(level, i) + 1);
      targets.push_back(level[i]);
      targets.push_back(-level[i]);
    end
    targets.push_back(31);
    targets.push_back(-31);
    next = $urandom_range(targets.size() - 1);
    foreach (sums[p]) begin
      if (hits[p]) begin
        sums[p] = targets[next] - (usable ? ref_old(job, base, p) : 0);
        next = (next + 1) % targets.size();
      end
    end
  endfunction

  // new sums far outside the channel range, up to the limits of their width
  function automatic void set_wide_sums(inout int sums[], input bit hits[]);
    int targets[$] = '{
        255,
        256,
        257,
        -255,
        -256,
        -257,
        159,
        -159,
        160,
        -160,
        1000,
        -1000,
        (1 << (SUM_W - 1)) - 1,
        -(1 << (SUM_W - 1)),
        4095,
        -4096
    };
    foreach (sums[p]) begin
      if (hits[p] && $urandom_range(1)) sums[p] = targets[$urandom_range(targets.size()-1)];
    end
  endfunction

  // Full-size 4-bit walks on a buffer of their own, beside the four of the
  // random cases. Each read burst listed ends on a stored beat that the walk
  // splits with a stall, 15 at most so that the burst 8 later is a full one.
  localparam int FULL_BUFFER = BUFFERS;

  task automatic add_read_ahead_cases();
    case_t c;
    geometry_zc[FULL_BUFFER]     = 384;
    geometry_bg[FULL_BUFFER]     = 0;
    geometry_ncb[FULL_BUFFER]    = 66 * 384;
    geometry_filler[FULL_BUFFER] = 0;
    fixed_e                      = 66 * 384;
    set_process(FULL_BUFFER, 1, LEVELS_SPREAD);
    cases.push_back(make_case(case_id++, FULL_BUFFER, 1, ST_DECODED, -1, 0, -1, 0));
    c = make_case(case_id++, FULL_BUFFER, 0, ST_DECODED, -1, 0, -1, 0);
    c.stall_bursts = '{0, 7, 15};
    cases.push_back(c);
    c = make_case(case_id++, FULL_BUFFER, 0, ST_DECODED, -1, 0, -1, 0);
    c.stall_bursts = '{3, 11};
    cases.push_back(c);
    fixed_e = 0;

    // Full-size stored jobs read more bursts than can be open at once, so a
    // read error or a rejected header stops bursts not yet issued.
    cases.push_back(stored_case(FULL_BUFFER));
    cases.push_back(stored_case(FULL_BUFFER, 0, 1));
    cases.push_back(stored_case(FULL_BUFFER, 4, 1));
    cases.push_back(stored_case(FULL_BUFFER, 6, 0));
    cases.push_back(stored_case(FULL_BUFFER, 11, 0));
    c = stored_case(FULL_BUFFER);
    c.job.desc.ncb = c.job.desc.ncb - 1;
    cases.push_back(c);
    c = stored_case(FULL_BUFFER);
    c.at_once = 1;
    cases.push_back(c);
  endtask

  // back-to-back full-size jobs for the load-time budget
  task automatic build_throughput_cases();
    geometry_zc[0]     = 384;
    geometry_bg[0]     = 0;
    geometry_ncb[0]    = 66 * 384;
    geometry_filler[0] = 0;
    fixed_e            = 25_344;
    cases.push_back(make_case(0, 0, 1, ST_DECODED, -1, 0, -1, 0));
    for (int id = 1; id < 6; id++) cases.push_back(make_case(id, 0, 0, ST_DECODED, -1, 0, -1, 0));
  endtask

  // read errors on every burst position, header rejects, write errors
  task automatic add_error_cases(input int buffer);
    for (int q = 0; q < 5; q++) begin
      cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, q, 0, -1, 0));
      cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
    end
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, 1, 1, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, 0, 1, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));

    // a data write error, then the retransmission behind it
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, 2, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 1, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, 0, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 1, ST_DECODED, -1, 0, 3, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));

    // header reject while the second read burst waits at the port
    begin
      case_t held;
      held = make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 1);
      held.hold_second_read = 1;
      cases.push_back(held);
      cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
    end
  endtask

  // a new level table starts with new data, then two retransmissions
  task automatic add_table_cases(input int buffer, input levels_t level);
    set_process(buffer, 1, level);
    cases.push_back(make_case(case_id++, buffer, 1, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, buffer, 0, ST_DECODED, -1, 0, -1, 0));
  endtask

  task automatic add_tie_cases(input int buffer, input levels_t level);
    case_t c;
    set_process(buffer, 1, level);
    for (int n = 0; n < 3; n++) begin
      c = make_case(case_id++, buffer, n == 0, ST_DECODED, -1, 0, -1, 0);
      c.ties = 1;
      cases.push_back(c);
    end
  endtask

  // A stored job takes zero sums from rate recovery, whatever its e, qm and rv.
  function automatic case_t stored_case(input int buffer, input int rd_error_burst = -1,
                                        input bit rd_error_first = 0);
    case_t c;
    c = make_case(case_id++, buffer, 0, ST_DECODED, rd_error_burst, rd_error_first, -1, 0);
    c.job.desc.stored = 1'b1;
    foreach (c.pos_sum[p]) begin
      c.pos_sum[p] = 0;
      c.pos_hit[p] = 0;
    end
    return c;
  endfunction

  // Stored jobs on buffer 0 (five read bursts in the byte format, three in the
  // 4-bit format): usable headers, every reason to reject one, read errors on
  // the header, the first and a later burst, and the jobs that follow them at
  // once on the same buffer while their reads are slow.
  task automatic add_stored_cases(input bit nibble);
    case_t c;
    set_process(0, nibble, nibble ? LEVELS_SPREAD : LEVELS_LOW);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 0, 0, ST_DECODED, -1, 0, -1, 0));

    // back to back, the last two at once
    for (int n = 0; n < 3; n++) begin
      c = stored_case(0);
      c.at_once = n > 0;
      cases.push_back(c);
    end

    // A short first transmission at rv 0, then a stored job whose own e
    // would cover every column: R comes from the header alone.
    fixed_e       = 64;
    c             = make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0);
    c.job.desc.rv = 2'd0;
    c.job.k0      = '0;
    ref_new(c.job, c.pos_sum, c.pos_hit);
    cases.push_back(c);
    fixed_e = 0;
    cases.push_back(make_case(case_id++, 1, 1, ST_DECODED, -1, 0, -1, 0));
    c = stored_case(0);
    c.job.desc.e = E_W'(E_MAX);
    cases.push_back(c);

    // read errors, then the first event deciding against a rejected header
    cases.push_back(stored_case(0, 0, 1));
    cases.push_back(stored_case(0, 0, 0));
    cases.push_back(stored_case(0, 2, 1));
    c = stored_case(0, 1, 0);
    c.job.desc.ncb = c.job.desc.ncb - 1;
    cases.push_back(c);

    // headers of another geometry or format
    c = stored_case(0);
    c.job.desc.bg = !c.job.desc.bg;
    cases.push_back(c);
    c = stored_case(0);
    c.job.desc.zc = ZC_W'(16);
    cases.push_back(c);
    c = stored_case(0);
    c.job.desc.ncb = c.job.desc.ncb - 1;
    cases.push_back(c);
    c = stored_case(0);
    c.job.desc.filler = c.job.desc.filler + 16'd1;
    cases.push_back(c);
    c = stored_case(0);
    c.job.desc.sb_format = !c.job.desc.sb_format;
    cases.push_back(c);
    if (nibble) begin
      c = stored_case(0);
      c.job.desc.sb_levels[7] = MAG_W'(30);
      cases.push_back(c);
    end

    // Rejected headers that arrive while later bursts are still to be issued.
    // The bursts issued up to the header beat are drained, and no more follow.
    c = stored_case(0);
    c.job.desc.ncb = c.job.desc.ncb - 1;
    c.fast_reads = 1;
    cases.push_back(c);
    c = stored_case(0);
    c.corrupt = 256'h1;
    c.fast_reads = 1;
    cases.push_back(c);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));

    // bad magic, then new data to restore the buffer
    c = stored_case(0);
    c.corrupt = 256'h1;
    cases.push_back(c);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));

    // slow reads: a usable one and a read error, each with a retransmission
    // at once behind it
    c = stored_case(0);
    c.slow_reads = 1;
    cases.push_back(c);
    c = make_case(case_id++, 0, 0, ST_DECODED, -1, 0, -1, 0);
    c.at_once = 1;
    cases.push_back(c);
    c = stored_case(0, 3, 0);
    c.slow_reads = 1;
    cases.push_back(c);
    c = make_case(case_id++, 0, 0, ST_DECODED, -1, 0, -1, 0);
    c.at_once = 1;
    cases.push_back(c);

    // a rejected header that drains its slow reads, a flush at once behind
    // it, and the pending header that the flush leaves
    c = stored_case(0);
    c.job.desc.ncb = c.job.desc.ncb - 1;
    c.slow_reads = 1;
    cases.push_back(c);
    c = make_case(case_id++, 0, 1, ST_NO_DATA, -1, 0, -1, 0);
    c.at_once = 1;
    cases.push_back(c);
    cases.push_back(stored_case(0));

    // a usable stored job with a flush at once behind it
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
    c = stored_case(0);
    c.slow_reads = 1;
    cases.push_back(c);
    c = make_case(case_id++, 0, 1, ST_NO_DATA, -1, 0, -1, 0);
    c.at_once = 1;
    cases.push_back(c);

    // a data write error leaves a header with write_error
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 0, 0, ST_DECODED, -1, 0, 2, 0));
    cases.push_back(stored_case(0));

    // a stored job with new data ends INVALID upstream and is passed on
    c = stored_case(0);
    c.job.desc.new_data = 1'b1;
    c.job.status.code = ST_INVALID;
    cases.push_back(c);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
  endtask

  // A stored job whose header read fails at once has the shortest load, and
  // the stream job at once behind it must take a coverage scan of its own.
  // Its header then holds the few columns of its own e, not every column as
  // the stored job's e would give. Buffer 3 is set to the smallest lifting
  // size for these cases alone, after every other case on it.
  task automatic add_short_stored_cases();
    case_t c;
    geometry_zc[3]     = 2;
    geometry_bg[3]     = 0;
    geometry_ncb[3]    = 66 * 2;
    geometry_filler[3] = 0;
    for (int n = 0; n < 2; n++) begin
      set_process(3, n, LEVELS_SPREAD);
      c = stored_case(3, 0, 1);
      c.job.desc.e = E_W'(E_MAX);
      c.fast_reads = 1;
      cases.push_back(c);
      fixed_e   = 8;
      c         = make_case(case_id++, 3, 1, ST_DECODED, -1, 0, -1, 0);
      c.at_once = 1;
      cases.push_back(c);
      fixed_e = 0;
    end
  endtask

  // 64 positions from rv 0
  function automatic case_t short_case(input int buffer, input bit new_data);
    case_t c;
    fixed_e       = 64;
    c             = make_case(case_id++, buffer, new_data, ST_DECODED, -1, 0, -1, 0);
    c.job.desc.rv = 2'd0;
    c.job.k0      = '0;
    ref_new(c.job, c.pos_sum, c.pos_hit);
    fixed_e = 0;
    return c;
  endfunction

  // Old headers set by the host with coverage past the graph's last column,
  // behind a first transmission that covers columns 2 to 5 at most. Each gives
  // the graph's full row count, 42 on buffer 1 (BG2) and 46 on buffer 0
  // (BG1). A stream job writes the bits past the graph back into its header,
  // so the stored job behind it still gives 42 without help from the host.
  task automatic add_host_cover_cases();
    case_t c;
    for (int n = 0; n < 2; n++) begin
      set_process(1, n, LEVELS_SPREAD);
      cases.push_back(short_case(1, 1));
      c = stored_case(1);
      c.host_cover[52] = 1'b1;
      cases.push_back(c);
      c = short_case(1, 0);
      c.host_cover[47] = 1'b1;
      c.host_cover[67] = 1'b1;
      cases.push_back(c);
      cases.push_back(stored_case(1));

      cases.push_back(short_case(1, 1));
      c = short_case(1, 0);
      c.host_cover[52] = 1'b1;
      cases.push_back(c);
      c = stored_case(1);
      c.host_cover[47] = 1'b1;
      c.host_cover[67] = 1'b1;
      cases.push_back(c);
      cases.push_back(make_case(case_id++, 1, 1, ST_DECODED, -1, 0, -1, 0));
    end

    // column 67 is the last of BG1
    cases.push_back(short_case(0, 1));
    c = short_case(0, 0);
    c.host_cover[67] = 1'b1;
    cases.push_back(c);
    cases.push_back(short_case(0, 1));
    c = stored_case(0);
    c.host_cover[67] = 1'b1;
    cases.push_back(c);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
  endtask

  task automatic build_cases();
    int zc_list[8] = '{2, 5, 8, 13, 16, 24, 30, 32};
    for (int b = 0; b < BUFFERS; b++) begin
      int kb, n_bits;
      geometry_zc[b] = zc_list[$urandom_range(7)];
      geometry_bg[b] = $urandom_range(1);
      kb = geometry_bg[b] ? 10 : 22;
      n_bits = (geometry_bg[b] ? 50 : 66) * geometry_zc[b];
      geometry_filler[b] = ($urandom_range(2) == 0) ? 0 : $urandom_range((kb - 2) * geometry_zc[b]);
      geometry_ncb[b] = ($urandom_range(1)) ? n_bits :
          $urandom_range(n_bits, (kb - 2) * geometry_zc[b] + 2);
    end

    // 66 walk beats, 33 stored beats in the 4-bit format
    geometry_zc[0] = 32;
    geometry_bg[0] = 0;
    geometry_ncb[0] = 66 * 32;
    geometry_filler[0] = 40;

    // 25 walk beats, so the last stored beat of the 4-bit format holds one
    // walk beat; 26 beats in the byte format, so the last read burst is a
    // short one at an odd burst index
    geometry_zc[1] = 16;
    geometry_bg[1] = 1;
    geometry_ncb[1] = 50 * 16;
    geometry_filler[1] = 0;

    set_process(0, 1, LEVELS_SPREAD);
    set_process(1, 1, LEVELS_LOW);
    set_process(2, 0, LEVELS_LOW);
    set_process(3, 1, random_levels());

    // first transmissions, then plain retransmissions
    for (int b = 0; b < BUFFERS; b++)
      cases.push_back(make_case(case_id++, b, 1, ST_DECODED, -1, 0, -1, 0));
    for (int r = 0; r < 6; r++) begin
      int b;
      b = $urandom_range(BUFFERS - 1);
      cases.push_back(make_case(case_id++, b, 0, ST_DECODED, -1, 0, -1, 0));
    end

    // errors on a 4-bit process, then on a byte process on the same buffer
    add_error_cases(0);
    set_process(0, 0, LEVELS_LOW);
    cases.push_back(make_case(case_id++, 0, 1, ST_DECODED, -1, 0, -1, 0));
    add_error_cases(0);

    // header reject by geometry, then a flush and its reject, in both formats
    cases.push_back(make_case(case_id++, 1, 0, ST_DECODED, -1, 0, -1, 1));
    cases.push_back(make_case(case_id++, 1, 1, ST_DECODED, -1, 0, -1, 0));
    for (int f = 0; f < 2; f++) begin
      set_process(2, f == 0, random_levels());
      set_process(3, f == 0, random_levels());
      cases.push_back(make_case(case_id++, 2, 1, ST_NO_DATA, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 3, 1, ST_LENGTH_ERROR, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 3, 0, ST_LENGTH_ERROR, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 3, 0, ST_INVALID, -1, 0, -1, 0));
      cases.push_back(make_case(case_id++, 3, 1, ST_DECODED, -1, 0, -1, 0));
    end

    // level tables at their extremes, on an even and an odd walk
    for (int b = 0; b < 2; b++) begin
      add_table_cases(b, LEVELS_LOW);
      add_table_cases(b, LEVELS_HIGH);
      add_table_cases(b, LEVELS_WIDE);
      add_table_cases(b, random_levels());
      add_table_cases(b, random_levels());
    end

    // combined values on every threshold
    add_tie_cases(0, LEVELS_LOW);
    add_tie_cases(1, LEVELS_WIDE);
    add_tie_cases(0, LEVELS_SPREAD);
    add_tie_cases(1, LEVELS_HIGH);
    add_tie_cases(0, random_levels());

    // wide new sums on both formats
    for (int f = 0; f < 2; f++) begin
      case_t c;
      set_process(1, f == 0, LEVELS_SPREAD);
      for (int n = 0; n < 3; n++) begin
        c = make_case(case_id++, 1, n == 0, ST_DECODED, -1, 0, -1, 0);
        set_wide_sums(c.pos_sum, c.pos_hit);
        cases.push_back(c);
      end
    end

    // format and table changes without new data are rejected
    set_process(2, 0, LEVELS_LOW);
    cases.push_back(make_case(case_id++, 2, 1, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    set_process(2, 1, LEVELS_WIDE);
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    set_process(2, 1, LEVELS_SPREAD);
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    set_process(2, 0, LEVELS_LOW);
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));
    cases.push_back(make_case(case_id++, 2, 0, ST_DECODED, -1, 0, -1, 0));

    // back-to-back retransmissions, formats mixed across buffers
    set_process(3, 1, random_levels());
    cases.push_back(make_case(case_id++, 3, 1, ST_DECODED, -1, 0, -1, 0));
    for (int r = 0; r < 12; r++) begin
      cases.push_back(make_case(case_id++, $urandom_range(BUFFERS - 1), 0, ST_DECODED, -1, 0, -1, 0
                      ));
    end

    // stored jobs in both formats
    add_stored_cases(0);
    add_stored_cases(1);
    add_short_stored_cases();
    add_host_cover_cases();

    // walks that fill the read buffer, split by stalls
    if (ZC_MAX >= 384) add_read_ahead_cases();
  endtask

  // ---------------------------------------------------------------------------
  // Drive and check
  // ---------------------------------------------------------------------------
  int jobs_done = 0;
  bit previous_slow_stored = 0;
  bit previous_fast_stored = 0;
  logic [ADDR_W-1:0] previous_addr;
  int load_cycles[$];
  int load_start;

  initial begin : run
    rst_n              = 1'b0;
    job_in.valid       = 1'b0;
    job_out.ready      = 1'b0;
    loading            = 0;
    claim_waiting      = 0;
    first_cycle_grants = 0;
    need_count         = '{0, 0, 0};
    grant_upper        = 0;
    grant_index        = '0;
    throughput         = $test$plusargs("throughput");
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    if (throughput && ZC_MAX >= 384) build_throughput_cases();
    else build_cases();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (cases[index]) begin
      if (!cases[index].at_once) repeat ($urandom_range(5)) @(posedge clk);
      if (cases[index].corrupt != '0) begin
        longint header_beat;
        header_beat = longint'(cases[index].job.desc.sb_addr) >> 5;
        mem[header_beat] = mem_read(header_beat) ^ cases[index].corrupt;
      end
      if (cases[index].host_cover != '0) begin
        longint         header_beat;
        logic   [255:0] header;
        header_beat = longint'(cases[index].job.desc.sb_addr) >> 5;
        header = mem_read(header_beat);
        header[128+:NCOL_MAX] |= cases[index].host_cover;
        mem[header_beat] = header;
      end
      if (cases[index].ties) set_ties(cases[index].job, cases[index].pos_sum, cases[index].pos_hit);
      job_in.valid <= 1'b1;
      job_in.job   <= cases[index].job;
      @(posedge clk);
      while (!job_in.ready) @(posedge clk);
      job_in.valid <= 1'b0;
      current         = cases[index];
      have_current    = 1;
      ar_of_job       = 0;
      ar_beats_of_job = 0;
      aw_of_job       = 0;
      stall_held      = -1;
      stall_until     = 0;
      stalls_seen     = 0;
      hold_start      = cycle;
      released        = 0;
      claims_of_job   = 0;
      done_of_job     = 0;
      load_start      = cycle;
      expected        = reference(cases[index]);
      note_case(cases[index], expected);
      previous_slow_stored = cases[index].job.desc.stored && cases[index].slow_reads;
      previous_fast_stored = cases[index].job.desc.stored && cases[index].fast_reads;
      previous_addr        = cases[index].job.desc.sb_addr;
      stored_event         = 0;
      stored_header_in     = 0;
      while (!(job_out.valid && job_out.ready) && cycle < WATCHDOG) @(posedge clk);
      if (cycle >= WATCHDOG) break;
      check_job(cases[index], job_out.job);
      jobs_done++;
    end
    repeat (20) @(posedge clk);
    $display("jobs %0d of %0d, most reads open %0d, cycles %0d", jobs_done, cases.size(),
             max_reads_open, cycle);
    check_case_kinds();
    if (cycle >= WATCHDOG) begin
      $display("watchdog expired");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  always @(posedge clk) job_out.ready <= ($urandom_range(2) != 0);

  function automatic logic [7:0] stored_field(input logic [255:0] beat, input int n,
                                              input int width);
    return (width == 4) ? 8'(beat[n*4+:4]) : beat[n*8+:8];
  endfunction

  task automatic check_job(input case_t c, input job_t got);
    longint base;
    base = longint'(c.job.desc.sb_addr) >> 5;
    if (got.desc.job_id != c.job.desc.job_id) fail("job out of order");
    if (got.status != expected.status) begin
      fail($sformatf(
           "job %0d status %h, expected %h", c.job.desc.job_id, got.status, expected.status));
    end
    if (stalls_seen != c.stall_bursts.size()) begin
      fail($sformatf(
           "job %0d split %0d stored beats by a stall, expected %0d",
           c.job.desc.job_id,
           stalls_seen,
           c.stall_bursts.size()
           ));
    end
    if (c.job.desc.stored) begin
      if (aw_of_job != 0)
        fail($sformatf("stored job %0d issued %0d writes", c.job.desc.job_id, aw_of_job));
      if (rd_queue.size() != 0)
        fail($sformatf(
             "stored job %0d handed on with %0d reads open", c.job.desc.job_id, rd_queue.size()));
      if (rsp_tags.size() != 0)
        fail($sformatf(
             "stored job %0d handed on with %0d beat requests open",
             c.job.desc.job_id,
             rsp_tags.size()
             ));
    end
    if (expected.status.code == ST_NO_BUFFER) begin
      if (!released) fail($sformatf("job %0d did not release its store", c.job.desc.job_id));
      if (done_of_job != 1) begin
        fail($sformatf("job %0d load done seen %0d times", c.job.desc.job_id, done_of_job));
      end
    end else if (c.job.status.code == ST_DECODED) begin
      load_cycles.push_back(cycle - load_start);
      if (got.rows != ROW_W'(expected.rows)) begin
        fail($sformatf("job %0d rows %0d, expected %0d", c.job.desc.job_id, got.rows, expected.rows
             ));
      end
      if (!released) fail($sformatf("job %0d did not release its store", c.job.desc.job_id));
      if (done_of_job != 1) begin
        fail($sformatf("job %0d load done seen %0d times", c.job.desc.job_id, done_of_job));
      end
      for (int col = 0; col < (c.job.desc.bg ? 52 : 68); col++) begin
        if (!col_written[col])
          fail($sformatf("job %0d column %0d not loaded", c.job.desc.job_id, col));
        for (int l = 0; l < LANES; l++) begin
          if (bank_mem[col][l] != expected.columns[col][l]) begin
            fail($sformatf(
                 "job %0d APP column %0d lane %0d: %0d, expected %0d",
                 c.job.desc.job_id,
                 col,
                 l,
                 bank_mem[col][l],
                 expected.columns[col][l]
                 ));
          end
        end
      end
    end else if (done_of_job != 0) begin
      fail($sformatf("job %0d was not loaded but signalled done", c.job.desc.job_id));
    end
    if (claims_of_job != 1) begin
      fail($sformatf("job %0d made %0d claims, expected one", c.job.desc.job_id, claims_of_job));
    end else if (got.sides != granted_sides || got.bank_index != granted_index) begin
      fail($sformatf(
           "job %0d sides %b index %b, granted %b %b",
           c.job.desc.job_id,
           got.sides,
           got.bank_index,
           granted_sides,
           granted_index
           ));
    end
    if (expected.touched) begin
      if (mem_read(base) != expected.header) begin
        fail($sformatf(
             "job %0d header %h, expected %h", c.job.desc.job_id, mem_read(base), expected.header));
      end
      foreach (expected.beats[j]) begin
        logic [255:0] seen;
        seen = mem_read(base + 1 + j);
        for (int n = 0; n < positions_per_beat(c.job); n++) begin
          int width;
          width = c.job.desc.sb_format ? 4 : 8;
          if (stored_field(seen, n, width) != stored_field(expected.beats[j], n, width)) begin
            fail($sformatf(
                 "job %0d stored position %0d: %h, expected %h",
                 c.job.desc.job_id,
                 j * positions_per_beat(
                     c.job
                 ) + n,
                 stored_field(
                     seen, n, width
                 ),
                 stored_field(
                     expected.beats[j], n, width
                 )
                 ));
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case kinds seen
  // ---------------------------------------------------------------------------
  // Each kind below must occur in the run, so that a change of the job list
  // cannot drop one unnoticed.
  typedef enum int {
    KIND_NIBBLE_JOB,
    KIND_ODD_WALK,
    KIND_EVEN_WALK,
    KIND_TIE,
    KIND_RESTART,
    KIND_WRITE_ERROR,
    KIND_FLUSH,
    KIND_REJECT_TO_NIBBLE,
    KIND_REJECT_TO_BYTE,
    KIND_REJECT_LEVELS,
    KIND_BYTE_LEVELS_COMBINED,
    KIND_READ_AHEAD_STALL,
    KIND_STORED_BYTE,
    KIND_STORED_NIBBLE,
    KIND_NO_BUFFER_REJECT,
    KIND_NO_BUFFER_HEADER_ERROR,
    KIND_NO_BUFFER_DATA_ERROR,
    KIND_STORED_SLOW_THEN_WRITE,
    KIND_STORED_FAST_THEN_LOAD,
    KIND_STREAM_PAST_GRAPH,
    KIND_STORED_PAST_GRAPH,
    KINDS
  } kind_e;

  int kind_count[KINDS];

  function automatic void note_case(input case_t c, input expect_t x);
    logic [255:0] old_header;
    bit           nibble;
    bit           nonzero_levels;
    old_header     = mem_read(longint'(c.job.desc.sb_addr) >> 5);
    nibble         = c.job.desc.sb_format;
    nonzero_levels = c.job.desc.sb_levels != '0;
    if (x.status.code == ST_DECODED && !c.job.desc.new_data && !x.status.flags[FL_ZERO_OLD]
        && (old_header[128+:NCOL_MAX] >> (c.job.desc.bg ? 52 : 68)) != '0)
      kind_count[c.job.desc.stored?KIND_STORED_PAST_GRAPH : KIND_STREAM_PAST_GRAPH]++;
    if (c.job.desc.stored && c.job.status.code == ST_DECODED) begin
      if (x.status.code == ST_DECODED) kind_count[nibble?KIND_STORED_NIBBLE : KIND_STORED_BYTE]++;
      if (x.status.flags[FL_HDR_REJECT]) kind_count[KIND_NO_BUFFER_REJECT]++;
      if (x.status.flags[FL_READ_ERROR] && c.rd_error_burst == 0 && c.rd_error_first)
        kind_count[KIND_NO_BUFFER_HEADER_ERROR]++;
      else if (x.status.flags[FL_READ_ERROR]) kind_count[KIND_NO_BUFFER_DATA_ERROR]++;
      return;
    end
    if (c.at_once && previous_slow_stored && c.job.desc.sb_addr == previous_addr
        && (c.job.status.code == ST_DECODED || x.touched))
      kind_count[KIND_STORED_SLOW_THEN_WRITE]++;
    if (c.at_once && previous_fast_stored && c.job.status.code == ST_DECODED)
      kind_count[KIND_STORED_FAST_THEN_LOAD]++;
    if (c.job.status.code != ST_DECODED) begin
      if (nibble && x.touched) kind_count[KIND_FLUSH]++;
      return;
    end
    if (nibble) begin
      kind_count[KIND_NIBBLE_JOB]++;
      if (((c.job.desc.ncb + 31) / 32) % 2 == 1) kind_count[KIND_ODD_WALK]++;
      else kind_count[KIND_EVEN_WALK]++;
      kind_count[KIND_TIE] += x.tie_count;
      if (x.status.flags[FL_READ_ERROR] && c.rd_error_burst == 1) kind_count[KIND_RESTART]++;
      if (x.status.flags[FL_WRITE_ERROR]) kind_count[KIND_WRITE_ERROR]++;
    end
    if (x.status.flags[FL_HDR_REJECT] && old_header[15:0] == 16'h5342 && !old_header[17]
        && !old_header[18]) begin
      if (nibble && !old_header[20]) kind_count[KIND_REJECT_TO_NIBBLE]++;
      if (!nibble && old_header[20]) kind_count[KIND_REJECT_TO_BYTE]++;
      if (nibble && old_header[20]) kind_count[KIND_REJECT_LEVELS]++;
    end
    if (!nibble && nonzero_levels && !c.job.desc.new_data && !x.status.flags[FL_ZERO_OLD])
      kind_count[KIND_BYTE_LEVELS_COMBINED]++;
  endfunction

  // Each split must last longer than a read's latency plus a burst, and begin
  // with the read buffer full, so that only the slot of the split beat keeps
  // the next burst out.
  task automatic note_stall(input int beat);
    int burst;
    burst = stall_burst(beat);
    if (burst < 0) return;
    if (beat % 2 == 0) begin
      stall_lower_cycle = cycle;
      stall_lower_reads = ar_beats_of_job;
      return;
    end
    if (cycle - stall_lower_cycle <= lat_max + 2 * BURST_MAX) begin
      fail($sformatf(
           "job %0d split of walk beat %0d lasts only %0d cycles",
           current.job.desc.job_id,
           beat,
           cycle - stall_lower_cycle
           ));
    end
    if (stall_lower_reads != BURST_MAX * burst + READ_BUFFER_BEATS) begin
      fail($sformatf(
           "job %0d split of walk beat %0d began with %0d beats read, expected %0d",
           current.job.desc.job_id,
           beat,
           stall_lower_reads,
           BURST_MAX * burst + READ_BUFFER_BEATS
           ));
    end
    stalls_seen++;
    kind_count[KIND_READ_AHEAD_STALL]++;
  endtask

  task automatic check_case_kinds();
    if (throughput) return;
    for (int k = 0; k < KINDS; k++) begin
      kind_e kind;
      kind = kind_e'(k);
      $display("case kind %s: %0d", kind.name(), kind_count[k]);
      if (kind_count[k] == 0) fail($sformatf("no case of kind %s ran", kind.name()));
    end
  endtask

  final begin
    int total;
    int longest;
    total   = 0;
    longest = 0;
    foreach (load_cycles[i]) begin
      total += load_cycles[i];
      if (load_cycles[i] > longest) longest = load_cycles[i];
    end
    $display("claims: %0d none, %0d half, %0d full, %0d granted in their first cycle",
             need_count[NEED_NONE], need_count[NEED_HALF], need_count[NEED_FULL],
             first_cycle_grants);
    if (load_cycles.size() != 0)
      $display("load cycles: mean %0d, longest %0d", total / load_cycles.size(), longest);
  end

endmodule
