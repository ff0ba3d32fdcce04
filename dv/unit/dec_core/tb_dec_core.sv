// =============================================================================
// tb_dec_core.sv : decoder core against a layered reference model
// =============================================================================
`timescale 1ns / 1ps

module tb_dec_core;
  import sk_pkg::*;
  import sk_sched_pkg::*;

  localparam int WATCHDOG = 300000;
  localparam int CASES = 7;
  localparam int CASE_LEN = NCOL_MAX * ZC_MAX;
  localparam int NIBBLES = OFS_WORDS * OFS_PER_WORD;
  localparam int P_TARGET = 363;
  localparam string CASE_DIR = "dv/tests/cases/dec_core/";

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycle;
  int     errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Interfaces and design
  // ===========================================================================
  sk_job_if job_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_job_if job_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_app_load_if app_load (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_ofs_load_if ofs_load (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_cap_if cap_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  sk_hd_if hd_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic              mon_wr_valid;
  logic [ COL_W-1:0] mon_wr_col;
  logic [  ZC_W-1:0] mon_wr_rot;
  logic [ ROW_W-1:0] mon_wr_row;
  logic [ITER_W-1:0] mon_wr_iter;
  app_t [ LANES-1:0] mon_wr_data;

  sk_dec_core u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_in),
      .job_out     (job_out),
      .app_load    (app_load),
      .ofs_load    (ofs_load),
      .cap_link    (cap_if),
      .hd          (hd_if),
      .mon_wr_valid(mon_wr_valid),
      .mon_wr_col  (mon_wr_col),
      .mon_wr_rot  (mon_wr_rot),
      .mon_wr_row  (mon_wr_row),
      .mon_wr_iter (mon_wr_iter),
      .mon_wr_data (mon_wr_data)
  );

  // ===========================================================================
  // Case data
  // ===========================================================================
  string case_name[CASES] = '{
      "bg1_z7",
      "bg2_z5",
      "bg1_z32",
      "bg2_z32",
      "bg1_z24",
      "bg2_z26",
      "bg2_z2"
  };
  int case_bg[CASES] = '{0, 1, 0, 1, 0, 1, 1};
  int case_zc[CASES] = '{7, 5, 32, 32, 24, 26, 2};

  logic [7:0] case_ch[CASES][CASE_LEN];
  logic [0:0] case_cw[CASES][CASE_LEN];
  logic [7:0] file_ch[CASE_LEN];
  logic [0:0] file_cw[CASE_LEN];

  function automatic int lifting_set(input int zc);
    int odd;
    odd = zc;
    while (odd % 2 == 0) odd = odd / 2;
    case (odd)
      1: return 0;
      3: return 1;
      5: return 2;
      7: return 3;
      9: return 4;
      11: return 5;
      13: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic int channel(input int id, input int col, input int lane);
    int value;
    value = case_ch[id][col*case_zc[id]+lane];
    return (value >= 128) ? value - 256 : value;
  endfunction

  // ===========================================================================
  // Offset bank images
  // ===========================================================================
  logic [3:0] image[2][NIBBLES];
  logic [3:0] staged[NIBBLES];

  function automatic int graph_base(input int bg);
    return (bg == 0) ? 0 : OFS_BG2_BASE;
  endfunction

  function automatic int offset_of(input int bank, input int bg, input int iter, input int edge_id);
    int it;
    it = (iter > OFS_ITERS) ? OFS_ITERS : iter;
    return image[bank][graph_base(bg)+(it-1)*((bg==0)?EDGES_BG1 : EDGES_BG2)+edge_id];
  endfunction

  // ===========================================================================
  // Job specifications and expected writes
  // ===========================================================================
  typedef struct {
    int iter;
    int row;
    int col;
    int rot;
    bit iter_last;
    int data[ZC_MAX];
  } exp_write_t;

  class job_spec;
    int           id;
    int           case_id;
    int           bg;
    int           zc;
    int           rows;
    int           et;
    int           min_iter;
    int           max_iter;
    int           cap;
    int           ofs_bank;
    int           skip;
    int           stop_at;
    status_code_e arrival;
    bit           with_bank;
    bit           expect_cw;
    int           app_bank;

    // expected results
    int           exp_iters;
    bit           exp_early;
    bit           exp_not_confirmed;
    status_code_e exp_code;
    bit           exp_hd            [    KB_MAX] [ZC_MAX];
    exp_write_t   writes            [         $];

    // measured
    longint       start_cycle;
    longint       finish_cycle;
    longint       iter_end          [ITER_MAX+1];
    int           writes_seen;

    function new(int id, int case_id);
      this.id        = id;
      this.case_id   = case_id;
      this.bg        = case_bg[case_id];
      this.zc        = case_zc[case_id];
      this.rows      = (bg == 0) ? 46 : 42;
      this.et        = 0;
      this.min_iter  = 1;
      this.max_iter  = 4;
      this.cap       = 4;
      this.ofs_bank  = 0;
      this.skip      = 0;
      this.stop_at   = 0;
      this.arrival   = ST_DECODED;
      this.with_bank = 1'b1;
      this.expect_cw = 1'b0;
      this.exp_code  = ST_DECODED;
    endfunction
  endclass

  // ===========================================================================
  // Reference layered decoder
  // ===========================================================================
  // Written from the numeric formats and the decode timing rules: rows in
  // schedule order restricted to the active rows, edges in read order for
  // the minima and in write order for the expected APP writes.
  int app_ref[ NCOL_MAX][ZC_MAX];
  int c2v_ref[EDGES_BG1][ZC_MAX];

  function automatic int sat(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  task automatic run_reference(job_spec s);
    int set;
    int last_q;
    int k;
    bit ok;
    bit stop;
    bit et_stop;
    set    = lifting_set(s.zc);
    last_q = 0;
    for (int q = 0; q < BG_ROWS[s.bg]; q++) begin
      if (ROW_ORDER[s.bg][q] < s.rows) last_q = q;
    end
    for (int c = 0; c < NCOL_MAX; c++) begin
      for (int i = 0; i < ZC_MAX; i++) begin
        app_ref[c][i] = (c < BG_COLS[s.bg] && i < s.zc) ? channel(s.case_id, c, i) : 0;
      end
    end
    foreach (c2v_ref[e, i]) c2v_ref[e][i] = 0;
    s.writes.delete();

    k = 1;
    forever begin
      ok = 1'b1;
      for (int q = 0; q < BG_ROWS[s.bg]; q++) begin
        int row;
        int deg;
        int base;
        int col[DEG_MAX];
        int edge_id[DEG_MAX];
        int shift[DEG_MAX];
        int new_app[DEG_MAX][ZC_MAX];
        row = ROW_ORDER[s.bg][q];
        if (row >= s.rows) continue;
        deg  = ROW_DEG[s.bg][row];
        base = ROW_SLOT[s.bg][row];
        for (int p = 0; p < deg; p++) begin
          col[p]     = SLOT_COL[s.bg][base+p];
          edge_id[p] = SLOT_EDGE[s.bg][base+p];
          shift[p]   = EDGE_SHIFT[s.bg][set][edge_id[p]] % s.zc;
        end
        for (int i = 0; i < s.zc; i++) begin
          int rd[DEG_MAX];
          int v2c[DEG_MAX];
          bit neg[DEG_MAX];
          int min1;
          int min2;
          int idx;
          bit parity;
          bit written_parity;
          min1   = MAG_MAX;
          min2   = MAG_MAX;
          idx    = 0;
          parity = 1'b0;
          for (int p = 0; p < deg; p++) begin
            int mag;
            rd[p]  = app_ref[col[p]][(i+shift[p])%s.zc];
            v2c[p] = rd[p] - ((k == 1) ? 0 : c2v_ref[edge_id[p]][i]);
            mag    = (v2c[p] < 0) ? -v2c[p] : v2c[p];
            if (mag > MAG_MAX) mag = MAG_MAX;
            if (mag < min1) begin
              min2 = min1;
              min1 = mag;
              idx  = p;
            end else if (mag < min2) begin
              min2 = mag;
            end
            neg[p] = v2c[p] < 0;
            parity ^= neg[p];
          end
          written_parity = 1'b0;
          for (int p = 0; p < deg; p++) begin
            int m;
            int mag;
            int c2v;
            m   = (p == idx) ? min2 : min1;
            mag = m - offset_of(s.ofs_bank, s.bg, k, edge_id[p]);
            if (mag < 0) mag = 0;
            c2v = (parity ^ neg[p]) ? -mag : mag;
            new_app[p][i] = sat(v2c[p] + c2v, APP_MAX);
            c2v_ref[edge_id[p]][i] = c2v;
            written_parity ^= (new_app[p][i] < 0);
            if ((new_app[p][i] < 0) != (rd[p] < 0)) ok = 1'b0;
          end
          if (written_parity) ok = 1'b0;
        end
        for (int p = 0; p < deg; p++) begin
          for (int i = 0; i < s.zc; i++) begin
            app_ref[col[p]][(i+shift[p])%s.zc] = new_app[p][i];
          end
        end
        for (int w = 0; w < deg; w++) begin
          exp_write_t x;
          int p;
          p           = SLOT_WRITE_POS[s.bg][base+w];
          x.iter      = k;
          x.row       = row;
          x.col       = col[p];
          x.rot       = shift[p];
          x.iter_last = (q == last_q) && (w == deg - 1);
          for (int i = 0; i < ZC_MAX; i++) x.data[i] = app_ref[col[p]][i];
          s.writes.push_back(x);
        end
      end

      et_stop = (s.et != 0) && (k >= s.min_iter) && ok;
      stop    = (k >= s.cap) || et_stop || ((k < s.cap) && (s.stop_at == k));
      if (stop) begin
        s.exp_iters         = k;
        s.exp_early         = et_stop && (k < s.cap);
        s.exp_not_confirmed = !ok;
        break;
      end
      k++;
    end

    for (int c = 0; c < KB_MAX; c++) begin
      for (int i = 0; i < ZC_MAX; i++) begin
        s.exp_hd[c][i] = (c < KB[s.bg]) && (i < s.zc) && (app_ref[c][i] < 0);
      end
    end
  endtask

  // ===========================================================================
  // Job queues
  // ===========================================================================
  job_spec started_q      [$];
  job_spec out_q          [$];
  job_spec active;
  job_spec done_list      [$];

  // ===========================================================================
  // Deadline scheduler responder
  // ===========================================================================
  job_spec cap_job;
  int      cap_count;
  int      active_stop_at;
  longint  last_finish;
  longint  min_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_if.cap_valid <= 1'b0;
      cap_count        <= -1;
    end else begin
      cap_if.cap_valid <= 1'b0;
      if (cap_if.start) begin
        if (started_q.size() == 0) begin
          $error("decode start without an expected job at cycle %0d", cycle);
          errors++;
        end else begin
          cap_job = started_q.pop_front();
          cap_job.start_cycle = cycle;
          if (last_finish != 0 && cycle - last_finish < min_gap) min_gap = cycle - last_finish;
          run_reference(cap_job);
          active         = cap_job;
          active_stop_at = cap_job.stop_at;
          cap_count      = CAP_LATENCY - 2;
          cap_if.t_start <= TIME_W'(cycle);
        end
      end else if (cap_count > 0) begin
        cap_count <= cap_count - 1;
      end else if (cap_count == 0) begin
        cap_count        <= -1;
        cap_if.cap_valid <= 1'b1;
        cap_if.cap       <= ITER_W'(cap_job.cap);
        cap_if.skip      <= (cap_job.skip != 0);
      end
      if (cap_if.finish) begin
        active.finish_cycle = cycle;
        last_finish         = cycle;
      end
    end
  end

  // the finish time is the time value in the finish cycle
  assign cap_if.t_finish = TIME_W'(cycle);
  assign cap_if.late     = 1'b0;
  assign cap_if.proceed  = (active_stop_at != int'(cap_if.iter));

  // ===========================================================================
  // APP write comparison
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && mon_wr_valid) begin
      if (active == null || active.writes.size() == 0) begin
        $error("unexpected APP write of column %0d at cycle %0d", mon_wr_col, cycle);
        errors++;
      end else begin
        exp_write_t x;
        bit         bad;
        x = active.writes.pop_front();
        bad = (int'(mon_wr_col) != x.col) || (int'(mon_wr_row) != x.row)
              || (int'(mon_wr_iter) != x.iter) || (int'(mon_wr_rot) != x.rot);
        for (int lane = 0; lane < LANES; lane++) begin
          int expect_value;
          expect_value = (lane < active.zc) ? x.data[(lane+int'(mon_wr_rot))%active.zc] : 0;
          if (int'($signed(mon_wr_data[lane])) != expect_value) bad = 1'b1;
        end
        if (bad) begin
          if (errors < 10) begin
            $display(
                "job %0d: APP write mismatch at cycle %0d: seen iter %0d row %0d col %0d rot %0d, expected iter %0d row %0d col %0d rot %0d",
                active.id, cycle, mon_wr_iter, mon_wr_row, mon_wr_col, mon_wr_rot, x.iter, x.row,
                x.col, x.rot);
            for (int lane = 0; lane < active.zc; lane++) begin
              $display("  lane %0d: seen %0d expected %0d", lane, $signed(mon_wr_data[lane]),
                       x.data[(lane+int'(mon_wr_rot))%active.zc]);
            end
          end
          errors++;
        end
        if (x.iter_last) active.iter_end[x.iter] = cycle;
        active.writes_seen++;
      end
    end
  end

  // ===========================================================================
  // Hard-decision buffers
  // ===========================================================================
  logic [      1:0] hd_reserved;
  logic [LANES-1:0] hd_mem         [2][KB_MAX];
  logic             hd_release;
  logic             hd_release_buf;

  assign hd_if.free = rst_n ? ~hd_reserved : 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_reserved <= '0;
    end else begin
      if (hd_if.claim) begin
        if (hd_reserved[hd_if.claim_buf]) begin
          $error("claim of a reserved hard-decision buffer at cycle %0d", cycle);
          errors++;
        end
        hd_reserved[hd_if.claim_buf] <= 1'b1;
      end
      if (hd_release) hd_reserved[hd_release_buf] <= 1'b0;
      if (hd_if.valid) hd_mem[hd_if.buf_sel][hd_if.col] <= hd_if.bits;
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  int sum_p_reads;

  task automatic check_job(job_spec s, job_t job);
    int period;
    int expected_t;
    period = P_TABLE[s.bg][s.rows];
    if (job.desc.job_id != JOB_ID_W'(s.id)) begin
      $error("job %0d: out of order, job id %0d arrived", s.id, job.desc.job_id);
      errors++;
      return;
    end
    if (job.status.code != s.exp_code) begin
      $error("job %0d: status code %0d, expected %0d", s.id, job.status.code, s.exp_code);
      errors++;
    end
    if (s.exp_code != ST_DECODED) begin
      if (job.hd_valid) begin
        $error("job %0d: holds a hard-decision buffer without a decode", s.id);
        errors++;
      end
      $display("job %0d: %s, status %0d", s.id, case_name[s.case_id], job.status.code);
      return;
    end

    // iterations, flags and finish cycle
    expected_t = T_START + s.exp_iters * period + T_TAIL_TABLE[s.bg][s.rows];
    if (int'(job.iters) != s.exp_iters) begin
      $error("job %0d: %0d iterations, expected %0d", s.id, job.iters, s.exp_iters);
      errors++;
    end
    if (s.finish_cycle - s.start_cycle != expected_t) begin
      $error("job %0d: finish %0d cycles after start, expected T = %0d", s.id,
             s.finish_cycle - s.start_cycle, expected_t);
      errors++;
    end
    for (int k = 1; k <= s.exp_iters; k++) begin
      if (s.iter_end[k] - s.start_cycle != T_START + k * period + T_TAIL_TABLE[s.bg][s.rows] - 1)
      begin
        $error("job %0d: last write of iteration %0d at %0d, expected %0d", s.id, k,
               s.iter_end[k] - s.start_cycle,
               T_START + k * period + T_TAIL_TABLE[s.bg][s.rows] - 1);
        errors++;
      end
    end
    if (job.t_finish - job.t_start != TIME_W'(expected_t)) begin
      $error("job %0d: reported decode time %0d, expected %0d", s.id, job.t_finish - job.t_start,
             expected_t);
      errors++;
    end
    if (int'(job.iter_cap) != s.cap) begin
      $error("job %0d: iteration cap %0d, expected %0d", s.id, job.iter_cap, s.cap);
      errors++;
    end
    if (job.status.flags[FL_EARLY_TERM] != s.exp_early
        || job.status.flags[FL_NOT_CONFIRMED] != s.exp_not_confirmed
        || job.status.flags[FL_CAPPED] != (s.cap < s.max_iter)) begin
      $error("job %0d: flags %03x, expected early %0d not confirmed %0d capped %0d", s.id,
             job.status.flags, s.exp_early, s.exp_not_confirmed, s.cap < s.max_iter);
      errors++;
    end
    if (s.writes.size() != 0) begin
      $error("job %0d: %0d expected APP writes never seen", s.id, s.writes.size());
      errors++;
    end

    // hard decisions, un-rotated
    for (int c = 0; c < KB[s.bg]; c++) begin
      for (int i = 0; i < s.zc; i++) begin
        if (hd_mem[job.hd_buf][c][i] != s.exp_hd[c][i]) begin
          if (errors < 10) begin
            $display("job %0d: hard decision col %0d lane %0d is %0d, expected %0d", s.id, c, i,
                     hd_mem[job.hd_buf][c][i], s.exp_hd[c][i]);
          end
          errors++;
        end
        if (s.expect_cw && s.exp_hd[c][i] != case_cw[s.case_id][c*s.zc+i]) begin
          if (errors < 10) begin
            $display("job %0d: decoded bit col %0d lane %0d differs from the codeword", s.id, c, i);
          end
          errors++;
        end
      end
    end

    $display("job %0d: %s R %0d, %0d iterations (cap %0d), T = %0d cycles, flags %03x, %0d writes",
             s.id, case_name[s.case_id], s.rows, job.iters, job.iter_cap, expected_t,
             job.status.flags, s.writes_seen);
  endtask

  initial begin
    job_out.ready  = 1'b0;
    hd_release     = 1'b0;
    hd_release_buf = 1'b0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      hd_release    <= 1'b0;
      job_out.ready <= ($urandom_range(0, 3) != 0);
      if (job_out.valid && job_out.ready) begin
        job_spec s;
        job_t    job;
        job = job_out.job;
        if (out_q.size() == 0) begin
          $error("job out without an expected job at cycle %0d", cycle);
          errors++;
        end else begin
          s = out_q.pop_front();
          check_job(s, job);
          done_list.push_back(s);
          if (job.hd_valid) begin
            hd_release     <= 1'b1;
            hd_release_buf <= job.hd_buf;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Loaders
  // ===========================================================================
  task automatic load_offsets(input int bank, input bit ok, output longint grant_cycle);
    ofs_load.req      <= 1'b1;
    ofs_load.req_bank <= bank[0];
    do @(posedge clk); while (!ofs_load.grant);
    grant_cycle = cycle;
    ofs_load.req <= 1'b0;
    for (int w = 0; w < OFS_WORDS; w++) begin
      logic [OFS_WORD_W-1:0] word;
      for (int n = 0; n < OFS_PER_WORD; n++) word[n*OFS_W+:OFS_W] = staged[w*OFS_PER_WORD+n];
      ofs_load.wr_valid <= 1'b1;
      ofs_load.wr_addr  <= OFS_ADDR_W'(w);
      ofs_load.wr_data  <= word;
      @(posedge clk);
    end
    ofs_load.wr_valid <= 1'b0;
    ofs_load.done     <= 1'b1;
    ofs_load.ok       <= ok;
    image[bank] = staged;
    @(posedge clk);
    ofs_load.done <= 1'b0;
  endtask

  task automatic stage_table(input int max_offset);
    for (int n = 0; n < NIBBLES; n++) staged[n] = 4'($urandom_range(0, max_offset));
  endtask

  task automatic load_app(job_spec s);
    int bank;
    while (app_load.free == 2'b00) @(posedge clk);
    bank       = app_load.free[0] ? 0 : 1;
    s.app_bank = bank;
    app_load.claim      <= 1'b1;
    app_load.claim_bank <= bank[0];
    @(posedge clk);
    app_load.claim <= 1'b0;
    for (int c = 0; c < NCOL_MAX; c++) begin
      app_load.valid <= 1'b1;
      app_load.bank  <= bank[0];
      app_load.col   <= COL_W'(c);
      for (int lane = 0; lane < LANES; lane++) begin
        app_load.data[lane] <= (c < BG_COLS[s.bg] && lane < s.zc) ?
            app_t'(channel(s.case_id, c, lane)) : '0;
      end
      @(posedge clk);
    end
    app_load.valid <= 1'b0;
  endtask

  task automatic send_job(job_spec s);
    job_t job;
    if (s.with_bank) load_app(s);
    job                = '0;
    job.desc.job_id    = JOB_ID_W'(s.id);
    job.desc.bg        = s.bg[0];
    job.desc.zc        = ZC_W'(s.zc);
    job.desc.et_enable = (s.et != 0);
    job.desc.min_iter  = ITER_W'(s.min_iter);
    job.desc.max_iter  = ITER_W'(s.max_iter);
    job.desc.ofs_bank  = s.ofs_bank[0];
    job.zc_set         = SET_W'(lifting_set(s.zc));
    job.status.code    = s.arrival;
    job.app_bank       = s.app_bank[0];
    job.rows           = ROW_W'(s.rows);
    if (s.arrival == ST_DECODED && s.exp_code == ST_DECODED) started_q.push_back(s);
    if (s.arrival == ST_DECODED && s.skip != 0) started_q.push_back(s);
    out_q.push_back(s);
    job_in.valid <= 1'b1;
    job_in.job   <= job;
    do @(posedge clk); while (!job_in.ready);
    job_in.valid <= 1'b0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  job_spec jobs[$];
  longint swap_grant;
  longint dummy_grant;

  function automatic job_spec new_job(input int case_id);
    job_spec s;
    s = new(jobs.size(), case_id);
    jobs.push_back(s);
    return s;
  endfunction

  initial begin
    job_spec s;
    job_spec swap_job;

    errors              = 0;
    cycle               = 0;
    rst_n               = 1'b0;
    job_in.valid        = 1'b0;
    job_in.job          = '0;
    app_load.claim      = 1'b0;
    app_load.claim_bank = 1'b0;
    app_load.valid      = 1'b0;
    app_load.bank       = 1'b0;
    app_load.col        = '0;
    app_load.data       = '0;
    ofs_load.req        = 1'b0;
    ofs_load.req_bank   = 1'b0;
    ofs_load.wr_valid   = 1'b0;
    ofs_load.wr_addr    = '0;
    ofs_load.wr_data    = '0;
    ofs_load.done       = 1'b0;
    ofs_load.ok         = 1'b0;
    cap_if.cap          = '0;
    cap_if.skip         = 1'b0;
    cap_if.t_start      = '0;
    active              = null;
    active_stop_at      = 0;
    last_finish         = 0;
    min_gap             = WATCHDOG;
    swap_grant          = 0;

    for (int id = 0; id < CASES; id++) begin
      int length;
      length = BG_COLS[case_bg[id]] * case_zc[id];
      $readmemh({CASE_DIR, case_name[id], ".ch.hex"}, file_ch, 0, length - 1);
      $readmemh({CASE_DIR, case_name[id], ".cw.hex"}, file_cw, 0, length - 1);
      for (int n = 0; n < length; n++) begin
        case_ch[id][n] = file_ch[n];
        case_cw[id][n] = file_cw[n];
      end
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // zero table in bank 0, random table in bank 1
    stage_table(0);
    load_offsets(0, 1'b1, dummy_grant);
    stage_table(3);
    load_offsets(1, 1'b1, dummy_grant);

    // low noise, early termination
    s = new_job(0);
    s.et = 1;
    s.max_iter = 10;
    s.cap = 10;
    s.expect_cw = 1'b1;
    send_job(s);

    // random table, fixed iterations
    s = new_job(1);
    s.ofs_bank = 1;
    s.max_iter = 4;
    s.cap = 4;
    send_job(s);

    // full BG1 at the largest lifting size, for the period
    s = new_job(2);
    s.max_iter = 3;
    s.cap = 3;
    s.expect_cw = 1'b1;
    send_job(s);

    s = new_job(3);
    s.rows = 20;
    s.et = 1;
    s.min_iter = 2;
    s.max_iter = 10;
    s.cap = 10;
    s.ofs_bank = 1;
    send_job(s);

    s = new_job(4);
    s.rows = 4;
    s.et = 1;
    s.max_iter = 6;
    s.cap = 6;
    s.expect_cw = 1'b1;
    send_job(s);

    // high noise, capped below the maximum
    s = new_job(5);
    s.et = 1;
    s.max_iter = 8;
    s.cap = 5;
    send_job(s);

    // smallest lifting size
    s = new_job(6);
    s.et = 1;
    s.max_iter = 30;
    s.cap = 30;
    s.ofs_bank = 1;
    send_job(s);

    // deadline skip at start
    s = new_job(0);
    s.skip = 1;
    s.exp_code = ST_DEADLINE;
    send_job(s);

    // boundary check stops after iteration 2
    s = new_job(3);
    s.max_iter = 6;
    s.cap = 6;
    s.stop_at = 2;
    send_job(s);

    // jobs passed through without a decode
    s = new_job(1);
    s.arrival = ST_NO_DATA;
    s.exp_code = ST_NO_DATA;
    s.with_bank = 1'b0;
    send_job(s);
    s = new_job(1);
    s.arrival = ST_DEADLINE;
    s.exp_code = ST_DEADLINE;
    send_job(s);

    // offset bank swap requested while a decode holds the bank
    swap_job = new_job(2);
    swap_job.rows = 30;
    swap_job.max_iter = 4;
    swap_job.cap = 4;
    send_job(swap_job);
    while (swap_job.start_cycle == 0) @(posedge clk);
    stage_table(7);
    fork
      load_offsets(0, 1'b1, swap_grant);
    join_none
    s = new_job(1);
    s.rows = 10;
    s.max_iter = 3;
    s.cap = 3;
    send_job(s);

    // invalid bank
    while (swap_grant == 0) @(posedge clk);
    @(posedge clk);
    while (ofs_load.req || u_dut.u_ofs_banks.bank_loading != 2'b00) @(posedge clk);
    stage_table(3);
    load_offsets(1, 1'b0, dummy_grant);
    s = new_job(0);
    s.ofs_bank = 1;
    s.exp_code = ST_BANK_INVALID;
    send_job(s);

    // more than 20 iterations reuse the last table iteration
    s = new_job(0);
    s.max_iter = 25;
    s.cap = 25;
    send_job(s);

    // drain
    while (done_list.size() < jobs.size() && cycle < WATCHDOG) @(posedge clk);
    repeat (4) @(posedge clk);

    if (swap_grant <= swap_job.finish_cycle) begin
      $error("offset bank granted at %0d, before the decode holding it ended at %0d", swap_grant,
             swap_job.finish_cycle);
      errors++;
    end
    if (app_load.free != 2'b11 || hd_reserved != 2'b00) begin
      $error("resources held after the last job: APP free %b, hard decisions reserved %b",
             app_load.free, hd_reserved);
      errors++;
    end

    report_period();
    $display("smallest gap from a decode finish to the next decode start: %0d cycles", min_gap);
    if (errors == 0 && done_list.size() == jobs.size()) $display("TEST PASSED");
    else
      $display(
          "TEST FAILED: %0d errors, %0d of %0d jobs done", errors, done_list.size(), jobs.size()
      );
    $finish;
  end

  // ===========================================================================
  // Period measurement
  // ===========================================================================
  // The iteration period is read from the spacing of the last writes of the
  // full BG1 job, and the read span from its second iteration's read issues.
  longint read_first[ITER_MAX+1];
  longint read_last [ITER_MAX+1];

  always @(posedge clk) begin
    if (rst_n && u_dut.u_sched.issue && active != null && active.id == 2) begin
      if (read_first[u_dut.u_sched.head.iter] == 0) read_first[u_dut.u_sched.head.iter] = cycle;
      read_last[u_dut.u_sched.head.iter] = cycle;
    end
  end

  task automatic report_period();
    job_spec s;
    s = jobs[2];
    $display(
        "P(BG1, 46): measured %0d cycles (last-write spacing), iteration 2 reads span %0d cycles for %0d edges, target %0d",
        s.iter_end[2] - s.iter_end[1], read_last[2] - read_first[2] + 1, EDGES_BG1, P_TARGET);
    if (s.iter_end[2] - s.iter_end[1] > P_TARGET) begin
      $error("P(BG1, 46) above the target");
      errors++;
    end
  endtask

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
