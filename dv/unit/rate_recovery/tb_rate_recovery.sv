// =============================================================================
// tb_rate_recovery.sv : rate recovery unit testbench
// =============================================================================
module tb_rate_recovery;
  import sk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int JOBS = 80;
  localparam int WATCHDOG = 2_000_000;
  localparam int ZC_LIST[17] = '{2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 24, 32};

  typedef enum int {
    LEN_OK,
    LEN_EARLY,
    LEN_MISSING
  } length_mode_e;

  typedef struct {
    job_t         job;
    length_mode_e mode;
    int           beats;
    logic [7:0]   llr[$];
    int           pos_sum[];
    bit           pos_hit[];
  } case_t;

  logic clk;
  logic rst_n;

  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_beat_if beat ();
  sk_cbuf_if cbuf ();

  sk_rate_recovery dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job_in (job_in.dst),
      .beat_in(beat.dst),
      .job_out(job_out.src),
      .cbuf   (cbuf.store)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  bit throughput = 0;
  int ingest_start[int];
  int ingest_cycles[$];
  int gather_cycles[$];
  int checked_beats = 0;
  int repeat_jobs = 0;
  int stored_jobs = 0;
  int stored_runs = 0;
  int zero_beats = 0;
  int overlap_beats = 0;
  int stored_run_left = 0;
  int cycle = 0;

  always @(posedge clk) cycle++;

  // ---------------------------------------------------------------------------
  // Reference: scaling and the rate-matching walk
  // ---------------------------------------------------------------------------
  function automatic int ref_scale(input logic [7:0] llr, input int scale);
    int value;
    value = ($signed(llr) * scale + 8) >>> 4;
    if (value > 31) value = 31;
    if (value < -31) value = -31;
    return value;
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

  function automatic void ref_sums(inout case_t c);
    int e_len;
    int qm;
    int rows;
    int ncb;
    int fill_lo;
    int fill_hi;
    int e_value [];
    int k;
    int j;
    e_len   = c.job.desc.e;
    qm      = c.job.desc.qm;
    rows    = e_len / qm;
    ncb     = c.job.desc.ncb;
    fill_lo = c.job.kprime - 2 * c.job.desc.zc;
    fill_hi = fill_lo + c.job.desc.filler;
    e_value = new[e_len];
    for (int m = 0; m < e_len; m++) begin
      e_value[(m%qm)*rows+m/qm] = ref_scale(c.llr[m], c.job.desc.llr_scale);
    end
    c.pos_sum = new[ncb + 32];
    c.pos_hit = new[ncb + 32];
    foreach (c.pos_sum[p]) begin
      c.pos_sum[p] = 0;
      c.pos_hit[p] = 0;
    end
    k = 0;
    j = 0;
    while (k < e_len) begin
      int p;
      p = (c.job.k0 + j) % ncb;
      if (!(p >= fill_lo && p < fill_hi)) begin
        c.pos_sum[p] += e_value[k];
        c.pos_hit[p] = 1;
        k++;
      end
      j++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Random jobs
  // ---------------------------------------------------------------------------
  case_t cases[JOBS];

  function automatic case_t make_case(input int index);
    case_t c;
    int zc, bg, kb, ncol, k_bits, n_bits, filler, ncb, qm, e_len, rv, length, scale;
    int qm_list[5] = '{1, 2, 4, 6, 8};
    c.job = '0;
    zc = ZC_LIST[$urandom_range(16)];
    if (zc > ZC_MAX) zc = ZC_MAX;
    bg = $urandom_range(1);
    kb = bg ? 10 : 22;
    ncol = bg ? 52 : 68;
    k_bits = kb * zc;
    n_bits = (ncol - 2) * zc;
    filler = ($urandom_range(3) == 0) ? 0 : $urandom_range(k_bits - 2 * zc);
    ncb = ($urandom_range(1)) ? n_bits : $urandom_range(n_bits, k_bits - 2 * zc + 1);
    rv = $urandom_range(3);
    qm = qm_list[$urandom_range(4)];
    length = ncb - filler;
    case ($urandom_range(
        3
    ))
      0: e_len = $urandom_range(E_MAX / qm, 1) * qm;
      1: e_len = $urandom_range(length / qm + 1, 1) * qm;
      2: e_len = $urandom_range((E_MAX / qm), (2 * length) / qm + 1) * qm;
      default: e_len = $urandom_range(64, 1) * qm;
    endcase
    if (e_len > E_MAX) e_len = (E_MAX / qm) * qm;
    if (throughput && ZC_MAX >= 384) begin
      zc     = 384;
      bg     = 0;
      k_bits = 22 * zc;
      filler = 0;
      ncb    = 66 * zc;
      qm     = (index % 2) ? 8 : 2;
      e_len  = 25_344;
      length = ncb;
    end
    if (e_len > 2 * length) repeat_jobs++;
    scale                = ($urandom_range(3) == 0) ? 16 : $urandom_range(255);
    c.job.desc.job_id    = 16'(index);
    c.job.desc.bg        = 1'(bg);
    c.job.desc.zc        = ZC_W'(zc);
    c.job.desc.filler    = 16'(filler);
    c.job.desc.ncb       = NCB_W'(ncb);
    c.job.desc.e         = E_W'(e_len);
    c.job.desc.qm        = 4'(qm);
    c.job.desc.rv        = 2'(rv);
    c.job.desc.llr_scale = 8'(scale);
    c.job.k0             = POS_W'(ref_k0(bg, rv, ncb, zc));
    c.job.kprime         = KP_W'(k_bits - filler);
    c.job.ring_index     = 16'(index);
    c.beats              = (e_len + 31) / 32;
    case ($urandom_range(
        9
    ))
      0: c.job.status.code = ST_INVALID;
      1: c.job.status.code = ST_NO_DATA;
      default: c.job.status.code = ST_DECODED;
    endcase
    if (throughput) c.job.status.code = ST_DECODED;

    // stored jobs come alone or in runs of up to four
    if (!throughput && stored_run_left == 0 && $urandom_range(7) == 0) begin
      stored_run_left = 1 + $urandom_range(3);
      stored_runs++;
    end
    if (stored_run_left != 0) begin
      stored_run_left--;
      stored_jobs++;
      c.job.desc.stored = 1'b1;
      c.job.status.code = ($urandom_range(7) == 0) ? ST_INVALID : ST_DECODED;
    end
    c.mode = LEN_OK;
    if (c.job.status.code == ST_DECODED && !c.job.desc.stored && !throughput) begin
      case ($urandom_range(
          11
      ))
        0: if (c.beats > 1) c.mode = LEN_EARLY;
        1: c.mode = LEN_MISSING;
        default: c.mode = LEN_OK;
      endcase
    end
    for (int m = 0; m < c.beats * 32; m++) begin
      c.llr.push_back(8'($urandom));
    end
    ref_sums(c);
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Handshakes: drivers change and sample only after the falling edge, so the
  // transfer at the rising edge never races the design's own update. The short
  // delay lets a ready that depends on the new valid settle before it is read.
  // ---------------------------------------------------------------------------
  task automatic wait_beat();
    #1;
    while (!beat.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic wait_job();
    #1;
    while (!job_in.ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  task automatic wait_request();
    #1;
    while (!cbuf.req_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Front-end driver
  // ---------------------------------------------------------------------------
  task automatic send_beats(input case_t c);
    int count;
    int last_at;
    count   = c.beats;
    last_at = count - 1;
    if (c.mode == LEN_EARLY) last_at = $urandom_range(count - 2);
    if (c.mode == LEN_MISSING) begin
      count   = c.beats + 1 + $urandom_range(3);
      last_at = count - 1;
    end
    for (int t = 0; t <= last_at; t++) begin
      while (!throughput && $urandom_range(
          3
      ) == 0) begin
        beat.valid = 1'b0;
        @(negedge clk);
      end
      beat.valid = 1'b1;
      beat.last  = (t == last_at);
      for (int b = 0; b < 32; b++) begin
        beat.data[b*8+:8] = (t * 32 + b < c.llr.size()) ? c.llr[t*32+b] : 8'($urandom);
      end
      wait_beat();
    end
    beat.valid = 1'b0;
  endtask

  // A beat offered after a stored job, before the next job, must be refused.
  task automatic offer_junk();
    repeat ($urandom_range(3)) begin
      beat.valid = 1'b1;
      beat.last  = 1'($urandom);
      beat.data  = {8{32'($urandom)}};
      #1;
      if (beat.ready) begin
        $error("beat ready after a stored job (cycle %0d)", cycle);
        errors++;
      end
      @(negedge clk);
    end
    beat.valid = 1'b0;
  endtask

  initial begin : drive
    job_in.valid = 1'b0;
    beat.valid   = 1'b0;
    beat.last    = 1'b0;
    beat.data    = '0;
    wait (rst_n);
    @(negedge clk);
    for (int index = 0; index < JOBS; index++) begin
      if (!throughput) repeat ($urandom_range(4)) @(negedge clk);
      job_in.valid = 1'b1;
      job_in.job   = cases[index].job;
      wait_job();
      job_in.valid = 1'b0;
      ingest_start[index] = cycle;
      if (cases[index].job.desc.stored) begin
        offer_junk();
      end else if (cases[index].job.status.code == ST_DECODED) begin
        send_beats(cases[index]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Job output monitor and load-side model
  // ---------------------------------------------------------------------------
  int    jobs_out = 0;
  job_t  load_queue[$];
  int    load_index[$];
  bit    loading = 0;
  bit    loading_stored = 0;

  // The load stage takes one job at a time, as the soft-buffer DMA does.
  initial job_out.ready = 1'b0;

  always @(negedge clk) begin
    job_out.ready = !loading && load_queue.size() == 0 && (throughput || ($urandom_range(3) != 0));
  end

  always @(posedge clk) begin
    if (rst_n && beat.valid && beat.ready && loading_stored) overlap_beats++;
  end

  always @(posedge clk) begin
    if (rst_n && job_out.valid && job_out.ready) begin
      case_t c;
      status_code_e want;
      c = cases[jobs_out];
      want = c.job.status.code;
      if (want == ST_DECODED && c.mode != LEN_OK) want = ST_LENGTH_ERROR;
      if (job_out.job.desc.job_id != c.job.desc.job_id || job_out.job.status.code != want) begin
        $error("job %0d out of order or wrong status: id %0d code %0d, expected code %0d",
               jobs_out, job_out.job.desc.job_id, job_out.job.status.code, want);
        errors++;
      end
      if (ingest_start.exists(jobs_out)) ingest_cycles.push_back(cycle - ingest_start[jobs_out]);
      if (want == ST_DECODED) begin
        load_queue.push_back(job_out.job);
        load_index.push_back(jobs_out);
      end
      jobs_out++;
    end
  end

  int rsp_expect[$];
  int gather_start;

  initial begin : load
    cbuf.req_valid     = 1'b0;
    cbuf.req_store     = 1'b0;
    cbuf.req_beat      = '0;
    cbuf.release_valid = 1'b0;
    cbuf.release_store = 1'b0;
    wait (rst_n);
    @(negedge clk);
    forever begin
      job_t job;
      int   index;
      int   nbeat;
      loading        = 0;
      loading_stored = 0;
      while (load_queue.size() == 0) @(negedge clk);
      job            = load_queue.pop_front();
      index          = load_index.pop_front();
      loading        = 1;
      loading_stored = job.desc.stored;
      if (!throughput) repeat ($urandom_range(40)) @(negedge clk);
      gather_start = cycle;
      nbeat = (cases[index].job.desc.ncb + 31) / 32;
      for (int b = 0; b < nbeat; b++) begin
        if (!throughput && $urandom_range(4) == 0) begin
          cbuf.req_valid = 1'b0;
          repeat ($urandom_range(3)) @(negedge clk);
        end
        cbuf.req_valid = 1'b1;
        cbuf.req_store = job.desc.stored ? 1'($urandom) : job.store;
        cbuf.req_beat  = 11'(b);
        rsp_expect.push_back(index * 4096 + b);
        wait_request();
      end
      cbuf.req_valid = 1'b0;
      while (rsp_expect.size() != 0) @(negedge clk);
      gather_cycles.push_back(cycle - gather_start);
      if (!throughput) repeat ($urandom_range(30)) @(negedge clk);
      // a stored job holds no store, and a release for it must be ignored
      if (!job.desc.stored || $urandom_range(1)) begin
        cbuf.release_valid = 1'b1;
        cbuf.release_store = job.desc.stored ? 1'($urandom) : job.store;
        @(negedge clk);
        cbuf.release_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    cbuf.rsp_ready <= throughput || ($urandom_range(4) != 0);
  end

  always @(posedge clk) begin
    if (rst_n && cbuf.rsp_valid && cbuf.rsp_ready) begin
      int tag, index, b;
      tag   = rsp_expect.pop_front();
      index = tag / 4096;
      b     = tag % 4096;
      for (int l = 0; l < 32; l++) begin
        int p;
        int want_sum;
        bit want_hit;
        p = b * 32 + l;
        want_sum = cases[index].pos_sum[p];
        want_hit = cases[index].pos_hit[p];
        if (p >= cases[index].job.desc.ncb || cases[index].job.desc.stored) begin
          want_sum = 0;
          want_hit = 0;
        end
        if (cbuf.rsp_sum[l] != SUM_W'(want_sum) || cbuf.rsp_hit[l] != want_hit) begin
          if (errors < 20) begin
            $error("job %0d beat %0d lane %0d: sum %0d hit %0d, expected %0d %0d (cycle %0d)",
                   index, b, l, $signed(cbuf.rsp_sum[l]), cbuf.rsp_hit[l], want_sum, want_hit,
                   cycle);
          end
          errors++;
        end
      end
      checked_beats++;
      if (cases[index].job.desc.stored) zero_beats++;
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin : run
    throughput = $test$plusargs("throughput");
    for (int index = 0; index < JOBS; index++) cases[index] = make_case(index);
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < WATCHDOG && !(jobs_out == JOBS && load_queue.size() == 0 && rsp_expect.size() == 0)) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    $display("jobs %0d, beats checked %0d, jobs with E > 2L %0d, cycles %0d", jobs_out,
             checked_beats, repeat_jobs, cycle);
    $display("stored jobs %0d in %0d runs, zero beats %0d, stream beats taken during a stored load %0d",
             stored_jobs, stored_runs, zero_beats, overlap_beats);
    if (!throughput && (zero_beats == 0 || overlap_beats == 0)) begin
      $display("no stored job was loaded, or no stream job ingested during a stored load");
      errors++;
    end
    if (throughput) begin
      foreach (ingest_cycles[i])
      if (i < 4) $display("job %0d ingest cycles %0d", i, ingest_cycles[i]);
      foreach (gather_cycles[i])
      if (i < 4) $display("job %0d gather cycles %0d", i, gather_cycles[i]);
    end
    if (cycle >= WATCHDOG) begin
      $display("watchdog expired");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
