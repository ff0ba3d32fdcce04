// =============================================================================
// tb_dec_core.sv : decoder core against a layered reference model
// =============================================================================
`timescale 1ns / 1ps

// Cases run in sequence, or one alone with +case=NAME or the CASE parameter.
module tb_dec_core #(
    parameter string CASE = "all"
);
  import sk_pkg::*;
  import sk_sched_pkg::*;

  localparam int WATCHDOG = 600000;
  localparam int CASES = 7;
  localparam int CASE_LEN = NCOL_MAX * ZC_MAX;
  localparam int ENTRIES = COEF_WORDS * COEF_PER_WORD;
  localparam int P_TARGET = 363;
  localparam string CASE_DIR = "dv/tests/cases/dec_core/";
  localparam logic [TIME_W-1:0] NO_DEADLINE = '1;
  localparam logic [TIME_W-1:0] FAR_DEADLINE = 64'h0000_0010_0000_0000;

  // Placed channel of the all-zero codeword: every value strong, or every
  // lane of one column weak and of the wrong sign
  localparam int NO_WEAK_COL = -2;
  localparam int ALL_STRONG = -1;
  localparam int STRONG_LLR = 16;
  localparam int WEAK_LLR = -2;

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
  sk_job_if job_in ();
  sk_job_if job_out ();
  sk_app_load_if app_load ();
  sk_ofs_load_if ofs_load ();
  sk_cap_if cap_if ();
  sk_hd_if hd_if ();

  logic                              pair_disable;
  logic                              decode_busy;
  sides_t                            mon_wr_valid;
  logic   [ SIDES-1:0][JOB_ID_W-1:0] mon_wr_job;
  logic   [ COL_W-1:0]               mon_wr_col;
  logic   [  ZC_W-1:0]               mon_wr_rot;
  logic   [ ROW_W-1:0]               mon_wr_row;
  logic   [ITER_W-1:0]               mon_wr_iter;
  app_t   [ LANES-1:0]               mon_wr_data;

  sk_dec_core u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_in),
      .job_out     (job_out),
      .app_load    (app_load),
      .ofs_load    (ofs_load),
      .cap_link    (cap_if),
      .hd          (hd_if),
      .pair_disable(pair_disable),
      .decode_busy (decode_busy),
      .mon_wr_valid(mon_wr_valid),
      .mon_wr_job  (mon_wr_job),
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

  // a job may take the case's channel values negated, so that the two jobs
  // of a pair hold different data
  function automatic int job_channel(input int id, input bit negate, input int col, input int lane);
    return negate ? -channel(id, col, lane) : channel(id, col, lane);
  endfunction

  function automatic int decode_time(input int bg, input int rows, input int iters);
    return T_START + iters * int'(P_TABLE[bg][rows]) + int'(T_TAIL_TABLE[bg][rows]);
  endfunction

  // ===========================================================================
  // Offset bank images
  // ===========================================================================
  // One byte an entry: offset in bits 3:0, weight code in bits 7:4. A format-0
  // image reaches the banks with every weight code 0.
  logic [7:0] image         [      2] [ENTRIES];
  logic [7:0] staged        [ENTRIES];
  bit         staged_format;
  bit         expect_format [      2];

  function automatic int graph_base(input int bg);
    return (bg == 0) ? 0 : OFS_BG2_BASE;
  endfunction

  function automatic int entry_index(input int bg, input int iter, input int edge_id);
    int it;
    it = (iter > OFS_ITERS) ? OFS_ITERS : iter;
    return graph_base(bg) + (it - 1) * ((bg == 0) ? EDGES_BG1 : EDGES_BG2) + edge_id;
  endfunction

  function automatic int entry_of(input int bank, input int bg, input int iter, input int edge_id);
    return int'(image[bank][entry_index(bg, iter, edge_id)]);
  endfunction

  // C2V magnitude of minimum m under entry x: the weight is (code XOR 8)
  // eighths, rounded half up, then the offset is taken off and the result
  // clamped to 0 to 31
  function automatic int weighted_mag(input int m, input int x);
    int weight;
    int offset;
    int scaled;
    weight = (x / 16) ^ 8;
    offset = x % 16;
    scaled = (weight * m + 4) / 8;
    if (scaled - offset < 0) return 0;
    if (scaled - offset > MAG_MAX) return MAG_MAX;
    return scaled - offset;
  endfunction

  // ===========================================================================
  // Job specifications and expected writes
  // ===========================================================================
  typedef struct {
    int iter;
    int row;
    int col;
    int rot;
    int cycle;
    bit iter_last;
    int data[ZC_MAX];
  } exp_write_t;

  // Replay of the pipeline rules: what held each read, and the reads of the
  // iteration after the last one that issue before its last write
  typedef struct {
    int busy_release;
    int port_wait;
    int start_missed;
    int spec_reads;
    bit spec_first_row;
  } replay_stats_t;

  class job_spec;
    int                         id;
    int                         case_id;
    int                         bg;
    int                         zc;
    int                         rows;
    int                         et;
    int                         et_layer;
    int                         min_iter;
    int                         max_iter;
    int                         cap;
    int                         ofs_bank;
    int                         skip;
    int                         stop_at;
    int                         time_stop;
    logic          [TIME_W-1:0] deadline;
    status_code_e               arrival;
    int                         in_flags;
    bit                         stored;
    bit                         with_bank;
    bit                         expect_cw;
    bit                         negate;
    int                         weak_col;
    sides_t                     sides;
    bank_index_t                bank_index;
    bit                         exp_paired;
    job_spec                    partner;
    int                         seq;
    longint                     in_cycle;

    // expected results
    int                         exp_iters;
    int                         exp_stop_pos;
    int                         exp_finish;
    int                         exp_min_row_stop;
    bit                         exp_early;
    bit                         exp_not_confirmed;
    bit                         exp_late;
    logic          [TIME_W-1:0] exp_t_finish;
    bit                         ok_iter              [ITER_MAX+1];
    status_code_e               exp_code;
    bit                         exp_hd               [    KB_MAX] [ZC_MAX];
    exp_write_t                 writes               [         $];
    replay_stats_t              stats;
    int                         late_release_diff;
    int                         same_cycle_diff;
    int                         overlap_without_rule;

    // measured
    longint                     start_cycle;
    longint                     finish_cycle;
    longint                     end_cycle;
    longint                     offer_cycle;
    longint                     handoff_cycle;
    logic          [TIME_W-1:0] t_start_value;
    logic          [TIME_W-1:0] t_finish_value;
    bit                         time_loaded;
    bit                         boundary_seen        [ITER_MAX+1];
    longint                     iter_end             [ITER_MAX+1];
    int                         writes_seen;
    int                         late_writes;

    // Trace slot writes: the iteration's running word after every row run,
    // with the cycle of the row's last APP write from decode start, and the
    // words of the whole trace
    int                         slot_index           [         $];
    logic          [      31:0] slot_word            [         $];
    int                         slot_last            [         $];
    int                         slot_cycle           [         $];
    logic          [      31:0] exp_trace            [  ITER_MAX];
    int                         slot_writes;
    int                         slot_buf;
    longint                     last_slot_cycle;
    longint                     done_cycle;

    function new(int id, int case_id);
      this.id           = id;
      this.case_id      = case_id;
      this.bg           = case_bg[case_id];
      this.zc           = case_zc[case_id];
      this.rows         = (bg == 0) ? 46 : 42;
      this.et           = 0;
      this.et_layer     = 0;
      this.min_iter     = 1;
      this.max_iter     = 4;
      this.cap          = 4;
      this.ofs_bank     = 0;
      this.skip         = 0;
      this.stop_at      = 0;
      this.time_stop    = 0;
      this.deadline     = NO_DEADLINE;
      this.arrival      = ST_DECODED;
      this.in_flags     = 0;
      this.stored       = 1'b0;
      this.with_bank    = 1'b1;
      this.expect_cw    = 1'b0;
      this.negate       = 1'b0;
      this.weak_col     = NO_WEAK_COL;
      this.sides        = SIDES_NONE;
      this.bank_index   = '0;
      this.exp_paired   = 1'b0;
      this.partner      = null;
      this.seq          = -1;
      this.in_cycle     = 0;
      this.exp_code     = ST_DECODED;
      this.exp_late     = 1'b0;
      this.exp_t_finish = '0;
      this.slot_writes  = 0;
      this.slot_buf     = -1;
      this.done_cycle   = 0;
    endfunction
  endclass

  // A job reads its case's channel values, or a placed channel when weak_col
  // is set. A placed job takes the zero offset table, so the row at the first
  // position holding the weak column flips it and is the only row not clean:
  // the counter reaches R on that position of the next iteration.
  function automatic int spec_channel(job_spec s, input int col, input int lane);
    if (s.weak_col == NO_WEAK_COL) return job_channel(s.case_id, s.negate, col, lane);
    return (col == s.weak_col) ? WEAK_LLR : STRONG_LLR;
  endfunction

  // base-graph row at schedule position b of the active schedule
  function automatic int row_at(input int bg, input int rows, input int position);
    int b;
    b = 0;
    for (int q = 0; q < BG_ROWS[bg]; q++) begin
      int row;
      row = ROW_ORDER[bg][q];
      if (row >= rows) continue;
      if (b == position) return row;
      b++;
    end
    return -1;
  endfunction

  // a column of the row at position b that no earlier position reads, or -1
  function automatic int fresh_column(input int bg, input int rows, input int position);
    bit seen[NCOL_MAX];
    foreach (seen[c]) seen[c] = 1'b0;
    for (int b = 0; b < position; b++) begin
      int row;
      row = row_at(bg, rows, b);
      for (int p = 0; p < ROW_DEG[bg][row]; p++) seen[SLOT_COL[bg][ROW_SLOT[bg][row]+p]] = 1'b1;
    end
    begin
      int row;
      row = row_at(bg, rows, position);
      for (int p = 0; p < ROW_DEG[bg][row]; p++) begin
        if (!seen[SLOT_COL[bg][ROW_SLOT[bg][row]+p]]) return SLOT_COL[bg][ROW_SLOT[bg][row]+p];
      end
    end
    return -1;
  endfunction

  // The row after position b writes its first edge right after the last
  // write of b, so a request masked one cycle late would land.
  function automatic bit writes_adjacent(input int bg, input int rows, input int position);
    int next_row;
    next_row = row_at(bg, rows, position + 1);
    return int'(W_LAST[bg][rows][position+1]) - int'(ROW_DEG[bg][next_row]) + 1
        == int'(W_LAST[bg][rows][position]) + 1;
  endfunction

  // ===========================================================================
  // Pipeline replay
  // ===========================================================================
  // Plays the pipeline rules of the decode timing document cycle by cycle:
  // reads in schedule order from each iteration start, a busy column held
  // until release_delay cycles after its write, and a row's last read held for the
  // write window of the row before when port_rule is set. release_delay = 1 and
  // port_rule = 1 are the rules; other values give the timeline of a faulty
  // pipeline, to show that a case tells the two apart.
  localparam int CAUSE_ORDER = 0;
  localparam int CAUSE_START = 1;
  localparam int CAUSE_BUSY = 2;
  localparam int CAUSE_PORT = 3;

  function automatic void replay_pipeline(input int bg, input int rows, input int iters,
                                          input int release_delay, input bit port_rule,
                                          output int write_cycle[$], output replay_stats_t stats);
    int clear[NCOL_MAX];
    int t;
    int prev_last;
    int prev_deg;
    int period;
    int last_write;
    period     = P_TABLE[bg][rows];
    last_write = decode_time(bg, rows, iters) - 1;
    foreach (clear[c]) clear[c] = -1;
    t         = -1;
    prev_last = 0;
    prev_deg  = 0;
    stats     = '{default: 0};
    write_cycle.delete();

    for (int k = 1; k <= iters + 1; k++) begin
      bit first;
      int start;
      first = 1'b1;
      start = T_START + (k - 1) * period;
      for (int q = 0; q < BG_ROWS[bg]; q++) begin
        int row;
        int deg;
        int base;
        row = ROW_ORDER[bg][q];
        if (row >= rows) continue;
        deg  = ROW_DEG[bg][row];
        base = ROW_SLOT[bg][row];

        // reads
        for (int p = 0; p < deg; p++) begin
          int col;
          int at;
          int cause;
          col   = SLOT_COL[bg][base+p];
          at    = t + 1;
          cause = CAUSE_ORDER;
          if (first && p == 0 && at < start) begin
            at    = start;
            cause = CAUSE_START;
          end
          if (clear[col] >= 0 && clear[col] + release_delay > at) begin
            at    = clear[col] + release_delay;
            cause = CAUSE_BUSY;
          end
          if (port_rule && p == deg - 1 && prev_deg > 0 && prev_last + prev_deg > at) begin
            at    = prev_last + prev_deg;
            cause = CAUSE_PORT;
          end
          if (first && p == 0 && at != start && k <= iters) stats.start_missed++;
          t = at;
          if (k <= iters) begin
            if (cause == CAUSE_BUSY) stats.busy_release++;
            if (cause == CAUSE_PORT && deg < prev_deg) stats.port_wait++;
          end else if (t < last_write) begin
            stats.spec_reads++;
            if (first && p == deg - 1) stats.spec_first_row = 1'b1;
          end
        end

        // writes in write order
        for (int i = 0; i < deg; i++) begin
          int col;
          col        = SLOT_COL[bg][base+SLOT_WRITE_POS[bg][base+i]];
          clear[col] = t + WRITE_DELAY + i;
          if (k <= iters) write_cycle.push_back(t + WRITE_DELAY + i);
        end
        prev_last = t;
        prev_deg  = deg;
        first     = 1'b0;
      end
    end
  endfunction

  function automatic int count_differences(input int a[$], input int b[$]);
    int n;
    n = 0;
    foreach (a[i]) if (i >= b.size() || a[i] != b[i]) n++;
    return n;
  endfunction

  function automatic int count_overlaps(input int cycles[$]);
    int seen[int];
    int n;
    n = 0;
    foreach (cycles[i]) begin
      if (seen.exists(cycles[i])) n++;
      seen[cycles[i]] = 1;
    end
    return n;
  endfunction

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
    int            set;
    int            last_q;
    int            k;
    bit            ok;
    bit            stop;
    bit            et_stop;
    bit            layer_on;
    bit            layer_stop;
    bit            row_stop;
    int            clean;
    int            position;
    int            cycles       [$];
    int            faulty       [$];
    replay_stats_t faulty_stats;
    int            run_unsat;
    int            run_flips;
    set    = lifting_set(s.zc);
    last_q = 0;
    for (int q = 0; q < BG_ROWS[s.bg]; q++) begin
      if (ROW_ORDER[s.bg][q] < s.rows) last_q = q;
    end
    for (int c = 0; c < NCOL_MAX; c++) begin
      for (int i = 0; i < ZC_MAX; i++) begin
        app_ref[c][i] = (c < BG_COLS[s.bg] && i < s.zc) ? spec_channel(s, c, i) : 0;
      end
    end
    foreach (c2v_ref[e, i]) c2v_ref[e][i] = 0;
    foreach (s.ok_iter[i]) s.ok_iter[i] = 1'b0;
    s.writes.delete();
    s.slot_index.delete();
    s.slot_word.delete();
    s.slot_last.delete();
    s.slot_cycle.delete();
    foreach (s.exp_trace[i]) s.exp_trace[i] = '0;

    // Layer-level test: consecutive clean rows in schedule order, across
    // iteration boundaries, saturating at R.
    layer_on = (s.et != 0) && (s.et_layer != 0);
    clean = 0;
    row_stop = 1'b0;
    s.exp_min_row_stop = 0;

    k = 1;
    forever begin
      ok = 1'b1;
      position = 0;
      run_unsat = 0;
      run_flips = 0;
      for (int q = 0; q < BG_ROWS[s.bg]; q++) begin
        int row;
        int deg;
        int base;
        int col[DEG_MAX];
        int edge_id[DEG_MAX];
        int shift[DEG_MAX];
        int new_app[DEG_MAX][ZC_MAX];
        bit row_ok;
        int row_unsat;
        int row_flips;
        row = ROW_ORDER[s.bg][q];
        if (row >= s.rows) continue;
        deg  = ROW_DEG[s.bg][row];
        base = ROW_SLOT[s.bg][row];
        for (int p = 0; p < deg; p++) begin
          col[p]     = SLOT_COL[s.bg][base+p];
          edge_id[p] = SLOT_EDGE[s.bg][base+p];
          shift[p]   = EDGE_SHIFT[s.bg][set][edge_id[p]] % s.zc;
        end
        row_ok = 1'b1;
        row_unsat = 0;
        row_flips = 0;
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
            m = (p == idx) ? min2 : min1;
            mag = weighted_mag(m, entry_of(s.ofs_bank, s.bg, k, edge_id[p]));
            c2v = (parity ^ neg[p]) ? -mag : mag;
            new_app[p][i] = sat(v2c[p] + c2v, APP_MAX);
            c2v_ref[edge_id[p]][i] = c2v;
            written_parity ^= (new_app[p][i] < 0);
            if ((new_app[p][i] < 0) != (rd[p] < 0)) begin
              row_ok = 1'b0;
              row_flips++;
            end
          end
          if (written_parity) begin
            row_ok = 1'b0;
            row_unsat++;
          end
        end
        if (!row_ok) ok = 1'b0;
        clean = row_ok ? ((clean < s.rows) ? clean + 1 : s.rows) : 0;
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
          x.cycle     = 0;
          x.iter_last = (q == last_q) && (w == deg - 1);
          for (int i = 0; i < ZC_MAX; i++) x.data[i] = app_ref[col[p]][i];
          s.writes.push_back(x);
        end

        // the row's slot write
        run_unsat += row_unsat;
        run_flips += row_flips;
        s.exp_trace[k-1] = {TRACE_FLIPS_W'(run_flips), TRACE_UNSAT_W'(run_unsat)};
        s.slot_index.push_back(k - 1);
        s.slot_word.push_back(s.exp_trace[k-1]);
        s.slot_last.push_back(s.writes.size() - 1);

        // a stop inside the iteration; the last position is the boundary's
        if (layer_on && clean == s.rows && position < s.rows - 1 && k > s.min_iter) begin
          row_stop = 1'b1;
          s.exp_stop_pos = position;
          break;
        end
        if (layer_on && clean == s.rows && k == s.min_iter && position < s.rows - 1)
          s.exp_min_row_stop++;
        position++;
      end

      if (row_stop) begin
        s.ok_iter[k]        = ok;
        s.exp_iters         = k;
        s.exp_early         = 1'b1;
        s.exp_not_confirmed = 1'b0;
        break;
      end

      s.ok_iter[k] = ok;
      layer_stop = layer_on && (k >= s.min_iter) && (clean == s.rows);
      et_stop = layer_on ? layer_stop : (s.et != 0) && (k >= s.min_iter) && ok;
      stop = (k >= s.cap) || et_stop || ((k < s.cap) && (s.stop_at == k || s.time_stop == k));
      if (stop) begin
        s.exp_iters         = k;
        s.exp_stop_pos      = s.rows - 1;
        s.exp_early         = et_stop && (k < s.cap);
        s.exp_not_confirmed = layer_on ? (clean < s.rows) : !ok;
        break;
      end
      k++;
    end

    for (int c = 0; c < KB_MAX; c++) begin
      for (int i = 0; i < ZC_MAX; i++) begin
        s.exp_hd[c][i] = (c < KB[s.bg]) && (i < s.zc) && (app_ref[c][i] < 0);
      end
    end

    // write cycles from the pipeline rules
    // A stop inside iteration k keeps the writes up to the stop row, and the
    // decode finishes in the cycle after the last of them.
    replay_pipeline(s.bg, s.rows, s.exp_iters, 1, 1'b1, cycles, s.stats);
    if (row_stop) begin
      while (cycles.size() > s.writes.size()) void'(cycles.pop_back());
    end
    s.exp_finish = (cycles.size() > 0) ? cycles[cycles.size()-1] + 1 : 0;
    if (cycles.size() != s.writes.size() || s.stats.start_missed != 0
        || (!row_stop && cycles[cycles.size()-1] != decode_time(
            s.bg, s.rows, s.exp_iters
        ) - 1)) begin
      $error("job %0d: pipeline replay of BG%0d R %0d misses an iteration start or T", s.id,
             s.bg + 1, s.rows);
      errors++;
    end
    foreach (s.writes[n]) if (n < cycles.size()) s.writes[n].cycle = cycles[n];
    foreach (s.slot_last[n]) s.slot_cycle.push_back((s.slot_last[n] < cycles.size()) ? cycles[s.slot_last[n]] : -1);

    // the same schedule with a faulty scoreboard or write port
    replay_pipeline(s.bg, s.rows, s.exp_iters, 2, 1'b1, faulty, faulty_stats);
    s.late_release_diff = count_differences(cycles, faulty);
    replay_pipeline(s.bg, s.rows, s.exp_iters, 0, 1'b1, faulty, faulty_stats);
    s.same_cycle_diff = count_differences(cycles, faulty);
    replay_pipeline(s.bg, s.rows, s.exp_iters, 1, 1'b0, faulty, faulty_stats);
    s.overlap_without_rule = count_overlaps(faulty);
  endtask

  // ===========================================================================
  // Job queues
  // ===========================================================================
  job_spec                 started_q       [        $];
  job_spec                 out_q           [        $];
  job_spec                 active          [JOB_SLOTS];
  job_spec                 done_list       [        $];
  job_spec                 sent            [        $];
  job_spec                 jobs            [        $];

  // ===========================================================================
  // Trace slot writes
  // ===========================================================================
  // Every row whose writes took effect writes its iteration's running word
  // into the job's slot TRACE_LATENCY - 1 cycles after the row's last APP
  // write, so the word is readable TRACE_LATENCY cycles after it. trace_done
  // comes once per decoded job, no earlier than its last slot write and no
  // later than its finish + TRACE_LATENCY - 1. A full job and a lower half job
  // use the lower slot, an upper half job the upper one.
  logic    [TRACE_WORD_W-1:0] slot_mem     [2][SIDES][TRACE_WORDS];
  job_spec                    trace_open   [$];
  bit                         trace_check;
  int                         trace_reports;
  bit                         trace_unknown_seen;

  function automatic int slot_side(job_spec s);
    return (s.sides == SIDES_UPPER) ? SIDE_UPPER : SIDE_LOWER;
  endfunction

  function automatic string word_text(input logic [TRACE_WORD_W-1:0] word);
    trace_word_t fields;
    fields = word;
    return $sformatf("%h (unsat %0d flips %0d)", word, fields.unsat, fields.flips);
  endfunction

  function automatic void trace_error(input string text);
    if (trace_reports < 10) $display("trace: %s", text);
    trace_reports++;
    errors++;
  endfunction

  function automatic void slot_write(input int side);
    job_spec                 s;
    int                      index;
    logic [TRACE_WORD_W-1:0] word;
    logic [TRACE_WORD_W-1:0] seen;
    longint                  at;
    s = null;
    foreach (trace_open[n]) begin
      if (slot_side(trace_open[n]) == side && trace_open[n].slot_index.size() > 0) begin
        s = trace_open[n];
        break;
      end
    end
    seen = hd_if.trace_word[side];
    if (s == null) begin
      trace_error($sformatf("slot write of side %0d, buffer %0d, index %0d, word %s at cycle %0d matches no decode",
                            side, hd_if.trace_buf, hd_if.trace_index, word_text(seen), cycle));
      return;
    end
    index = s.slot_index.pop_front();
    word  = s.slot_word.pop_front();
    at    = s.start_cycle + s.slot_cycle.pop_front() + TRACE_LATENCY - 1;
    if (int'(hd_if.trace_index) != index || seen !== word) begin
      trace_error($sformatf("job %0d: slot write %0d of side %0d at cycle %0d: index %0d word %s, expected index %0d word %s",
                            s.id, s.slot_writes, side, cycle, hd_if.trace_index, word_text(seen),
                            index, word_text(word)));
    end
    if (cycle != at) begin
      trace_error($sformatf("job %0d: slot write %0d (index %0d) at cycle %0d, t_s + %0d, expected t_s + %0d (last APP write of the row + TRACE_LATENCY - 1)",
                            s.id, s.slot_writes, index, cycle, cycle - s.start_cycle,
                            at - s.start_cycle));
    end
    if (s.slot_buf < 0) s.slot_buf = int'(hd_if.trace_buf);
    else if (s.slot_buf != int'(hd_if.trace_buf))
      trace_error($sformatf("job %0d: slot write %0d to buffer %0d, earlier writes to buffer %0d",
                            s.id, s.slot_writes, hd_if.trace_buf, s.slot_buf));
    slot_mem[hd_if.trace_buf][side][hd_if.trace_index] = seen;
    s.slot_writes++;
    s.last_slot_cycle = cycle;
  endfunction

  function automatic void slot_done(input int side);
    job_spec s;
    int      at;
    s  = null;
    at = -1;
    foreach (trace_open[n]) begin
      if (slot_side(trace_open[n]) == side && trace_open[n].skip == 0) begin
        s  = trace_open[n];
        at = n;
        break;
      end
    end
    if (s == null) begin
      trace_error($sformatf("trace_done of side %0d, buffer %0d at cycle %0d matches no decode",
                            side, hd_if.trace_buf, cycle));
      return;
    end
    trace_open.delete(at);
    s.done_cycle = cycle;
    if (s.slot_index.size() != 0 || s.slot_writes == 0)
      trace_error($sformatf("job %0d: trace_done at cycle %0d after %0d slot writes, %0d still expected",
                            s.id, cycle, s.slot_writes, s.slot_index.size()));
    else if (cycle < s.last_slot_cycle || s.finish_cycle == 0
             || cycle > s.finish_cycle + TRACE_LATENCY - 1)
      trace_error($sformatf("job %0d: trace_done at cycle %0d, last slot write %0d, finish %0d",
                            s.id, cycle, s.last_slot_cycle, s.finish_cycle));
    if (s.slot_buf >= 0 && int'(hd_if.trace_buf) != s.slot_buf)
      trace_error($sformatf("job %0d: trace_done for buffer %0d, slot writes to buffer %0d", s.id,
                            hd_if.trace_buf, s.slot_buf));
  endfunction

  always @(posedge clk) begin
    if (rst_n && trace_check) begin
      if (($isunknown(hd_if.trace_valid) || $isunknown(hd_if.trace_done)) && !trace_unknown_seen) begin
        trace_error($sformatf("trace_valid or trace_done unknown at cycle %0d", cycle));
        trace_unknown_seen = 1'b1;
      end
      for (int side = 0; side < SIDES; side++) if (hd_if.trace_valid[side] === 1'b1) slot_write(side);
      for (int side = 0; side < SIDES; side++) if (hd_if.trace_done[side] === 1'b1) slot_done(side);
    end
  end

  // ===========================================================================
  // Decode busy
  // ===========================================================================
  // decode_busy runs five cycles behind a decode start that decodes, from
  // t_s + 5 to t_f + 4 of its later finish t_f, because the caps that tell a
  // skip arrive CAP_LATENCY cycles after the start. Every start adds its T.
  // Runs of busy cycles are kept as [first, last + 1) and compared with the
  // windows of the decode starts at the end.
  localparam int BUSY_DELAY = 5;

  longint busy_rise;
  longint busy_runs_from[$];
  longint busy_runs_to  [$];
  bit     busy_unknown_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_rise <= -1;
    end else begin
      if ($isunknown(decode_busy) && !busy_unknown_seen) begin
        $error("decode_busy unknown at cycle %0d", cycle);
        errors++;
        busy_unknown_seen = 1'b1;
      end
      if (decode_busy === 1'b1 && busy_rise < 0) busy_rise <= cycle;
      if (decode_busy !== 1'b1 && busy_rise >= 0) begin
        busy_runs_from.push_back(busy_rise);
        busy_runs_to.push_back(cycle);
        busy_rise <= -1;
      end
    end
  end

  // Windows of the decode starts, joined where one ends as the next begins
  task automatic check_busy();
    longint ends[longint];
    longint from[$];
    longint to[$];
    longint total;
    foreach (jobs[n]) begin
      job_spec s;
      s = jobs[n];
      if (s.start_cycle == 0 || s.skip != 0 || s.finish_cycle == 0) continue;
      if (!ends.exists(s.start_cycle + BUSY_DELAY)
          || ends[s.start_cycle+BUSY_DELAY] < s.finish_cycle + BUSY_DELAY)
        ends[s.start_cycle+BUSY_DELAY] = s.finish_cycle + BUSY_DELAY;
    end
    total = 0;
    foreach (ends[start]) begin
      total += ends[start] - start;
      if (to.size() != 0 && to[$] == start) to[$] = ends[start];
      else begin
        from.push_back(start);
        to.push_back(ends[start]);
      end
    end
    if (busy_rise >= 0) begin
      busy_runs_from.push_back(busy_rise);
      busy_runs_to.push_back(cycle + 1);
    end
    // runs that differ, and how many of them only by a shift of the same length
    begin
      int     wrong;
      int     shifted;
      longint shift;
      wrong   = 0;
      shifted = 0;
      shift   = 0;
      for (int n = 0; n < from.size() || n < busy_runs_from.size(); n++) begin
        if (n < from.size() && n < busy_runs_from.size() && from[n] == busy_runs_from[n]
            && to[n] == busy_runs_to[n])
          continue;
        if (wrong == 0) begin
          $error("decode_busy run %0d: cycles %0d to %0d, expected %0d to %0d", n,
                 (n < busy_runs_from.size()) ? busy_runs_from[n] : -1,
                 (n < busy_runs_to.size()) ? busy_runs_to[n] - 1 : -1,
                 (n < from.size()) ? from[n] : -1, (n < to.size()) ? to[n] - 1 : -1);
          errors++;
          if (n < from.size() && n < busy_runs_from.size()) shift = busy_runs_from[n] - from[n];
        end
        if (n < from.size() && n < busy_runs_from.size() && busy_runs_from[n] - from[n] == shift
            && busy_runs_to[n] - to[n] == shift)
          shifted++;
        wrong++;
      end
      if (wrong != 0)
        $display("decode_busy: %0d of %0d runs differ, %0d of them shifted by %0d cycles at the same length",
                 wrong, from.size(), shifted, shift);
    end
    $display("decode_busy: %0d decode starts, %0d busy cycles expected in %0d runs, %0d runs seen",
             ends.num(), total, from.size(), busy_runs_from.size());
  endtask

  // At the hand-on the job's slot holds its word of every iteration run.
  task automatic check_trace(job_spec s, job_t job);
    int wrong;
    if (!trace_check) return;
    if (s.slot_index.size() != 0 || s.done_cycle == 0) begin
      trace_error($sformatf("job %0d: handed on with %0d of %0d slot writes, trace_done %0s", s.id,
                            s.slot_writes, s.slot_writes + s.slot_index.size(),
                            (s.done_cycle == 0) ? "not seen" : "seen"));
      return;
    end
    if (s.slot_buf != int'(job.hd_buf))
      trace_error($sformatf("job %0d: slot writes to buffer %0d, hard decisions in buffer %0d",
                            s.id, s.slot_buf, job.hd_buf));
    wrong = 0;
    for (int k = 0; k < s.exp_iters; k++) begin
      if (slot_mem[job.hd_buf][slot_side(s)][k] !== s.exp_trace[k]) begin
        if (wrong == 0)
          trace_error($sformatf("job %0d: slot word %0d at the hand-on %s, expected %s", s.id, k,
                                word_text(slot_mem[job.hd_buf][slot_side(s)][k]),
                                word_text(s.exp_trace[k])));
        wrong++;
      end
    end
  endtask

  // ===========================================================================
  // Time base and deadline scheduler model
  // ===========================================================================
  // The time value counts every cycle, and a load strobe in cycle c sets the
  // value of cycle c + 1. A slot continues past boundary k only if the time
  // was not loaded since decode start or one more iteration still fits its
  // own deadline: time + 2 + P <= deadline in the boundary cycle
  // t_s + T(k) - 2. Slot 0 is the job of a start alone or the first of a pair.
  logic    [   TIME_W-1:0] time_value;
  logic                    time_load;
  logic    [   TIME_W-1:0] time_load_value;
  logic    [   TIME_W-1:0] active_deadline [JOB_SLOTS];
  int                      active_period;
  int                      active_stop_at  [JOB_SLOTS];
  logic                    time_loaded;
  logic    [JOB_SLOTS-1:0] time_fits;
  logic    [JOB_SLOTS-1:0] late_now;

  always @(posedge clk) begin
    time_value <= time_load ? time_load_value : time_value + 1'b1;
  end

  job_spec cap_job          [JOB_SLOTS];
  int      cap_count;
  longint  last_finish;
  longint  min_gap;
  longint  decode_end_cycle;
  int      pair_starts;

  function automatic int deadline_cap(job_spec s, logic [TIME_W-1:0] tau);
    int cap;
    cap = 0;
    for (int i = 1; i <= s.max_iter; i++) begin
      if ({1'b0, tau} + (TIME_W + 1)'(decode_time(s.bg, s.rows, i)) <= {1'b0, s.deadline}) cap = i;
    end
    return cap;
  endfunction

  function automatic void check_start_slot(input int slot, job_spec s);
    if (int'(cap_if.min_iter[slot]) != s.min_iter || int'(cap_if.max_iter[slot]) != s.max_iter
        || cap_if.deadline[slot] != s.deadline) begin
      $error("job %0d: decode start slot %0d carries iterations %0d to %0d deadline %0h", s.id,
             slot, cap_if.min_iter[slot], cap_if.max_iter[slot], cap_if.deadline[slot]);
      errors++;
    end
    if (s.deadline != NO_DEADLINE && s.skip == 0 && deadline_cap(s, time_value) != s.cap) begin
      $error("job %0d: case setup, the deadline gives cap %0d, not %0d", s.id, deadline_cap(
             s, time_value), s.cap);
      errors++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_if.cap_valid <= 1'b0;
      cap_count        <= -1;
      time_loaded      <= 1'b0;
    end else begin
      // Caps, skip flags and the start time carry meaning only with cap_valid,
      // so every other cycle drives random values on them.
      cap_if.cap_valid <= 1'b0;
      cap_if.cap       <= (JOB_SLOTS * ITER_W)'($urandom());
      cap_if.skip      <= JOB_SLOTS'($urandom());
      cap_if.t_start   <= {$urandom(), $urandom()};
      if (cap_if.start) begin
        int slots;
        slots = cap_if.pair ? 2 : 1;
        if (started_q.size() < slots) begin
          $error("decode start without an expected job at cycle %0d", cycle);
          errors++;
        end else begin
          job_spec second;
          second = expected_partner(started_q[0]);
          if (cap_if.pair != (second != null)) begin
            $error("job %0d: decode start with pair %0d, expected %0d", started_q[0].id,
                   cap_if.pair, second != null);
            errors++;
          end else if (second != null && started_q[1] != second) begin
            $error("job %0d: pair partner %0d is not the next started job", started_q[0].id,
                   second.id);
            errors++;
          end
          for (int slot = 0; slot < JOB_SLOTS; slot++) cap_job[slot] = null;
          for (int slot = 0; slot < slots; slot++) begin
            cap_job[slot] = started_q.pop_front();
            cap_job[slot].start_cycle = cycle;
            cap_job[slot].t_start_value = time_value;
          end
          if (cap_if.pair) begin
            pair_starts++;
            cap_job[0].exp_paired = 1'b1;
            cap_job[1].exp_paired = 1'b1;
            cap_job[0].partner    = cap_job[1];
            cap_job[1].partner    = cap_job[0];
          end
          if (last_finish != 0 && cycle - decode_end_cycle < min_gap)
            min_gap = cycle - decode_end_cycle;
          if (cap_if.bg != cap_job[0].bg[0] || int'(cap_if.rows) != cap_job[0].rows) begin
            $error("job %0d: decode start carries bg %0d R %0d", cap_job[0].id, cap_if.bg,
                   cap_if.rows);
            errors++;
          end
          for (int slot = 0; slot < slots; slot++) begin
            check_start_slot(slot, cap_job[slot]);
            run_reference(cap_job[slot]);
            trace_open.push_back(cap_job[slot]);
            active[slot] = cap_job[slot];
            active_stop_at[slot]  <= cap_job[slot].stop_at;
            active_deadline[slot] <= cap_job[slot].deadline;
          end
          if (slots == 1) begin
            active[1] = null;
            active_stop_at[1]  <= 0;
            active_deadline[1] <= NO_DEADLINE;
          end
          active_period <= P_TABLE[cap_job[0].bg][cap_job[0].rows];
          time_loaded   <= 1'b0;
          cap_count = CAP_LATENCY - 2;
        end
      end else if (cap_count > 0) begin
        cap_count <= cap_count - 1;
      end else if (cap_count == 0) begin
        cap_count        <= -1;
        cap_if.cap_valid <= 1'b1;
        cap_if.t_start   <= cap_job[0].t_start_value;
        for (int slot = 0; slot < JOB_SLOTS; slot++) begin
          if (cap_job[slot] != null) begin
            cap_if.cap[slot]  <= ITER_W'(cap_job[slot].cap);
            cap_if.skip[slot] <= (cap_job[slot].skip != 0);
            if (cap_job[slot].skip != 0) begin
              cap_job[slot].end_cycle = cycle + 1;
              cap_job[slot].writes.delete();
              cap_job[slot].slot_index.delete();
              cap_job[slot].slot_word.delete();
              cap_job[slot].slot_cycle.delete();
            end
          end else begin
            cap_if.cap[slot]  <= '0;
            cap_if.skip[slot] <= 1'b1;
          end
        end
      end

      // loads after decode start arm the boundary check
      if (time_load && active[0] != null && active[0].end_cycle == 0) begin
        time_loaded <= 1'b1;
        foreach (active[slot]) if (active[slot] != null) active[slot].time_loaded = 1'b1;
      end

      if (cap_if.boundary && active[0] != null) begin
        int k;
        int expected;
        k = int'(cap_if.iter);
        expected = decode_time(active[0].bg, active[0].rows, k) - 2;
        foreach (active[slot]) begin
          if (active[slot] != null && k >= 1 && k <= ITER_MAX) active[slot].boundary_seen[k] = 1'b1;
        end
        if (cycle - active[0].start_cycle != expected) begin
          $error("job %0d: boundary %0d raised at t_s + %0d, expected t_s + T(%0d) - 2 = %0d",
                 active[0].id, k, cycle - active[0].start_cycle, k, expected);
          errors++;
        end
      end

      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (cap_if.finish[slot]) begin
          if (active[slot] == null || active[slot].finish_cycle != 0) begin
            $error("finish of slot %0d without a running job at cycle %0d", slot, cycle);
            errors++;
          end else begin
            active[slot].finish_cycle   = cycle;
            active[slot].end_cycle      = cycle;
            active[slot].t_finish_value = time_value;
            last_finish                 = cycle;
          end
        end
      end
      if (u_dut.sched_stop) decode_end_cycle = cycle;
    end
  end

  always_comb begin
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      time_fits[slot] = !time_loaded || ({1'b0, time_value} + (TIME_W + 1)'(2 + active_period)
          <= {1'b0, active_deadline[slot]});
      cap_if.proceed[slot] = (active_stop_at[slot] != int'(cap_if.iter)) && time_fits[slot];
      late_now[slot] = time_value > active_deadline[slot];
    end
  end

  // the finish time is the time value in the finish cycle
  assign cap_if.t_finish = time_value;
  assign cap_if.late     = late_now;

  // ===========================================================================
  // APP write comparison
  // ===========================================================================
  // Every write of each side is compared with the reference values of the
  // job on that side and with the cycle the pipeline replay gives for it,
  // counted from decode start. A full job shows both sides with its ID and
  // is compared once over all lanes; a half job on side s shows its lanes
  // from s x H on.
  function automatic int side_of(job_spec s);
    return (s.sides == SIDES_UPPER) ? 1 : 0;
  endfunction

  task automatic check_write(job_spec s);
    exp_write_t x;
    bit         bad;
    longint     at;
    int         base;
    int         width;
    x = s.writes.pop_front();
    at = cycle - s.start_cycle;
    base = (s.sides == SIDES_FULL) ? 0 : side_of(s) * HALF_LANES;
    width = (s.sides == SIDES_FULL) ? LANES : HALF_LANES;
    bad = (int'(mon_wr_col) != x.col) || (int'(mon_wr_row) != x.row)
          || (int'(mon_wr_iter) != x.iter) || (int'(mon_wr_rot) != x.rot);
    for (int lane = 0; lane < width; lane++) begin
      int expect_value;
      expect_value = (lane < s.zc) ? x.data[(lane+int'(mon_wr_rot))%s.zc] : 0;
      if (int'($signed(mon_wr_data[base+lane])) != expect_value) bad = 1'b1;
    end
    if (bad) begin
      if (errors < 10) begin
        $display(
            "job %0d: APP write mismatch at cycle %0d: seen iter %0d row %0d col %0d rot %0d, expected iter %0d row %0d col %0d rot %0d",
            s.id, cycle, mon_wr_iter, mon_wr_row, mon_wr_col, mon_wr_rot, x.iter, x.row, x.col,
            x.rot);
        for (int lane = 0; lane < s.zc; lane++) begin
          $display("  lane %0d: seen %0d expected %0d", base + lane,
                   $signed(mon_wr_data[base+lane]), x.data[(lane+int'(mon_wr_rot))%s.zc]);
        end
      end
      errors++;
    end
    if (at != x.cycle) begin
      if (s.late_writes < 5) begin
        $display(
            "job %0d: APP write of iteration %0d row %0d column %0d at t_s + %0d, expected t_s + %0d",
            s.id, x.iter, x.row, x.col, at, x.cycle);
      end
      s.late_writes++;
      errors++;
    end
    if (x.iter_last) s.iter_end[x.iter] = cycle;
    s.writes_seen++;
  endtask

  always @(posedge clk) begin
    if (rst_n && mon_wr_valid != SIDES_NONE) begin
      for (int side = 0; side < SIDES; side++) begin
        job_spec s;
        int      id;
        if (!mon_wr_valid[side]) continue;
        id = int'(mon_wr_job[side]);
        s  = (id < jobs.size()) ? jobs[id] : null;
        if (s != null && s.sides == SIDES_FULL && side == SIDE_UPPER) begin
          if (!mon_wr_valid[SIDE_LOWER] || int'(mon_wr_job[SIDE_LOWER]) != id) begin
            $error("job %0d: upper half of a full job written alone at cycle %0d", id, cycle);
            errors++;
          end
        end else if (s == null || s.start_cycle == 0 || s.writes.size() == 0 || !s.sides[side]) begin
          $error("unexpected APP write of side %0d, job %0d, column %0d at cycle %0d", side, id,
                 mon_wr_col, cycle);
          errors++;
        end else begin
          if (s.sides == SIDES_FULL && !mon_wr_valid[SIDE_UPPER]) begin
            $error("job %0d: lower half of a full job written alone at cycle %0d", id, cycle);
            errors++;
          end
          check_write(s);
        end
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

  // releases kept back while a case holds both buffers
  bit   hd_hold;
  logic hd_held_buf[$];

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
      for (int lane = 0; lane < LANES; lane++) begin
        if (hd_if.valid[lane/HALF_LANES])
          hd_mem[hd_if.buf_sel][hd_if.col][lane] <= hd_if.bits[lane];
      end
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  // Hand-on: in job order; the first job of a pair that ends well before the
  // second is offered exactly six cycles after its end (finish, or the cap
  // cycle of a skip), and no job is offered earlier than that.
  always @(posedge clk) begin
    if (rst_n && job_out.valid) begin
      int id;
      id = int'(job_out.job.desc.job_id);
      if (id < jobs.size() && jobs[id].offer_cycle == 0) jobs[id].offer_cycle = cycle;
    end
  end

  task automatic check_handoff(job_spec s, job_t job);
    bit exp_release;
    if (job.paired != s.exp_paired || job.sides != s.sides || job.bank_index != s.bank_index) begin
      $error("job %0d: token paired %0d sides %b index %b, expected %0d %b %b", s.id, job.paired,
             job.sides, job.bank_index, s.exp_paired, s.sides, s.bank_index);
      errors++;
    end
    exp_release = (s.exp_code == ST_DECODED) && !(s.exp_paired && s.partner != null
        && s.partner.id > s.id && s.partner.exp_code == ST_DECODED);
    if (job.hd_release != exp_release) begin
      $error("job %0d: hd_release %0d, expected %0d", s.id, job.hd_release, exp_release);
      errors++;
    end
    if (s.end_cycle != 0 && s.offer_cycle < s.end_cycle + 6) begin
      $error("job %0d: offered at %0d, before its end at %0d plus the drain", s.id, s.offer_cycle,
             s.end_cycle);
      errors++;
    end
    if (s.exp_paired && s.partner != null && s.partner.id > s.id && s.partner.end_cycle != 0
        && s.partner.end_cycle > s.end_cycle + 6 && s.offer_cycle != s.end_cycle + 6) begin
      $error("job %0d: first job of a pair offered at t_end + %0d, expected t_end + 6", s.id,
             s.offer_cycle - s.end_cycle);
      errors++;
    end
    if (s.exp_paired && s.partner != null && s.partner.id < s.id
        && s.offer_cycle <= s.partner.handoff_cycle) begin
      $error("job %0d: offered at %0d, not after the first job's hand-on at %0d", s.id,
             s.offer_cycle, s.partner.handoff_cycle);
      errors++;
    end
  endtask

  task automatic recheck_hard_decisions(job_spec s, input logic buffer);
    int wrong;
    wrong = 0;
    for (int c = 0; c < KB[s.bg]; c++) begin
      for (int i = 0; i < s.zc; i++) begin
        int lane;
        lane = (s.sides == SIDES_UPPER) ? HALF_LANES + i : i;
        if (hd_mem[buffer][c][lane] != s.exp_hd[c][i]) wrong++;
      end
    end
    if (wrong != 0) begin
      $error("job %0d: %0d hard decisions changed after its hand-on, while its partner decoded",
             s.id, wrong);
      errors++;
    end
  endtask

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
    check_handoff(s, job);
    if (s.exp_code != ST_DECODED) begin
      if (job.hd_valid) begin
        $error("job %0d: holds a hard-decision buffer without a decode", s.id);
        errors++;
      end
      if (s.skip != 0 && (job.t_start != s.t_start_value || job.t_finish != s.t_start_value)) begin
        $error("job %0d: skipped with times %0h to %0h, expected both %0h", s.id, job.t_start,
               job.t_finish, s.t_start_value);
        errors++;
      end
      if (s.skip != 0 && s.writes_seen != 0) begin
        $error("job %0d: skipped, yet %0d APP writes seen", s.id, s.writes_seen);
        errors++;
      end
      if (s.exp_code == ST_NO_BUFFER && (job.iters != '0 || job.iter_cap != '0 || job.rows != '0
          || job.stop_pos != '0 || job.t_start != '0 || job.t_finish != '0 || job.paired
          || job.status.flags != FLAGS_W'(s.in_flags))) begin
        $error(
            "job %0d: NO_BUFFER with iters %0d cap %0d R %0d stop %0d times %0h to %0h paired %0d flags %03x",
            s.id, job.iters, job.iter_cap, job.rows, job.stop_pos, job.t_start, job.t_finish,
            job.paired, job.status.flags);
        errors++;
      end
      $display("job %0d: %s, status %0d%s", s.id, case_name[s.case_id], job.status.code,
               s.exp_paired ? ", paired" : "");
      return;
    end

    // iterations, flags and finish cycle
    expected_t = s.exp_finish;
    if (expected_t != T_START + (s.exp_iters - 1) * int'(P_TABLE[s.bg][s.rows])
        + int'(W_LAST[s.bg][s.rows][s.exp_stop_pos]) + 1) begin
      $error("job %0d: replay finish %0d differs from T(%0d, %0d, %0d, %0d) of the W table", s.id,
             expected_t, s.bg, s.rows, s.exp_iters, s.exp_stop_pos);
      errors++;
    end
    if (s.exp_stop_pos == s.rows - 1 && expected_t != decode_time(s.bg, s.rows, s.exp_iters)) begin
      $error("job %0d: replay finish %0d differs from T(%0d) at an iteration boundary", s.id,
             expected_t, s.exp_iters);
      errors++;
    end
    if (int'(job.iters) != s.exp_iters || int'(job.stop_pos) != s.exp_stop_pos) begin
      $error("job %0d: %0d iterations stop position %0d, expected %0d and %0d", s.id, job.iters,
             job.stop_pos, s.exp_iters, s.exp_stop_pos);
      errors++;
    end
    if (s.finish_cycle - s.start_cycle != expected_t) begin
      $error("job %0d: finish %0d cycles after start, expected T = %0d", s.id,
             s.finish_cycle - s.start_cycle, expected_t);
      errors++;
    end
    for (int k = 1; k <= s.exp_iters - ((s.exp_stop_pos < s.rows - 1) ? 1 : 0); k++) begin
      if (s.iter_end[k] - s.start_cycle != decode_time(s.bg, s.rows, k) - 1) begin
        $error("job %0d: last write of iteration %0d at %0d, expected %0d", s.id, k,
               s.iter_end[k] - s.start_cycle, decode_time(s.bg, s.rows, k) - 1);
        errors++;
      end
    end
    for (int k = 1; k < s.exp_iters; k++) begin
      if (!s.boundary_seen[k]) begin
        $error("job %0d: continued past iteration %0d without a boundary check", s.id, k);
        errors++;
      end
    end
    if (s.time_stop == s.exp_iters && s.exp_iters < s.cap && !s.boundary_seen[s.exp_iters]) begin
      $error("job %0d: ended after iteration %0d without a boundary check", s.id, s.exp_iters);
      errors++;
    end

    // time values
    if (job.t_start != s.t_start_value || job.t_finish != s.t_finish_value) begin
      $error("job %0d: reported times %0h to %0h, time values at start and finish %0h to %0h",
             s.id, job.t_start, job.t_finish, s.t_start_value, s.t_finish_value);
      errors++;
    end
    if (!s.time_loaded && job.t_finish - job.t_start != TIME_W'(expected_t)) begin
      $error("job %0d: reported decode time %0d, expected %0d", s.id, job.t_finish - job.t_start,
             expected_t);
      errors++;
    end
    if (s.exp_t_finish != '0 && s.t_finish_value != s.exp_t_finish) begin
      $error("job %0d: case setup, time value %0h at finish, planned %0h", s.id, s.t_finish_value,
             s.exp_t_finish);
      errors++;
    end

    if (int'(job.iter_cap) != s.cap) begin
      $error("job %0d: iteration cap %0d, expected %0d", s.id, job.iter_cap, s.cap);
      errors++;
    end
    if (job.status.flags[FL_EARLY_TERM] != s.exp_early
        || job.status.flags[FL_NOT_CONFIRMED] != s.exp_not_confirmed
        || job.status.flags[FL_CAPPED] != (s.cap < s.max_iter)
        || job.status.flags[FL_LATE] != s.exp_late) begin
      $error("job %0d: flags %03x, expected early %0d not confirmed %0d capped %0d late %0d", s.id,
             job.status.flags, s.exp_early, s.exp_not_confirmed, s.cap < s.max_iter, s.exp_late);
      errors++;
    end
    if (s.writes.size() != 0) begin
      $error("job %0d: %0d expected APP writes never seen", s.id, s.writes.size());
      errors++;
    end

    // hard decisions, un-rotated, in the job's own side
    for (int c = 0; c < KB[s.bg]; c++) begin
      for (int i = 0; i < s.zc; i++) begin
        int lane;
        lane = (s.sides == SIDES_UPPER) ? HALF_LANES + i : i;
        if (hd_mem[job.hd_buf][c][lane] != s.exp_hd[c][i]) begin
          if (errors < 10) begin
            $display("job %0d: hard decision col %0d lane %0d is %0d, expected %0d", s.id, c, lane,
                     hd_mem[job.hd_buf][c][lane], s.exp_hd[c][i]);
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

    check_trace(s, job);

    // The first job of a pair was handed on while this one still decoded,
    // and its half of the shared buffer must still hold what it left.
    if (s.exp_paired && s.partner != null && s.partner.id < s.id
        && s.partner.exp_code == ST_DECODED) begin
      recheck_hard_decisions(s.partner, job.hd_buf);
    end

    $display(
        "job %0d: %s R %0d, %0d iterations (cap %0d), T = %0d cycles, flags %03x, %0d writes at exact cycles, sides %b%s",
        s.id, case_name[s.case_id], s.rows, job.iters, job.iter_cap, expected_t, job.status.flags,
        s.writes_seen - s.late_writes, s.sides, s.exp_paired ? ", paired" : "");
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
          s.handoff_cycle = cycle;
          if (s.offer_cycle == 0) s.offer_cycle = cycle;
          check_job(s, job);
          done_list.push_back(s);
          if (job.hd_release && hd_hold) begin
            hd_held_buf.push_back(job.hd_buf);
          end else if (job.hd_release) begin
            hd_release     <= 1'b1;
            hd_release_buf <= job.hd_buf;
          end else if (!hd_hold && hd_held_buf.size() != 0) begin
            hd_release     <= 1'b1;
            hd_release_buf <= hd_held_buf.pop_front();
          end
        end
      end else if (!hd_hold && hd_held_buf.size() != 0) begin
        hd_release     <= 1'b1;
        hd_release_buf <= hd_held_buf.pop_front();
      end
    end
  end

  // ===========================================================================
  // Loaders
  // ===========================================================================
  task automatic load_offsets(input int bank, input bit ok, output longint grant_cycle);
    ofs_load.req        <= 1'b1;
    ofs_load.req_bank   <= bank[0];
    ofs_load.req_format <= staged_format;
    do @(posedge clk); while (!ofs_load.grant);
    grant_cycle = cycle;
    expect_format[bank] = staged_format;
    ofs_load.req <= 1'b0;
    for (int w = 0; w < COEF_WORDS; w++) begin
      logic [COEF_WORD_W-1:0] word;
      for (int n = 0; n < COEF_PER_WORD; n++) word[n*8+:8] = staged[w*COEF_PER_WORD+n];
      ofs_load.wr_valid <= 1'b1;
      ofs_load.wr_addr  <= COEF_ADDR_W'(w);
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

  // format 0: random offsets, every weight code 0
  task automatic stage_table(input int max_offset);
    staged_format = 1'b0;
    foreach (staged[n]) staged[n] = (n < OFS_ENTRIES) ? 8'($urandom_range(0, max_offset)) : 8'd0;
  endtask

  // format 1: random offsets and weight codes
  task automatic stage_weighted_table(input int max_offset);
    staged_format = 1'b1;
    foreach (staged[n]) begin
      staged[n] = (n < OFS_ENTRIES) ?
          {4'($urandom_range(0, 15)), 4'($urandom_range(0, max_offset))} : 8'd0;
    end
  endtask

  // format 1: one entry for every edge and iteration
  task automatic stage_uniform_table(input logic [7:0] entry);
    staged_format = 1'b1;
    foreach (staged[n]) staged[n] = (n < OFS_ENTRIES) ? entry : 8'd0;
  endtask

  // A bank's format bit reads 1 exactly while the bank is valid and its last
  // load was of format 1, and it moves in the same cycle as the valid bit.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        if (ofs_load.bank_format[b] !== (ofs_load.bank_valid[b] && expect_format[b])) begin
          $error("offset bank %0d: format bit %b, valid %b, last load of format %0d at cycle %0d",
                 b, ofs_load.bank_format[b], ofs_load.bank_valid[b], expect_format[b], cycle);
          errors++;
        end
      end
    end
  end

  // One claim per job in job order: a half job (Zc <= H) claims one half
  // bank, any other loaded job both, and a job without data none. A half
  // job's lanes go at data[Zc-1:0] whichever side it was given.
  task automatic claim_app(job_spec s);
    app_load.claim_valid <= 1'b1;
    app_load.claim_need  <= !s.with_bank ? NEED_NONE : (s.zc <= HALF_LANES) ? NEED_HALF : NEED_FULL;
    do @(posedge clk); while (!app_load.claim_ready);
    s.sides      = app_load.claim_sides;
    s.bank_index = app_load.claim_index;
    app_load.claim_valid <= 1'b0;
  endtask

  task automatic load_app(job_spec s);
    int               lanes;
    app_t [LANES-1:0] column;

    // The lane count is read from a variable so that the loop is not
    // unrolled at every call site of a compiled testbench.
    lanes = LANES;
    for (int c = 0; c < NCOL_MAX; c++) begin
      for (int lane = 0; lane < lanes; lane++) begin
        column[lane] = (c < BG_COLS[s.bg] && lane < s.zc) ? app_t'(spec_channel(s, c, lane)) : '0;
      end
      app_load.valid <= 1'b1;
      app_load.col   <= COL_W'(c);
      app_load.data  <= column;
      @(posedge clk);
    end
    app_load.valid <= 1'b0;
    app_load.done  <= 1'b1;
    @(posedge clk);
    app_load.done <= 1'b0;
  endtask

  task automatic send_job(job_spec s);
    job_t job;
    claim_app(s);
    if (s.with_bank) load_app(s);
    job                = '0;
    job.desc.job_id    = JOB_ID_W'(s.id);
    job.desc.bg        = s.bg[0];
    job.desc.zc        = ZC_W'(s.zc);
    job.desc.et_enable = (s.et != 0);
    job.desc.et_layer  = (s.et_layer != 0);
    job.desc.min_iter  = ITER_W'(s.min_iter);
    job.desc.max_iter  = ITER_W'(s.max_iter);
    job.desc.ofs_bank  = s.ofs_bank[0];
    job.desc.deadline  = s.deadline;
    job.desc.stored    = s.stored;
    job.zc_set         = SET_W'(lifting_set(s.zc));
    job.status.code    = s.arrival;
    job.status.flags   = FLAGS_W'(s.in_flags);
    job.bank_index     = s.bank_index;
    job.sides          = s.sides;
    job.rows           = ROW_W'(s.rows);
    if (s.arrival == ST_DECODED && s.exp_code == ST_DECODED) started_q.push_back(s);
    if (s.arrival == ST_DECODED && s.skip != 0) started_q.push_back(s);
    out_q.push_back(s);
    s.seq = sent.size();
    sent.push_back(s);
    job_in.valid <= 1'b1;
    job_in.job   <= job;
    do @(posedge clk); while (!job_in.ready);
    s.in_cycle = cycle;
    job_in.valid <= 1'b0;
  endtask

  // The pairing rule, from the jobs as sent: the next job in job order pairs
  // with the first when it was handed to the decoder before the first one's
  // start, is a loaded half job of the same bg, Zc, R and offset bank, and
  // sits in the other side.
  function automatic job_spec expected_partner(job_spec first);
    job_spec second;
    if (pair_disable || first.seq + 1 >= sent.size()) return null;
    second = sent[first.seq+1];
    if (second.in_cycle == 0 || second.in_cycle >= cycle) return null;
    if (second.arrival != ST_DECODED || !second.with_bank) return null;
    if (first.zc > HALF_LANES || second.zc != first.zc || second.bg != first.bg
        || second.rows != first.rows || second.ofs_bank != first.ofs_bank)
      return null;
    if (first.sides == SIDES_FULL || first.sides == SIDES_NONE || second.sides != ~first.sides)
      return null;
    return second;
  endfunction

  // A load strobe seen in cycle t_s + at, so the time value is value from
  // the cycle after. Called after a clock edge.
  task automatic load_time(job_spec s, input int at, input logic [TIME_W-1:0] value);
    while (s.start_cycle == 0 || cycle < s.start_cycle + at - 1) @(posedge clk);
    if (cycle != s.start_cycle + at - 1) begin
      $error("job %0d: case setup, time load at t_s + %0d already passed", s.id, at);
      errors++;
    end
    time_load       <= 1'b1;
    time_load_value <= value;
    @(posedge clk);
    time_load <= 1'b0;
  endtask

  // A load between decodes, which arms no boundary check
  task automatic set_time(input logic [TIME_W-1:0] value);
    time_load       <= 1'b1;
    time_load_value <= value;
    @(posedge clk);
    time_load <= 1'b0;
  endtask

  // ===========================================================================
  // Case helpers
  // ===========================================================================
  job_spec period_job;
  longint  dummy_grant;

  function automatic job_spec new_job(input int case_id);
    job_spec s;
    s = new(jobs.size(), case_id);
    jobs.push_back(s);
    return s;
  endfunction

  // A case checks its premise on the reference and the replay once its
  // decodes are done, so a changed schedule or case file fails the case.
  function automatic void require(input bit condition, input string what);
    if (!condition) begin
      $error("case setup: %s", what);
      errors++;
    end
  endfunction

  task automatic drain();
    while (done_list.size() < jobs.size() && cycle < WATCHDOG) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic load_standard_tables();
    stage_table(0);
    load_offsets(0, 1'b1, dummy_grant);
    stage_table(3);
    load_offsets(1, 1'b1, dummy_grant);
  endtask

  function automatic job_spec fixed_job(input int case_id, input int rows, input int iters);
    job_spec s;
    s          = new_job(case_id);
    s.rows     = rows;
    s.max_iter = iters;
    s.cap      = iters;
    return s;
  endfunction

  // ===========================================================================
  // Case mixed_jobs
  // ===========================================================================
  task automatic case_mixed_jobs();
    job_spec s;
    job_spec swap_job;
    longint  swap_grant;
    swap_grant = 0;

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
    period_job = s;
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

    drain();
    if (swap_grant <= swap_job.finish_cycle) begin
      $error("offset bank granted at %0d, before the decode holding it ended at %0d", swap_grant,
             swap_job.finish_cycle);
      errors++;
    end
  endtask

  // ===========================================================================
  // Case et_not_confirmed
  // ===========================================================================
  // A first decode with early termination finds the iteration m in which the
  // low-noise case first meets the termination test. Around it: the cap just
  // below m with and without early termination (NOT_CONFIRMED), the cap at m
  // (met in the last iteration, no flag), early termination off past m (flag
  // still evaluated, clear), min_iter above m, and a high-noise decode.
  task automatic case_et_not_confirmed();
    int      graph_case[2] = '{0, 3};
    int      graph_rows[2] = '{46, 20};
    job_spec probe;
    job_spec s         [6];
    int      met;

    for (int g = 0; g < 2; g++) begin
      probe = fixed_job(graph_case[g], graph_rows[g], 20);
      probe.et = 1;
      send_job(probe);
      drain();
      met = probe.exp_iters;
      require(probe.exp_early && met >= 2, "low-noise case meets the test after iteration 1");
      if (met < 2) met = 2;
      $display("et_not_confirmed: %s R %0d first meets the termination test in iteration %0d",
               case_name[graph_case[g]], graph_rows[g], met);

      // cap below m, early termination on
      s[0]          = fixed_job(graph_case[g], graph_rows[g], met - 1);
      s[0].et       = 1;

      // cap at m: met in the last iteration
      s[1]          = fixed_job(graph_case[g], graph_rows[g], met);
      s[1].et       = 1;

      // early termination off, below and past m
      s[2]          = fixed_job(graph_case[g], graph_rows[g], met - 1);
      s[3]          = fixed_job(graph_case[g], graph_rows[g], met + 2);

      // capped below max_iter
      s[4]          = fixed_job(graph_case[g], graph_rows[g], met + 3);
      s[4].et       = 1;
      s[4].cap      = met - 1;

      // min_iter above m
      s[5]          = fixed_job(graph_case[g], graph_rows[g], met + 4);
      s[5].et       = 1;
      s[5].min_iter = met + 1;

      foreach (s[i]) send_job(s[i]);
      drain();
      require(s[0].exp_not_confirmed && !s[0].exp_early, "cap below m leaves the test unmet");
      require(!s[1].exp_not_confirmed && !s[1].exp_early && s[1].exp_iters == met,
              "cap at m meets the test in the last iteration");
      require(s[2].exp_not_confirmed, "termination off below m leaves the test unmet");
      require(!s[3].exp_not_confirmed && s[3].exp_iters == met + 2,
              "termination off past m meets the test");
      require(s[4].exp_not_confirmed && s[4].exp_iters == met - 1, "capped below m");
      require(s[5].exp_early && s[5].exp_iters == met + 1 && !s[5].exp_not_confirmed,
              "min_iter above m stops at min_iter");
    end

    // high noise, never met
    s[0]    = fixed_job(5, 42, 6);
    s[0].et = 1;
    send_job(s[0]);
    drain();
    require(s[0].exp_not_confirmed && s[0].exp_iters == 6, "high-noise case never meets the test");
  endtask

  // ===========================================================================
  // Case scoreboard_release
  // ===========================================================================
  // Small R, where reads wait on columns written by the row before. The
  // replay must show reads released in the cycle after a write commit whose
  // delay by one cycle would move later writes, so that the exact write
  // cycles and values tell a late or a same-cycle release apart.
  task automatic case_scoreboard_release();
    int      graph_case[4] = '{4, 1, 2, 6};
    int      graph_rows[4] = '{4, 4, 5, 6};
    job_spec s         [4];

    foreach (s[g]) begin
      s[g]          = fixed_job(graph_case[g], graph_rows[g], 3);
      s[g].ofs_bank = 1;
      send_job(s[g]);
    end
    drain();
    foreach (s[g]) begin
      require(s[g].stats.busy_release > 0 && s[g].late_release_diff > 0,
              "reads released in the cycle after a write commit");
      $display(
          "scoreboard_release: %s R %0d, %0d reads released the cycle after a write commit, %0d of %0d writes move if released a cycle late, %0d if released in the same cycle",
          case_name[graph_case[g]], graph_rows[g], s[g].stats.busy_release, s[g].late_release_diff,
          s[g].writes_seen, s[g].same_cycle_diff);
    end
  endtask

  // ===========================================================================
  // Case write_port_short_row
  // ===========================================================================
  // R chosen so that a shorter row follows a longer one in the committed
  // schedule and its last read waits for the previous write window: BG1 at
  // R = 17 (row 16 of degree 6 after row 14 of degree 7, no shared column),
  // BG2 at R = 26 (row 25 of degree 3 after row 16 of degree 5, no shared
  // column) and BG1 at R = 12 (row 11 of degree 8 after row 0).
  task automatic case_write_port_short_row();
    int      graph_case[3] = '{2, 5, 0};
    int      graph_rows[3] = '{17, 26, 12};
    job_spec s         [3];

    foreach (s[g]) begin
      s[g]          = fixed_job(graph_case[g], graph_rows[g], 3);
      s[g].ofs_bank = g % 2;
      send_job(s[g]);
    end
    drain();
    foreach (s[g]) begin
      require(s[g].stats.port_wait > 0 && s[g].overlap_without_rule > 0,
              "a short row's last read waits for the write window");
      $display(
          "write_port_short_row: %s R %0d, %0d last reads held by a longer row's write window, %0d writes would share a cycle without the rule",
          case_name[graph_case[g]], graph_rows[g], s[g].stats.port_wait, s[g].overlap_without_rule);
    end
  endtask

  // ===========================================================================
  // Case rotation_commit
  // ===========================================================================
  // Early termination after the next iteration's first row was read. The job
  // after it is a full job in other half banks, and the one after that a full
  // job of the same graph in the first job's half bank, so scoreboard bits,
  // rotations or row state left by the cancelled reads would show in their
  // write cycles or values.
  task automatic case_rotation_commit();
    job_spec early[2];
    job_spec same [2];

    early[0]    = fixed_job(0, 46, 10);
    early[0].et = 1;
    send_job(early[0]);
    send_job(fixed_job(2, 46, 2));
    same[0] = fixed_job(4, 46, 2);
    send_job(same[0]);

    // the same on BG2
    early[1]          = fixed_job(6, 42, 10);
    early[1].et       = 1;
    early[1].ofs_bank = 1;
    send_job(early[1]);
    send_job(fixed_job(3, 42, 2));
    same[1] = fixed_job(5, 42, 2);
    send_job(same[1]);
    drain();

    foreach (early[g]) begin
      require(early[g].exp_early && early[g].stats.spec_first_row,
              "decode ends early after the next iteration's first row was read");
      require(same[g].bank_index[side_of(early[g])] == early[g].bank_index[side_of(early[g])],
              "third job reuses the first job's APP half bank");
      $display("rotation_commit: %s R %0d ends after %0d iterations, %0d cancelled reads",
               case_name[early[g].case_id], early[g].rows, early[g].exp_iters,
               early[g].stats.spec_reads);
    end
  endtask

  // ===========================================================================
  // Case time_load_stop
  // ===========================================================================
  // Time loads in iteration 2 of a BG2 decode at R = 10 with a far deadline
  // D, aimed at the check of boundary 2: time + 2 + P = D + 1 stops there,
  // time + 2 + P = D continues and stops at boundary 3 with a finish time of
  // exactly D, and a load backwards runs to the cap.
  task automatic case_time_load_stop();
    job_spec s;
    int      period;
    int      at;
    int      check_2;

    period         = P_TABLE[1][10];
    at             = decode_time(1, 10, 1) + 10;
    check_2        = decode_time(1, 10, 2) - 2;

    s              = fixed_job(1, 10, 6);
    s.deadline     = FAR_DEADLINE;
    s.time_stop    = 2;
    s.exp_t_finish = FAR_DEADLINE + 1 - period;
    send_job(s);
    load_time(s, at, FAR_DEADLINE + 1 - 2 - period - (check_2 - at - 1));
    drain();
    set_time(64'd0);

    s              = fixed_job(1, 10, 6);
    s.deadline     = FAR_DEADLINE;
    s.time_stop    = 3;
    s.exp_t_finish = FAR_DEADLINE;
    send_job(s);
    load_time(s, at, FAR_DEADLINE - 2 - period - (check_2 - at - 1));
    drain();
    set_time(64'd0);

    s          = fixed_job(1, 10, 4);
    s.deadline = FAR_DEADLINE;
    send_job(s);
    load_time(s, at, 64'd1000);
    drain();
    set_time(64'd0);
  endtask

  // ===========================================================================
  // Case late_flag
  // ===========================================================================
  // A load in the last iteration, where no boundary check follows, sets the
  // finish time to D + 1 (LATE) or exactly D (not LATE). A load past D in
  // iteration 2 of a decode capped at 4 stops it at boundary 2, late.
  task automatic case_late_flag();
    job_spec s;
    int      at;
    int      finish;

    at             = decode_time(1, 10, 2) + 5;
    finish         = decode_time(1, 10, 3);

    s              = fixed_job(1, 10, 3);
    s.deadline     = FAR_DEADLINE;
    s.exp_late     = 1'b1;
    s.exp_t_finish = FAR_DEADLINE + 1;
    send_job(s);
    load_time(s, at, FAR_DEADLINE + 1 - (finish - at - 1));
    drain();
    set_time(64'd0);

    s              = fixed_job(1, 10, 3);
    s.deadline     = FAR_DEADLINE;
    s.exp_t_finish = FAR_DEADLINE;
    send_job(s);
    load_time(s, at, FAR_DEADLINE - (finish - at - 1));
    drain();
    set_time(64'd0);

    at             = decode_time(1, 10, 1) + 10;
    s              = fixed_job(1, 10, 4);
    s.deadline     = FAR_DEADLINE;
    s.time_stop    = 2;
    s.exp_late     = 1'b1;
    s.exp_t_finish = FAR_DEADLINE + 50 + (decode_time(1, 10, 2) - at - 1);
    send_job(s);
    load_time(s, at, FAR_DEADLINE + 50);
    drain();
    set_time(64'd0);
  endtask

  // ===========================================================================
  // Case pairs
  // ===========================================================================
  // Two half jobs behind a full job load while it decodes, so they are both
  // queued when the first can start. Each group drains before the next, and
  // the second job of a pair takes the case's values negated.
  function automatic job_spec blocker();
    return fixed_job(3, 42, 2);
  endfunction

  function automatic job_spec half_job(input int case_id, input int rows, input int iters,
                                       input bit negate);
    job_spec s;
    s        = fixed_job(case_id, rows, iters);
    s.negate = negate;
    return s;
  endfunction

  task automatic send_group(job_spec group[$]);
    send_job(blocker());
    foreach (group[n]) send_job(group[n]);
    drain();
  endtask

  function automatic bit is_pair(job_spec first, job_spec second);
    return first.exp_paired && second.exp_paired && first.partner == second
        && second.partner == first;
  endfunction

  task automatic case_pairs();
    job_spec a;
    job_spec b;
    job_spec c;

    // same iteration count
    a = half_job(1, 42, 3, 1'b0);
    b = half_job(1, 42, 3, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.sides != b.sides, "matching half jobs pair");

    // first job ends early by the termination test, second runs on
    a = half_job(0, 46, 10, 1'b0);
    a.et = 1;
    b = half_job(0, 46, 6, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_early && a.exp_iters < b.exp_iters,
            "first job terminates early while the second runs");
    $display(
        "pairs: first job ends after %0d iterations, second after %0d, first handed on at %0d, second finishes at %0d",
        a.exp_iters, b.exp_iters, a.handoff_cycle, b.finish_cycle);

    // second job ends early and waits for the first
    a = half_job(0, 46, 6, 1'b1);
    b = half_job(0, 46, 10, 1'b0);
    b.et = 1;
    send_group('{a, b});
    require(is_pair(a, b) && b.exp_early && b.exp_iters < a.exp_iters,
            "second job terminates early while the first runs");

    // different caps, the first one below max_iter
    a = half_job(6, 42, 5, 1'b0);
    a.cap = 2;
    b = half_job(6, 42, 5, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_iters == 2 && b.exp_iters == 5, "caps differ within a pair");

    // boundary check stops the first job after iteration 2
    a = half_job(1, 20, 4, 1'b0);
    a.stop_at = 2;
    b = half_job(1, 20, 4, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_iters == 2 && b.exp_iters == 4,
            "boundary check stops one job of a pair");

    // first job skipped
    a = half_job(6, 42, 4, 1'b0);
    a.skip = 1;
    a.exp_code = ST_DEADLINE;
    b = half_job(6, 42, 4, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b), "pair with the first job skipped");

    // second job skipped
    a = half_job(6, 42, 4, 1'b0);
    b = half_job(6, 42, 4, 1'b1);
    b.skip = 1;
    b.exp_code = ST_DEADLINE;
    send_group('{a, b});
    require(is_pair(a, b), "pair with the second job skipped");

    // both skipped, then a pair that must still start
    a = half_job(1, 42, 2, 1'b0);
    a.skip = 1;
    a.exp_code = ST_DEADLINE;
    b = half_job(1, 42, 2, 1'b1);
    b.skip = 1;
    b.exp_code = ST_DEADLINE;
    send_group('{a, b});
    require(is_pair(a, b), "pair with both jobs skipped");
  endtask

  // ===========================================================================
  // Case pair_refused
  // ===========================================================================
  // Half jobs that decode alone, in the lower or the upper half.
  task automatic case_pair_refused();
    job_spec a;
    job_spec b;
    job_spec x;

    // pairing off: both alone, the second in the upper half
    pair_disable = 1'b1;
    a = half_job(1, 42, 2, 1'b0);
    b = half_job(1, 42, 2, 1'b1);
    send_group('{a, b});
    pair_disable = 1'b0;
    require(!a.exp_paired && !b.exp_paired && b.sides == SIDES_UPPER,
            "pairing off leaves the second job alone in the upper half");

    // different lifting size
    a = half_job(1, 42, 2, 1'b0);
    b = half_job(6, 42, 2, 1'b0);
    send_group('{a, b});
    require(!a.exp_paired && !b.exp_paired && b.sides == SIDES_UPPER,
            "half jobs of different Zc decode alone");

    // different row count
    a = half_job(1, 42, 2, 1'b0);
    b = half_job(1, 20, 2, 1'b1);
    send_group('{a, b});
    require(!a.exp_paired && !b.exp_paired, "half jobs of different R decode alone");

    // different offset bank
    a = half_job(6, 42, 2, 1'b0);
    b = half_job(6, 42, 2, 1'b1);
    b.ofs_bank = 1;
    send_group('{a, b});
    require(!a.exp_paired && !b.exp_paired, "half jobs of different offset banks decode alone");

    // a job without data between two matching half jobs
    a = half_job(1, 42, 2, 1'b0);
    x = new_job(1);
    x.arrival = ST_NO_DATA;
    x.exp_code = ST_NO_DATA;
    x.with_bank = 1'b0;
    b = half_job(1, 42, 2, 1'b1);
    send_group('{a, x, b});
    require(!a.exp_paired && !b.exp_paired, "no pair across a job without data");

    // the second job arrives after the first has started
    a = half_job(6, 42, 2, 1'b0);
    send_job(a);
    while (a.start_cycle == 0) @(posedge clk);
    b = half_job(6, 42, 2, 1'b1);
    send_job(b);
    drain();
    require(!a.exp_paired && !b.exp_paired, "the second job is not waited for");

    // a full job behind two half jobs that decode alone
    a = half_job(1, 42, 2, 1'b0);
    b = half_job(6, 42, 2, 1'b0);
    x = fixed_job(2, 46, 2);
    send_group('{a, b, x});
    require(!a.exp_paired && !b.exp_paired && x.sides == SIDES_FULL,
            "full job behind two half jobs");
  endtask

  // ===========================================================================
  // Case no_buffer
  // ===========================================================================
  // Stored jobs whose buffer was not usable reach the decoder loaded, with
  // half banks, and end NO_BUFFER in job order without a decode start: among
  // decoded jobs, between two matching half jobs, on an invalid offset bank
  // and while both hard-decision buffers are held.
  function automatic job_spec no_buffer_job(input int case_id, input bit read_error);
    job_spec s;
    s          = fixed_job(case_id, (case_bg[case_id] == 0) ? 46 : 42, 2);
    s.stored   = 1'b1;
    s.arrival  = ST_NO_BUFFER;
    s.exp_code = ST_NO_BUFFER;
    s.in_flags = 1 << (read_error ? FL_READ_ERROR : FL_HDR_REJECT);
    return s;
  endfunction

  task automatic case_no_buffer();
    job_spec a;
    job_spec b;
    job_spec x;
    job_spec y;
    longint limit;
    logic [1:0] reserved_at_end;

    // between decoded jobs, full and half, the decoded ones stored or not
    a = fixed_job(0, 46, 3);
    send_job(a);
    x = no_buffer_job(2, 1'b0);
    send_job(x);
    b = fixed_job(1, 42, 2);
    b.stored = 1'b1;
    send_job(b);
    y = no_buffer_job(6, 1'b1);
    send_job(y);
    x = no_buffer_job(1, 1'b0);
    send_job(x);
    a = fixed_job(3, 20, 2);
    send_job(a);
    drain();

    // between two matching half jobs, which then are not adjacent
    a = half_job(1, 42, 2, 1'b0);
    x = no_buffer_job(1, 1'b1);
    b = half_job(1, 42, 2, 1'b1);
    send_group('{a, x, b});
    require(!a.exp_paired && !b.exp_paired && !x.exp_paired, "no pair across a NO_BUFFER job");

    // a stored half job as the second of a pair, then a NO_BUFFER half job
    // matching the pair's first job
    a = half_job(6, 42, 2, 1'b0);
    b = half_job(6, 42, 2, 1'b1);
    b.stored = 1'b1;
    x = no_buffer_job(6, 1'b0);
    send_group('{a, b, x});
    require(is_pair(a, b) && !x.exp_paired, "stored job pairs, NO_BUFFER job behind it alone");

    // both hard-decision buffers held: the NO_BUFFER job ends, the decoded
    // job behind it waits for a release
    hd_hold = 1'b1;
    a = fixed_job(2, 30, 2);
    b = fixed_job(0, 20, 2);
    send_job(a);
    send_job(b);
    while (b.handoff_cycle == 0 && cycle < WATCHDOG) @(posedge clk);
    x = no_buffer_job(2, 1'b1);
    y = fixed_job(4, 4, 2);
    send_job(x);
    send_job(y);
    limit = cycle + 2000;
    while (x.handoff_cycle == 0 && cycle < limit) @(posedge clk);
    reserved_at_end = hd_reserved;
    require(x.handoff_cycle != 0 && reserved_at_end == 2'b11 && y.start_cycle == 0,
            "NO_BUFFER job ends while both hard-decision buffers are held");
    repeat (200) @(posedge clk);
    require(y.start_cycle == 0, "decoded job waits for a free hard-decision buffer");
    hd_hold = 1'b0;
    drain();
    require(y.start_cycle != 0, "decoded job starts once a buffer is released");

    // an invalid offset bank: still NO_BUFFER, not BANK_INVALID, and not held
    while (ofs_load.req || u_dut.u_ofs_banks.bank_loading != 2'b00) @(posedge clk);
    stage_table(3);
    load_offsets(1, 1'b0, dummy_grant);
    x = no_buffer_job(0, 1'b0);
    x.ofs_bank = 1;
    send_job(x);
    a = fixed_job(1, 42, 2);
    send_job(a);
    drain();
  endtask

  // ===========================================================================
  // Case weighted_tables
  // ===========================================================================
  // Random per-edge weights and offsets on both graphs and past iteration 20,
  // first with bank 0 of format 1 beside bank 1 of format 0, then the other
  // way round. A uniform weight of 0.75, an all-zero format-1 image, which is
  // plain min-sum, and a format-1 load that fails follow.
  function automatic int count_code(input int bank, input int bg, input int code);
    int found;
    found = 0;
    for (int iter = 1; iter <= OFS_ITERS; iter++) begin
      for (int edge_id = 0; edge_id < ((bg == 0) ? EDGES_BG1 : EDGES_BG2); edge_id++) begin
        if (entry_of(bank, bg, iter, edge_id) / 16 == code) found++;
      end
    end
    return found;
  endfunction

  task automatic case_weighted_tables();
    job_spec s;

    stage_weighted_table(15);
    load_offsets(0, 1'b1, dummy_grant);
    stage_table(7);
    load_offsets(1, 1'b1, dummy_grant);
    @(negedge clk);
    require(ofs_load.bank_format == 2'b01, "bank 0 holds a format-1 image, bank 1 a format-0 one");
    for (int bg = 0; bg < 2; bg++) begin
      require(count_code(0, bg, 8) > 0 && count_code(0, bg, 7) > 0,
              "weight codes 8 and 7 in the weighted table of each graph");
    end

    // weighted bank, past iteration 20 and at the largest lifting size
    s = fixed_job(0, 12, 24);
    send_job(s);
    s = fixed_job(1, 10, 23);
    send_job(s);
    s = fixed_job(2, 46, 3);
    send_job(s);
    s = fixed_job(3, 42, 3);
    send_job(s);

    // format-0 bank in between
    s          = fixed_job(4, 20, 4);
    s.ofs_bank = 1;
    send_job(s);
    s          = fixed_job(5, 16, 21);
    s.ofs_bank = 1;
    send_job(s);
    s = fixed_job(2, 24, 5);
    send_job(s);
    drain();

    // formats swapped between the banks
    stage_table(5);
    load_offsets(0, 1'b1, dummy_grant);
    stage_weighted_table(15);
    load_offsets(1, 1'b1, dummy_grant);
    @(negedge clk);
    require(ofs_load.bank_format == 2'b10, "bank 1 holds a format-1 image, bank 0 a format-0 one");
    s          = fixed_job(5, 42, 4);
    s.ofs_bank = 1;
    send_job(s);
    s          = fixed_job(4, 30, 22);
    s.ofs_bank = 1;
    send_job(s);
    s = fixed_job(6, 42, 6);
    send_job(s);
    s          = fixed_job(6, 20, 25);
    s.ofs_bank = 1;
    send_job(s);
    drain();

    // normalized min-sum (code 14, weight 0.75) and an all-zero format-1 image
    stage_uniform_table(8'hE0);
    load_offsets(0, 1'b1, dummy_grant);
    stage_uniform_table(8'h00);
    load_offsets(1, 1'b1, dummy_grant);
    @(negedge clk);
    require(ofs_load.bank_format == 2'b11, "both banks hold format-1 images");
    s    = fixed_job(0, 46, 8);
    s.et = 1;
    send_job(s);
    s          = fixed_job(0, 46, 8);
    s.et       = 1;
    s.ofs_bank = 1;
    send_job(s);
    s          = fixed_job(3, 42, 5);
    s.ofs_bank = 1;
    send_job(s);
    drain();

    // a format-1 load that fails leaves the bank invalid with its format bit clear
    stage_weighted_table(15);
    load_offsets(1, 1'b0, dummy_grant);
    @(negedge clk);
    require(ofs_load.bank_format == 2'b01, "failed format-1 load clears the bank's format bit");
    s          = fixed_job(1, 42, 3);
    s.ofs_bank = 1;
    s.exp_code = ST_BANK_INVALID;
    send_job(s);
    drain();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  // ===========================================================================
  // Case layer_stop
  // ===========================================================================
  // Layer-level termination. A probe with et_layer finds where each case
  // first meets the row test. Around it: the same job with et_layer 0 ends at
  // its boundary as before, et_layer without et_enable runs to its cap, a
  // cap below the stop ends at the boundary unconfirmed, and min_iter one
  // above the stop iteration defers it to the last position of that
  // iteration. Half jobs of a pair stop at their own rows.
  task automatic case_layer_stop();
    int      graph_case  [5] = '{0, 3, 1, 4, 0};
    int      graph_rows  [5] = '{46, 20, 4, 4, 12};
    int      inner_stops;
    job_spec probe;
    job_spec s           [5];
    job_spec a;
    job_spec b;

    inner_stops = 0;
    for (int g = 0; g < 5; g++) begin
      probe          = fixed_job(graph_case[g], graph_rows[g], 20);
      probe.et       = 1;
      probe.et_layer = 1;
      send_job(probe);
      drain();
      $display("layer_stop: %s R %0d stops after position %0d of iteration %0d, T = %0d",
               case_name[graph_case[g]], graph_rows[g], probe.exp_stop_pos, probe.exp_iters,
               probe.exp_finish);
      if (!probe.exp_early) continue;
      if (probe.exp_stop_pos < graph_rows[g] - 1) inner_stops++;

      // iteration-level termination, unchanged
      s[0]          = fixed_job(graph_case[g], graph_rows[g], 20);
      s[0].et       = 1;

      // et_layer alone terminates nothing
      s[1]          = fixed_job(graph_case[g], graph_rows[g], probe.exp_iters + 1);
      s[1].et_layer = 1;

      // cap below the stop iteration
      s[2]          = fixed_job(graph_case[g], graph_rows[g], probe.exp_iters);
      s[2].et       = 1;
      s[2].et_layer = 1;
      if (probe.exp_iters > 1) begin
        s[2].max_iter = probe.exp_iters - 1;
        s[2].cap      = probe.exp_iters - 1;
      end

      // min_iter past the stop
      s[3]          = fixed_job(graph_case[g], graph_rows[g], 20);
      s[3].et       = 1;
      s[3].et_layer = 1;
      s[3].min_iter = probe.exp_iters + 1;

      // min_iter at the stop iteration, clean from inside it
      s[4]          = fixed_job(graph_case[g], graph_rows[g], 20);
      s[4].et       = 1;
      s[4].et_layer = 1;
      s[4].min_iter = probe.exp_iters;

      foreach (s[i]) send_job(s[i]);
      drain();
      require(s[0].exp_stop_pos == graph_rows[g] - 1 && s[0].exp_iters >= probe.exp_iters,
              "iteration-level termination ends at a boundary, no earlier than the row test");
      require(s[1].exp_iters == probe.exp_iters + 1 && !s[1].exp_early,
              "et_layer without et_enable runs to the cap");
      require(probe.exp_iters == 1 || (s[2].exp_stop_pos == graph_rows[g] - 1 && !s[2].exp_early),
              "a cap below the stop iteration ends at the boundary");
      require(
          s[3].exp_iters == probe.exp_iters + 1 && s[3].exp_stop_pos == graph_rows[g] - 1
              && s[3].exp_early,
          "min_iter defers the stop to the end of iteration min_iter");
      require(
          probe.exp_stop_pos == graph_rows[g] - 1 || (s[4].exp_iters == probe.exp_iters
              && s[4].exp_stop_pos == graph_rows[g] - 1 && s[4].exp_min_row_stop > 0),
          "a stop that min_iter held back is taken at the last position of iteration min_iter");
    end
    require(inner_stops >= 2, "at least two probes stop inside an iteration");

    // half jobs, each with its own stop
    a          = half_job(0, 46, 10, 1'b0);
    a.et       = 1;
    a.et_layer = 1;
    b          = half_job(0, 46, 6, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_early && a.exp_iters <= b.exp_iters,
            "first half stops on the row test while the second runs");

    a          = half_job(0, 12, 6, 1'b1);
    b          = half_job(0, 12, 10, 1'b0);
    b.et       = 1;
    b.et_layer = 1;
    send_group('{a, b});
    require(is_pair(a, b) && b.exp_early, "second half stops on the row test and waits");

    a          = half_job(0, 12, 10, 1'b0);
    a.et       = 1;
    a.et_layer = 1;
    b          = half_job(0, 12, 10, 1'b1);
    b.et       = 1;
    b.et_layer = 1;
    b.min_iter = 3;
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_early, "both halves with the row test, the first stops on it");
  endtask

  // ===========================================================================
  // Case layer_positions
  // ===========================================================================
  // Stops at R = 4 in both graphs, over every case file of the graph, both
  // signs of the channel and both offset tables, so that stops fall at more
  // than one schedule position. The positions seen are listed per graph.
  task automatic case_layer_positions();
    job_spec probe;
    job_spec probes[$];
    int      seen  [2] [4];
    int      held  [2];

    foreach (seen[g, b]) seen[g][b] = 0;
    for (int c = 0; c < CASES; c++) begin
      for (int variant = 0; variant < 4; variant++) begin
        probe          = fixed_job(c, 4, 12);
        probe.et       = 1;
        probe.et_layer = 1;
        probe.negate   = variant[0];
        probe.ofs_bank = variant[1];
        probes.push_back(probe);
        send_job(probe);
      end
      drain();
    end

    // min_iter at the stop iteration moves one stop of each graph to position 3
    held = '{0, 0};
    foreach (probes[n]) begin
      if (probes[n].exp_early && probes[n].exp_stop_pos < 3 && held[probes[n].bg] == 0) begin
        held[probes[n].bg] = 1;
        probe              = fixed_job(probes[n].case_id, 4, 12);
        probe.et           = 1;
        probe.et_layer     = 1;
        probe.negate       = probes[n].negate;
        probe.ofs_bank     = probes[n].ofs_bank;
        probe.min_iter     = probes[n].exp_iters;
        probes.push_back(probe);
        send_job(probe);
      end
    end
    drain();

    foreach (probes[n]) begin
      if (probes[n].exp_early) seen[probes[n].bg][probes[n].exp_stop_pos]++;
    end
    for (int g = 0; g < 2; g++) begin
      int positions;
      positions = 0;
      for (int b = 0; b < 4; b++) if (seen[g][b] != 0) positions++;
      $display("layer_positions: BG%0d R 4 stops at positions 0 to 3: %0d %0d %0d %0d", g + 1,
               seen[g][0], seen[g][1], seen[g][2], seen[g][3]);
      require(positions >= 2 && seen[g][3] != 0,
              "stops at two positions or more, the last included");
    end
  endtask

  // ===========================================================================
  // Case layer_rows
  // ===========================================================================
  // Placed channels put the stop on a chosen position: position 0 at R = 4 on
  // both graphs, and positions 0 and R - 1 at R = 46 on BG1 and R = 42 on
  // BG2. Then pairs of half jobs: both halves stopping in the same cycle, a
  // half stopping on the row test while its partner reaches its cap (later,
  // in the same cycle, and earlier), and a half stopping where the next row
  // writes in the very next cycle while its partner runs on.
  function automatic job_spec placed_job(input int case_id, input int rows, input int position,
                                         input int cap);
    job_spec s;
    s          = fixed_job(case_id, rows, cap);
    s.et       = 1;
    s.et_layer = 1;
    s.weak_col = (position < 0) ? ALL_STRONG : fresh_column(case_bg[case_id], rows, position);
    return s;
  endfunction

  // a half job of a placed all-strong channel that runs to its cap
  function automatic job_spec capped_half(input int case_id, input int rows, input int cap);
    job_spec s;
    s          = fixed_job(case_id, rows, cap);
    s.weak_col = ALL_STRONG;
    return s;
  endfunction

  function automatic bit stops_at(job_spec s, input int iters, input int position);
    return s.exp_early && s.exp_iters == iters && s.exp_stop_pos == position;
  endfunction

  task automatic case_layer_rows();
    int      full_case  [2] = '{2, 3};
    int      half_case  [2] = '{0, 1};
    job_spec first      [2];
    job_spec last_fresh [2];
    job_spec last_clean [2];
    job_spec small_first[2];
    job_spec a;
    job_spec b;
    int      middle;
    int      adjacent;

    // single jobs, stops at chosen positions
    for (int g = 0; g < 2; g++) begin
      int rows;
      rows           = BG_ROWS[g];
      small_first[g] = placed_job(full_case[g], 4, 0, 6);
      first[g]       = placed_job(full_case[g], rows, 0, 6);
      last_fresh[g]  = placed_job(full_case[g], rows, rows - 1, 6);
      last_clean[g]  = placed_job(full_case[g], rows, -1, 6);
      send_job(small_first[g]);
      send_job(first[g]);
      send_job(last_fresh[g]);
      send_job(last_clean[g]);
    end
    drain();
    for (int g = 0; g < 2; g++) begin
      int rows;
      rows = BG_ROWS[g];
      $display(
          "layer_rows: BG%0d stops R 4 b %0d k %0d, R %0d b %0d k %0d, b %0d k %0d, b %0d k %0d",
          g + 1, small_first[g].exp_stop_pos, small_first[g].exp_iters, rows,
          first[g].exp_stop_pos, first[g].exp_iters, last_fresh[g].exp_stop_pos,
          last_fresh[g].exp_iters, last_clean[g].exp_stop_pos, last_clean[g].exp_iters);
      require(stops_at(small_first[g], 2, 0), "R 4 stops after position 0 of iteration 2");
      require(stops_at(first[g], 2, 0), "full R stops after position 0 of iteration 2");
      require(stops_at(last_fresh[g], 2, rows - 1),
              "full R stops after position R - 1 of iteration 2");
      require(stops_at(last_clean[g], 1, rows - 1),
              "a clean first iteration stops after position R - 1 of iteration 1");
    end

    // the last iteration's cap, and the boundary check of a time load
    begin
      job_spec in_cap;
      job_spec checked;
      job_spec held;
      in_cap          = placed_job(full_case[0], 46, 23, 2);
      checked         = placed_job(full_case[1], 42, 21, 6);
      checked.stop_at = 1;
      held            = placed_job(full_case[1], 42, -1, 6);
      held.min_iter   = 3;
      held.stop_at    = 2;
      send_job(in_cap);
      send_job(checked);
      send_job(held);
      drain();
      require(stops_at(in_cap, 2, 23), "a stop inside the cap's iteration is an early end");
      require(
          checked.exp_iters == 1 && checked.exp_stop_pos == 41 && checked.exp_not_confirmed
                  && !checked.exp_early,
          "the boundary check ends a decode before its counter reaches R");
      require(
          held.exp_iters == 2 && held.exp_stop_pos == 41 && !held.exp_not_confirmed
                  && !held.exp_early,
          "the boundary check ends a decode whose stop min_iter holds back");
    end

    for (int g = 0; g < 2; g++) begin
      int rows;
      rows   = BG_ROWS[g];

      // a position inside the iteration with a fresh column, and one whose
      // next row writes right after it
      middle = rows / 2;
      while (fresh_column(g, rows, middle) < 0) middle++;
      adjacent = 1;
      while (fresh_column(g, rows, adjacent) < 0 || !writes_adjacent(g, rows, adjacent)) adjacent++;

      // both halves stop in the same cycle
      a = placed_job(half_case[g], rows, middle, 6);
      b = placed_job(half_case[g], rows, middle, 6);
      send_group('{a, b});
      require(is_pair(a, b) && stops_at(a, 2, middle) && stops_at(b, 2, middle
              ) && a.finish_cycle == b.finish_cycle,
              "both halves of a pair stop after the same position in the same cycle");

      // the first half stops on the row test, the second runs to its cap
      a = placed_job(half_case[g], rows, middle, 6);
      b = capped_half(half_case[g], rows, 3);
      send_group('{a, b});
      require(is_pair(a, b) && stops_at(a, 2, middle
              ) && b.exp_iters == 3 && !b.exp_early && a.finish_cycle < b.finish_cycle,
              "first half stops on the row test before its partner's cap");

      // the second half stops on the row test held back by min_iter, in the
      // cycle where the first reaches its cap
      a          = capped_half(half_case[g], rows, 2);
      b          = placed_job(half_case[g], rows, middle, 6);
      b.min_iter = 2;
      send_group('{a, b});
      require(is_pair(a, b) && a.exp_iters == 2 && !a.exp_early && stops_at(b, 2, rows - 1
              ) && b.exp_min_row_stop > 0 && a.finish_cycle == b.finish_cycle,
              "one half stops on the row test in the cycle where the other reaches its cap");

      // the first half reaches its cap, the second stops later on the row test
      a = capped_half(half_case[g], rows, 1);
      b = placed_job(half_case[g], rows, middle, 6);
      send_group('{a, b});
      require(is_pair(a, b) && a.exp_iters == 1 && stops_at(b, 2, middle
              ) && a.finish_cycle < b.finish_cycle,
              "second half stops on the row test after its partner's cap");

      // a stop whose next row writes in the following cycle, partner running
      a = placed_job(half_case[g], rows, adjacent, 6);
      b = capped_half(half_case[g], rows, 3);
      send_group('{a, b});
      require(is_pair(a, b) && stops_at(a, 2, adjacent) && b.exp_iters == 3,
              "a half stops where the next row writes right after, its partner runs on");
      a = capped_half(half_case[g], rows, 3);
      b = placed_job(half_case[g], rows, adjacent, 6);
      send_group('{a, b});
      require(is_pair(a, b) && stops_at(b, 2, adjacent) && a.exp_iters == 3,
              "the second half stops where the next row writes right after");
      $display("layer_rows: BG%0d R %0d pairs stop after position %0d, adjacent write after %0d",
               g + 1, rows, middle, adjacent);
    end
  endtask

  // ===========================================================================
  // Case trace
  // ===========================================================================
  // Slot writes of decodes that the top level cannot place: a BG1 half job
  // with R 46 and 32 iterations, full jobs at the largest lifting size of the
  // build, a stop after a position inside an iteration on a full job and a
  // half job, and pairs with a stop on one side only. Every other case checks
  // its slot writes as well.
  function automatic bit words_nonzero(job_spec s);
    for (int k = 0; k < s.exp_iters; k++) if (s.exp_trace[k] != '0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic case_trace();
    job_spec longest;
    job_spec full     [2];
    job_spec inner    [2];
    job_spec a;
    job_spec b;
    int      middle;

    // longest trace and full jobs
    longest = fixed_job(0, 46, ITER_MAX);
    full[0] = fixed_job(2, 46, 3);
    full[1] = fixed_job(3, 42, 3);
    send_job(longest);
    send_job(full[0]);
    send_job(full[1]);
    drain();
    require(longest.sides != SIDES_FULL && longest.exp_iters == ITER_MAX && words_nonzero(longest),
            "BG1 half job with R 46 runs 32 iterations with a nonzero trace");
    foreach (full[g])
      require(full[g].sides == SIDES_FULL && full[g].zc == ZC_MAX && words_nonzero(full[g]),
              "full job at the largest lifting size with a nonzero trace");

    // a stop after a position inside iteration 2, full and half
    middle = 23;
    while (fresh_column(0, 46, middle) < 0) middle++;
    inner[0] = placed_job(2, 46, middle, 6);
    inner[1] = placed_job(0, 46, middle, 6);
    send_job(inner[0]);
    send_job(inner[1]);
    drain();
    foreach (inner[g])
      require(stops_at(inner[g], 2, middle) && words_nonzero(inner[g]),
              "layer stop after a position inside iteration 2");

    // pairs, a stop on one side: the row test, the iteration test and the
    // boundary check
    a = placed_job(0, 46, middle, 6);
    b = capped_half(0, 46, 3);
    send_group('{a, b});
    require(is_pair(a, b) && stops_at(a, 2, middle) && b.exp_iters == 3,
            "pair, first half stops inside an iteration");
    a = capped_half(0, 46, 3);
    b = placed_job(0, 46, middle, 6);
    send_group('{a, b});
    require(is_pair(a, b) && stops_at(b, 2, middle) && a.exp_iters == 3,
            "pair, second half stops inside an iteration");
    a    = half_job(0, 46, 10, 1'b0);
    a.et = 1;
    b    = half_job(0, 46, 6, 1'b1);
    send_group('{a, b});
    require(is_pair(a, b) && a.exp_early && a.exp_iters < b.exp_iters && words_nonzero(b),
            "pair, first half ends on the iteration test");
    a         = half_job(1, 20, 4, 1'b0);
    b         = half_job(1, 20, 4, 1'b1);
    b.stop_at = 2;
    send_group('{a, b});
    require(is_pair(a, b) && b.exp_iters == 2 && a.exp_iters == 4,
            "pair, boundary check stops the second half");
    $display("trace: 32-iteration job last word %s, full jobs %0d and %0d slot writes, stops after position %0d",
             word_text(longest.exp_trace[ITER_MAX-1]), full[0].slot_writes, full[1].slot_writes,
             middle);
  endtask

  string all_cases[$] = '{
      "mixed_jobs",
      "et_not_confirmed",
      "scoreboard_release",
      "write_port_short_row",
      "rotation_commit",
      "time_load_stop",
      "late_flag",
      "pairs",
      "pair_refused",
      "weighted_tables",
      "layer_stop",
      "layer_positions",
      "layer_rows",
      "no_buffer",
      "trace"
  };

  task automatic run_case(input string name);
    int first_job;
    int errors_before;
    first_job     = jobs.size();
    errors_before = errors;

    // zero table in bank 0, random table in bank 1
    load_standard_tables();
    case (name)
      "mixed_jobs":           case_mixed_jobs();
      "et_not_confirmed":     case_et_not_confirmed();
      "scoreboard_release":   case_scoreboard_release();
      "write_port_short_row": case_write_port_short_row();
      "rotation_commit":      case_rotation_commit();
      "time_load_stop":       case_time_load_stop();
      "late_flag":            case_late_flag();
      "pairs":                case_pairs();
      "pair_refused":         case_pair_refused();
      "weighted_tables":      case_weighted_tables();
      "layer_stop":           case_layer_stop();
      "layer_positions":      case_layer_positions();
      "layer_rows":           case_layer_rows();
      "no_buffer":            case_no_buffer();
      "trace":                case_trace();
      default: begin
        $error("no case named %s", name);
        errors++;
      end
    endcase
    $display("CASE %s: %0d jobs, %s", name, jobs.size() - first_job,
             (errors == errors_before) ? "passed" : "FAILED");
  endtask

  initial begin
    string selected;

    errors               = 0;
    cycle                = 0;
    time_value           = '0;
    time_load            = 1'b0;
    time_load_value      = '0;
    rst_n                = 1'b0;
    job_in.valid         = 1'b0;
    job_in.job           = '0;
    pair_disable         = 1'b0;
    hd_hold              = 1'b0;
    app_load.claim_valid = 1'b0;
    app_load.claim_need  = NEED_NONE;
    app_load.done        = 1'b0;
    app_load.valid       = 1'b0;
    app_load.col         = '0;
    app_load.data        = '0;
    ofs_load.req         = 1'b0;
    ofs_load.req_bank    = 1'b0;
    ofs_load.req_format  = 1'b0;
    staged_format        = 1'b0;
    expect_format        = '{1'b0, 1'b0};
    ofs_load.wr_valid    = 1'b0;
    ofs_load.wr_addr     = '0;
    ofs_load.wr_data     = '0;
    ofs_load.done        = 1'b0;
    ofs_load.ok          = 1'b0;
    cap_if.cap           = '0;
    cap_if.skip          = '0;
    cap_if.t_start       = '0;
    foreach (active[slot]) active[slot] = null;
    foreach (cap_job[slot]) cap_job[slot] = null;
    pair_starts      = 0;
    decode_end_cycle = 0;
    trace_check      = 1'b1;
    trace_reports    = 0;
    trace_unknown_seen = 1'b0;
    busy_unknown_seen = 1'b0;
    // diagnostic only: +trace_check=0 leaves the trace slot writes unchecked
    void'($value$plusargs("trace_check=%d", trace_check));
    period_job       = null;
    foreach (active_stop_at[slot]) active_stop_at[slot] = 0;
    foreach (active_deadline[slot]) active_deadline[slot] = NO_DEADLINE;
    active_period = 0;
    last_finish   = 0;
    min_gap       = WATCHDOG;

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

    if (!$value$plusargs("case=%s", selected)) selected = CASE;
    if (selected == "all") foreach (all_cases[i]) run_case(all_cases[i]);
    else run_case(selected);

    begin
      int held_halves;
      held_halves = 0;
      for (int side = 0; side < SIDES; side++) begin
        for (int index = 0; index < BANKS_PER_SIDE; index++) begin
          if (!u_dut.u_app_banks.half_free[side][index]) held_halves++;
        end
      end
      if (held_halves != 0 || hd_reserved != 2'b00) begin
        $error("resources held after the last job: %0d APP half banks, hard decisions reserved %b",
               held_halves, hd_reserved);
        errors++;
      end
    end

    check_busy();
    if (period_job != null) report_period();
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
    if (rst_n && u_dut.u_sched.issue && active[0] != null && active[0] == period_job) begin
      if (read_first[u_dut.u_sched.head.iter] == 0) read_first[u_dut.u_sched.head.iter] = cycle;
      read_last[u_dut.u_sched.head.iter] = cycle;
    end
  end

  task automatic report_period();
    job_spec s;
    s = period_job;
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
