// =============================================================================
// tb_cnu.sv : check-node array and lane against a reference
// =============================================================================
module tb_cnu;
  import sk_pkg::*;

  localparam int CYCLE_LIMIT = 400_000;
  localparam int COLS = NCOL_MAX;
  localparam int ROWS = NROW_MAX;
  localparam int SLOTS = 64;
  localparam int NEVER = -1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                  pre_valid;
  logic      [IDX_W-1:0] pre_pos;
  c2v_word_t [LANES-1:0] pre_c2v_word;
  coef_t                 pre_coef_old;
  logic                  pre_first_iter;
  logic                  rd_valid;
  logic                  rd_first;
  logic                  rd_last;
  logic      [IDX_W-1:0] rd_pos;
  logic      [      5:0] rd_seq;
  app_t      [LANES-1:0] rd_app;
  logic                  wr_valid;
  logic                  wr_first;
  logic                  wr_last;
  logic      [IDX_W-1:0] wr_pos;
  logic      [      5:0] wr_seq;
  coef_t                 wr_coef;
  logic                  app_valid;
  app_t      [LANES-1:0] app_new;
  logic                  app_sign_flip_any;
  logic                  row_done;
  sides_t                row_parity_ok;
  sides_t                row_no_flip;
  logic                  c2v_wr_valid;
  c2v_word_t [LANES-1:0] c2v_wr_word;

  sk_cnu_array u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .pre_valid        (pre_valid),
      .pre_pos          (pre_pos),
      .pre_c2v_word     (pre_c2v_word),
      .pre_coef_old     (pre_coef_old),
      .pre_first_iter   (pre_first_iter),
      .rd_valid         (rd_valid),
      .rd_first         (rd_first),
      .rd_last          (rd_last),
      .rd_pos           (rd_pos),
      .rd_seq           (rd_seq),
      .rd_app           (rd_app),
      .wr_valid         (wr_valid),
      .wr_first         (wr_first),
      .wr_last          (wr_last),
      .wr_pos           (wr_pos),
      .wr_seq           (wr_seq),
      .wr_coef          (wr_coef),
      .app_valid        (app_valid),
      .app_new          (app_new),
      .app_sign_flip_any(app_sign_flip_any),
      .row_done         (row_done),
      .row_parity_ok    (row_parity_ok),
      .row_no_flip      (row_no_flip),
      .c2v_wr_valid     (c2v_wr_valid),
      .c2v_wr_word      (c2v_wr_word)
  );

  // ---------------------------------------------------------------------------
  // Test graph and reference state
  // ---------------------------------------------------------------------------
  int row_count;
  int row_deg[ROWS];
  int row_col[ROWS][DEG_MAX];
  int row_order[ROWS][DEG_MAX];  // write order as read positions

  int app_mem[COLS][LANES];
  int c2v_mem[ROWS][DEG_MAX][LANES];  // C2V applied on the last visit
  coef_t coef_mem[ROWS][DEG_MAX];  // entry applied on the last visit
  c2v_word_t word_mem[ROWS][LANES];
  int busy_until[COLS];

  // Table modes. The OFS_* modes keep every weight code at 0 (weight 1.0).
  typedef enum int {
    OFS_ZERO,
    OFS_SMALL,
    OFS_LARGE,
    OFS_ANY,
    COEF_NORMALIZED,
    COEF_UNIFORM,
    COEF_ANY
  } ofs_mode_e;

  coef_t job_coef;  // entry of the uniform modes

  // ---------------------------------------------------------------------------
  // Planned write inputs and expected outputs, keyed by cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    bit first;
    bit last;
    int pos;
    int seq;
    coef_t coef;
  } wr_plan_t;

  typedef struct {
    app_t [LANES-1:0] app;
    bit               flip_any;
    bit               done;
    sides_t           parity_ok;
    sides_t           no_flip;
  } out_plan_t;

  wr_plan_t              wr_plan              [int];
  out_plan_t             out_plan             [int];
  c2v_word_t [LANES-1:0] word_plan            [int];

  int                    cycle = 0;
  int                    errors = 0;
  int                    outputs_checked = 0;
  int                    rows_checked = 0;

  // coverage of the corners the reference reached
  int                    cov_v2c_max = 0;
  int                    cov_v2c_min = 0;
  int                    cov_sat_pos = 0;
  int                    cov_sat_neg = 0;
  int                    cov_tie_min1 = 0;
  int                    cov_all_max = 0;
  int                    cov_ofs_over = 0;
  int                    cov_weight_clamp = 0;
  int                    cov_weight_below = 0;
  int                    cov_deg3 = 0;
  int                    cov_deg19 = 0;
  int                    cov_flip = 0;
  int                    cov_parity_bad = 0;
  int                    cov_parity_alone     [SIDES] = '{0, 0};
  int                    cov_no_flip_alone    [SIDES] = '{0, 0};

  // ---------------------------------------------------------------------------
  // Lane reference
  // ---------------------------------------------------------------------------
  function automatic int sat127(int value);
    if (value > 127) return 127;
    if (value < -127) return -127;
    return value;
  endfunction

  function automatic int abs_val(int value);
    return (value < 0) ? -value : value;
  endfunction

  // C2V magnitude of minimum m under weight code v and offset o
  function automatic int weighted_mag(int code, int m, int o);
    int weight, scaled, mag;
    weight = code ^ 8;
    scaled = (weight * m + 4) / 8;
    mag    = scaled - o;
    if (mag < 0) return 0;
    if (mag > 31) return 31;
    return mag;
  endfunction

  // Row update of one lane from the APP values read, the C2V applied on the
  // last visit and the new entries. Returns the new word, writes new APP and C2V.
  function automatic c2v_word_t lane_row(input int row, input int lane, input int reads[DEG_MAX],
                                         input bit first_iter, input coef_t coef_new[DEG_MAX],
                                         output int app_out[DEG_MAX], output int c2v_out[DEG_MAX]);
    int v2c[DEG_MAX];
    bit sgn[DEG_MAX];
    int min1, min2, index, deg;
    c2v_word_t word;
    deg   = row_deg[row];
    min1  = 31;
    min2  = 31;
    index = 0;
    word  = '0;
    for (int k = 0; k < deg; k++) begin
      int m;
      v2c[k] = reads[k] - (first_iter ? 0 : c2v_mem[row][k][lane]);
      if (v2c[k] == 158) cov_v2c_max++;
      if (v2c[k] == -158) cov_v2c_min++;
      m      = (abs_val(v2c[k]) > 31) ? 31 : abs_val(v2c[k]);
      sgn[k] = v2c[k] < 0;
      if (m < min1) begin
        min2  = min1;
        min1  = m;
        index = k;
      end else if (m < min2) begin
        min2 = m;
      end
      if (k > 0 && m == min1) cov_tie_min1++;
      word.signs[k] = sgn[k];
    end
    if (min1 == 31 && min2 == 31) cov_all_max++;
    word.min1  = mag_t'(min1);
    word.min2  = mag_t'(min2);
    word.index = IDX_W'(index);
    for (int j = 0; j < deg; j++) begin
      int mag, sum, m, code, ofs;
      bit sign;
      m    = (j == index) ? min2 : min1;
      code = int'(coef_new[j].wcode);
      ofs  = int'(coef_new[j].ofs);
      mag  = weighted_mag(code, m, ofs);
      if (code == 0 && m < ofs) cov_ofs_over++;
      if (code != 0 && ((code ^ 8) * m + 4) / 8 - ofs > 31) cov_weight_clamp++;
      if (code > 8 && m > 0 && mag < m) cov_weight_below++;
      sign = 1'b0;
      for (int k = 0; k < deg; k++) begin
        if (k != j) sign ^= sgn[k];
      end
      c2v_out[j] = sign ? -mag : mag;
      sum        = v2c[j] + c2v_out[j];
      if (sum > 127) cov_sat_pos++;
      if (sum < -127) cov_sat_neg++;
      app_out[j] = sat127(sum);
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Row plan at its last read
  // ---------------------------------------------------------------------------
  int app_read[DEG_MAX] [LANES];
  int seq_read[DEG_MAX];

  task automatic finish_row(int row, int last_cycle, bit first_iter, ofs_mode_e mode);
    coef_t coef_new[DEG_MAX];
    int app_out[LANES][DEG_MAX];
    int c2v_out[LANES][DEG_MAX];
    c2v_word_t [LANES-1:0] words;
    bit parity[LANES];
    sides_t row_flip;
    int deg;
    deg = row_deg[row];
    if (deg == 3) cov_deg3++;
    if (deg == DEG_MAX) cov_deg19++;

    for (int k = 0; k < DEG_MAX; k++) begin
      coef_new[k] = '0;
      case (mode)
        OFS_ZERO: coef_new[k].ofs = '0;
        OFS_SMALL: coef_new[k].ofs = ofs_t'($urandom_range(0, 3));
        OFS_LARGE: coef_new[k].ofs = ofs_t'($urandom_range(8, 15));
        OFS_ANY: coef_new[k].ofs = ofs_t'($urandom_range(0, 15));
        COEF_NORMALIZED, COEF_UNIFORM: coef_new[k] = job_coef;
        default: coef_new[k] = coef_t'($urandom_range(0, 255));
      endcase
    end

    for (int lane = 0; lane < LANES; lane++) begin
      int reads[DEG_MAX];
      int apps [DEG_MAX];
      int c2vs [DEG_MAX];
      for (int k = 0; k < DEG_MAX; k++) reads[k] = (k < deg) ? app_read[k][lane] : 0;
      words[lane] = lane_row(row, lane, reads, first_iter, coef_new, apps, c2vs);
      for (int k = 0; k < deg; k++) begin
        app_out[lane][k] = apps[k];
        c2v_out[lane][k] = c2vs[k];
      end
      parity[lane] = 1'b0;
    end

    word_plan[last_cycle+2] = words;
    row_flip = SIDES_NONE;
    for (int i = 0; i < deg; i++) begin
      int j;
      wr_plan_t wp;
      out_plan_t op;
      j                       = row_order[row][i];
      wp.first                = (i == 0);
      wp.last                 = (i == deg - 1);
      wp.pos                  = j;
      wp.seq                  = seq_read[j];
      wp.coef                 = coef_new[j];
      wr_plan[last_cycle+2+i] = wp;

      // flags per side of the lanes
      op.flip_any             = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        bit new_sign;
        op.app[lane] = app_t'(app_out[lane][j]);
        new_sign     = app_out[lane][j] < 0;
        if (new_sign != (app_read[j][lane] < 0)) begin
          op.flip_any = 1'b1;
          row_flip[lane/HALF_LANES] = 1'b1;
        end
        parity[lane] ^= new_sign;
      end
      op.done      = wp.last;
      op.parity_ok = SIDES_FULL;
      for (int lane = 0; lane < LANES; lane++) begin
        if (parity[lane]) op.parity_ok[lane/HALF_LANES] = 1'b0;
      end
      op.no_flip = ~row_flip;
      if (op.flip_any) cov_flip++;
      if (op.done && op.parity_ok != SIDES_FULL) cov_parity_bad++;
      for (int side = 0; side < SIDES; side++) begin
        if (op.done && op.parity_ok == sides_t'(1 << side)) cov_parity_alone[side]++;
        if (op.done && op.no_flip == sides_t'(1 << side)) cov_no_flip_alone[side]++;
      end
      out_plan[last_cycle+5+i] = op;

      // column state after the write
      busy_until[row_col[row][j]] = last_cycle + 5 + i;
      for (int lane = 0; lane < LANES; lane++) begin
        app_mem[row_col[row][j]][lane] = app_out[lane][j];
        c2v_mem[row][j][lane]          = c2v_out[lane][j];
      end
      coef_mem[row][j] = coef_new[j];
    end
    for (int lane = 0; lane < LANES; lane++) word_mem[row][lane] = words[lane];
  endtask

  // ---------------------------------------------------------------------------
  // Output scoring
  // ---------------------------------------------------------------------------
  task automatic score();
    if (out_plan.exists(cycle)) begin
      out_plan_t op;
      op = out_plan[cycle];
      outputs_checked++;
      if (app_valid !== 1'b1) begin
        errors++;
        $error("cycle %0d: app_valid low, a write was expected", cycle);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (app_new[lane] !== op.app[lane]) begin
          errors++;
          if (errors < 20)
            $error(
                "cycle %0d lane %0d: app_new %0d, expected %0d",
                cycle,
                lane,
                app_new[lane],
                op.app[lane]
            );
        end
      end
      if (app_sign_flip_any !== op.flip_any) begin
        errors++;
        $error("cycle %0d: app_sign_flip_any %b, expected %b", cycle, app_sign_flip_any,
               op.flip_any);
      end
      if (row_done !== op.done) begin
        errors++;
        $error("cycle %0d: row_done %b, expected %b", cycle, row_done, op.done);
      end
      if (op.done) begin
        rows_checked++;
        if (row_parity_ok !== op.parity_ok || row_no_flip !== op.no_flip) begin
          errors++;
          $error("cycle %0d: row_parity_ok %b row_no_flip %b per side, expected %b %b", cycle,
                 row_parity_ok, row_no_flip, op.parity_ok, op.no_flip);
        end
      end
      out_plan.delete(cycle);
    end else if (app_valid !== 1'b0 || row_done !== 1'b0) begin
      errors++;
      $error("cycle %0d: app_valid %b row_done %b, no write expected", cycle, app_valid, row_done);
    end

    if (word_plan.exists(cycle)) begin
      if (c2v_wr_valid !== 1'b1) begin
        errors++;
        $error("cycle %0d: c2v_wr_valid low, a word was expected", cycle);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (c2v_wr_word[lane] !== word_plan[cycle][lane]) begin
          errors++;
          if (errors < 20)
            $error(
                "cycle %0d lane %0d: C2V word %h, expected %h",
                cycle,
                lane,
                c2v_wr_word[lane],
                word_plan[cycle][lane]
            );
        end
      end
      word_plan.delete(cycle);
    end else if (c2v_wr_valid !== 1'b0) begin
      errors++;
      $error("cycle %0d: c2v_wr_valid high, no word expected", cycle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  task automatic drive_write();
    if (wr_plan.exists(cycle)) begin
      wr_valid = 1'b1;
      wr_first = wr_plan[cycle].first;
      wr_last  = wr_plan[cycle].last;
      wr_pos   = IDX_W'(wr_plan[cycle].pos);
      wr_seq   = 6'(wr_plan[cycle].seq);
      wr_coef  = wr_plan[cycle].coef;
      wr_plan.delete(cycle);
    end else begin
      wr_valid = 1'b0;
      wr_first = 1'($urandom);
      wr_last  = 1'($urandom);
      wr_pos   = IDX_W'($urandom);
      wr_seq   = 6'($urandom);
      wr_coef  = coef_t'($urandom);
    end
  endtask

  // A read is decided one cycle ahead: its rebuild inputs go out on pre_* in
  // the deciding cycle and its APP column on rd_* in the next.
  typedef struct {
    bit               valid;
    bit               first;
    bit               last;
    int               pos;
    int               seq;
    app_t [LANES-1:0] app;
  } rd_plan_t;

  rd_plan_t rd_next;

  task automatic idle_pre();
    pre_valid      = 1'b0;
    pre_pos        = IDX_W'($urandom);
    pre_coef_old   = coef_t'($urandom);
    pre_first_iter = 1'($urandom);
    for (int lane = 0; lane < LANES; lane++) pre_c2v_word[lane] = c2v_word_t'({$urandom, $urandom});
  endtask

  task automatic idle_read();
    rd_valid = 1'b0;
    rd_first = 1'($urandom);
    rd_last  = 1'($urandom);
    rd_pos   = IDX_W'($urandom);
    rd_seq   = 6'($urandom);
    for (int lane = 0; lane < LANES; lane++) rd_app[lane] = app_t'($urandom);
  endtask

  task automatic drive_read();
    if (rd_next.valid) begin
      rd_valid      = 1'b1;
      rd_first      = rd_next.first;
      rd_last       = rd_next.last;
      rd_pos        = IDX_W'(rd_next.pos);
      rd_seq        = 6'(rd_next.seq);
      rd_app        = rd_next.app;
      rd_next.valid = 1'b0;
    end else begin
      idle_read();
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    score();
    drive_write();
    drive_read();
    idle_pre();
  endtask

  int seq_next = 0;
  int last_read_cycle = -1000;
  int last_read_deg = 0;

  // One pass over rows 0..row_count-1. Reads wait for busy columns and for the
  // write window of the previous row, and take random bubbles. Inside a row the
  // compressed word stays on pre_c2v_word through the bubbles, as the store
  // holds it.
  task automatic run_iteration(bit first_iter, ofs_mode_e mode, int bubble_pct);
    for (int row = 0; row < row_count; row++) begin
      c2v_word_t [LANES-1:0] words;
      for (int lane = 0; lane < LANES; lane++) begin
        words[lane] = first_iter ? c2v_word_t'({$urandom, $urandom}) : word_mem[row][lane];
      end
      for (int k = 0; k < row_deg[row]; k++) begin
        int col, read_cycle;
        col = row_col[row][k];
        forever begin
          next_cycle();
          read_cycle = cycle + 1;
          if (busy_until[col] >= read_cycle || (k > 0 && $urandom_range(
                  0, 99
              ) < bubble_pct) ||
                  (k == row_deg[row] - 1 && read_cycle < last_read_cycle + last_read_deg)) begin
            if (k > 0) pre_c2v_word = words;
          end else begin
            break;
          end
        end
        pre_valid       = 1'b1;
        pre_pos         = IDX_W'(k);
        pre_coef_old    = first_iter ? coef_t'($urandom) : coef_mem[row][k];
        pre_first_iter  = first_iter;
        pre_c2v_word    = words;
        rd_next.valid   = 1'b1;
        rd_next.first   = (k == 0);
        rd_next.last    = (k == row_deg[row] - 1);
        rd_next.pos     = k;
        rd_next.seq     = seq_next;
        seq_read[k]     = seq_next;
        seq_next        = (seq_next + 1) % SLOTS;
        busy_until[col] = read_cycle + 1_000_000;
        for (int lane = 0; lane < LANES; lane++) begin
          rd_next.app[lane] = app_t'(app_mem[col][lane]);
          app_read[k][lane] = app_mem[col][lane];
        end
        if (k == row_deg[row] - 1) begin
          finish_row(row, read_cycle, first_iter, mode);
          last_read_cycle = read_cycle;
          last_read_deg   = row_deg[row];
        end
      end
    end
  endtask

  task automatic drain();
    repeat (DEG_MAX + 12) next_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // Test graphs
  // ---------------------------------------------------------------------------
  task automatic make_rows(int count, int deg_lo, int deg_hi);
    row_count = count;
    for (int row = 0; row < count; row++) begin
      int pick[COLS];
      row_deg[row] = (row == 0) ? deg_lo : (row == 1) ? deg_hi : $urandom_range(deg_lo, deg_hi);
      for (int c = 0; c < COLS; c++) pick[c] = c;
      pick.shuffle();
      for (int k = 0; k < row_deg[row]; k++) begin
        row_col[row][k]   = pick[k];
        row_order[row][k] = k;
      end
      for (int k = row_deg[row] - 1; k > 0; k--) begin
        int other, swap;
        other = $urandom_range(0, k);
        swap = row_order[row][k];
        row_order[row][k] = row_order[row][other];
        row_order[row][other] = swap;
      end
    end
  endtask

  // App init: range picks uniform values in +-range, or only +-range itself
  // when extremes is set.
  task automatic init_app(int range, bit extremes);
    for (int c = 0; c < COLS; c++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (extremes) app_mem[c][lane] = $urandom_range(0, 1) != 0 ? range : -range;
        else app_mem[c][lane] = $signed($urandom_range(0, 2 * range)) - range;
      end
    end
  endtask

  // One side's lanes start steady at +range and the other side's at random
  // values, so that the flags of the two sides differ.
  task automatic init_app_steady(int range, int steady_side);
    for (int c = 0; c < COLS; c++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane / HALF_LANES == steady_side) app_mem[c][lane] = range;
        else app_mem[c][lane] = $signed($urandom_range(0, 62)) - 31;
      end
    end
  endtask

  task automatic run_job(string name, int iterations, ofs_mode_e mode, int bubble_pct);
    int rows_before;
    rows_before = rows_checked;
    for (int it = 0; it < iterations; it++) begin
      run_iteration(it == 0, mode, bubble_pct);
    end
    drain();
    $display("tb_cnu: %0d rows checked in %s", rows_checked - rows_before, name);
  endtask

  // ---------------------------------------------------------------------------
  // Lane alone: every weight code, minimum and offset on both sides
  // ---------------------------------------------------------------------------
  c2v_word_t               lane_pre_c2v_word;
  logic      [  IDX_W-1:0] lane_pre_pos;
  logic      [DEG_MAX-1:0] lane_pre_sel;
  coef_t                   lane_pre_coef_old;
  logic                    lane_pre_first_iter;
  app_t                    lane_rd_app;
  v2c_t                    lane_v2c;
  logic                    lane_app_sign;
  logic                    lane_upd_valid;
  logic                    lane_upd_first;
  logic                    lane_upd_last;
  logic      [  IDX_W-1:0] lane_upd_pos;
  logic      [DEG_MAX-1:0] lane_upd_sel;
  c2v_word_t               lane_row_word;
  logic      [  IDX_W-1:0] lane_wr_pos;
  logic      [DEG_MAX-1:0] lane_wr_sel;
  coef_t                   lane_wr_coef;
  v2c_t                    lane_sum_v2c;
  logic                    lane_sum_app_sign;
  logic                    lane_out_valid;
  logic                    lane_out_first;
  logic                    lane_flip;
  logic                    lane_parity_next;
  app_t                    lane_app_new;

  sk_cnu_lane u_lane (
      .clk           (clk),
      .pre_c2v_word  (lane_pre_c2v_word),
      .pre_pos       (lane_pre_pos),
      .pre_sel       (lane_pre_sel),
      .pre_coef_old  (lane_pre_coef_old),
      .pre_first_iter(lane_pre_first_iter),
      .rd_app        (lane_rd_app),
      .v2c           (lane_v2c),
      .app_sign      (lane_app_sign),
      .upd_valid     (lane_upd_valid),
      .upd_first     (lane_upd_first),
      .upd_last      (lane_upd_last),
      .upd_pos       (lane_upd_pos),
      .upd_sel       (lane_upd_sel),
      .row_word      (lane_row_word),
      .wr_pos        (lane_wr_pos),
      .wr_sel        (lane_wr_sel),
      .wr_coef       (lane_wr_coef),
      .sum_v2c       (lane_sum_v2c),
      .sum_app_sign  (lane_sum_app_sign),
      .out_valid     (lane_out_valid),
      .out_first     (lane_out_first),
      .flip          (lane_flip),
      .parity_next   (lane_parity_next),
      .app_new       (lane_app_new)
  );

  typedef struct {
    bit first;
    bit last;
    int pos;
  } lane_upd_t;

  int        lane_cycle = 0;
  int        lane_app_plan    [int];
  lane_upd_t lane_upd_plan    [int];
  int        lane_sum_plan    [int];
  int        lane_v2c_expect  [int];
  int        lane_app_expect  [int];
  bit        lane_cov_old     [16]  [32][16];
  bit        lane_cov_new     [16]  [32][16];
  int        lane_checked = 0;
  int        lane_missing = 0;
  bit        lane_done = 1'b0;

  function automatic logic [DEG_MAX-1:0] one_hot(int pos);
    return DEG_MAX'(1) << pos;
  endfunction

  // Drives the planned inputs of the new cycle and checks the outputs due in it
  task automatic lane_step();
    @(negedge clk);
    lane_cycle++;

    if (lane_v2c_expect.exists(lane_cycle)) begin
      lane_checked++;
      if (lane_v2c !== v2c_t'(lane_v2c_expect[lane_cycle])) begin
        errors++;
        if (errors < 20)
          $error(
              "lane cycle %0d: v2c %0d, expected %0d",
              lane_cycle,
              lane_v2c,
              lane_v2c_expect[lane_cycle]
          );
      end
      lane_v2c_expect.delete(lane_cycle);
    end
    if (lane_app_expect.exists(lane_cycle)) begin
      lane_checked++;
      if (lane_app_new !== app_t'(lane_app_expect[lane_cycle])) begin
        errors++;
        if (errors < 20)
          $error(
              "lane cycle %0d: app_new %0d, expected %0d",
              lane_cycle,
              lane_app_new,
              lane_app_expect[lane_cycle]
          );
      end
      lane_app_expect.delete(lane_cycle);
    end

    lane_rd_app = lane_app_plan.exists(lane_cycle) ? app_t'(lane_app_plan[lane_cycle]) :
        app_t'($urandom);
    lane_app_plan.delete(lane_cycle);

    if (lane_upd_plan.exists(lane_cycle)) begin
      lane_upd_valid = 1'b1;
      lane_upd_first = lane_upd_plan[lane_cycle].first;
      lane_upd_last  = lane_upd_plan[lane_cycle].last;
      lane_upd_pos   = IDX_W'(lane_upd_plan[lane_cycle].pos);
      lane_upd_sel   = one_hot(lane_upd_plan[lane_cycle].pos);
      lane_upd_plan.delete(lane_cycle);
    end else begin
      lane_upd_valid = 1'b0;
      lane_upd_first = 1'($urandom);
      lane_upd_last  = 1'($urandom);
      lane_upd_pos   = IDX_W'($urandom);
      lane_upd_sel   = DEG_MAX'($urandom);
    end

    lane_sum_v2c = lane_sum_plan.exists(lane_cycle) ? v2c_t'(lane_sum_plan[lane_cycle]) :
        v2c_t'($urandom);
    lane_sum_plan.delete(lane_cycle);
    lane_sum_app_sign   = 1'($urandom);
    lane_out_valid      = 1'($urandom);
    lane_out_first      = 1'($urandom);

    lane_pre_c2v_word   = c2v_word_t'({$urandom, $urandom});
    lane_pre_pos        = IDX_W'($urandom);
    lane_pre_sel        = DEG_MAX'($urandom);
    lane_pre_coef_old   = coef_t'($urandom);
    lane_pre_first_iter = 1'($urandom);
    lane_wr_pos         = IDX_W'($urandom);
    lane_wr_sel         = DEG_MAX'($urandom);
    lane_wr_coef        = coef_t'($urandom);
  endtask

  // Old C2V rebuilt from minimum m at position pos, with the other minimum,
  // index and signs drawn at random around it. V2C is due two cycles later.
  task automatic lane_old(int code, int m, int ofs, bit at_index, bit first_iter);
    c2v_word_t word;
    int pos, c2v, app, mag;
    bit sign;
    word = c2v_word_t'({$urandom, $urandom});
    pos  = $urandom_range(0, DEG_MAX - 1);
    if (at_index) begin
      word.index = IDX_W'(pos);
      word.min2  = mag_t'(m);
      word.min1  = mag_t'($urandom_range(0, m));
    end else begin
      word.index = IDX_W'((pos + $urandom_range(1, DEG_MAX - 1)) % DEG_MAX);
      word.min1  = mag_t'(m);
      word.min2  = mag_t'($urandom_range(m, 31));
    end
    lane_step();
    lane_pre_c2v_word   = word;
    lane_pre_pos        = IDX_W'(pos);
    lane_pre_sel        = one_hot(pos);
    lane_pre_coef_old   = '{wcode: wcode_t'(code), ofs: ofs_t'(ofs)};
    lane_pre_first_iter = first_iter;

    sign                = 1'b0;
    for (int k = 0; k < DEG_MAX; k++) if (k != pos) sign ^= word.signs[k];
    mag = weighted_mag(code, m, ofs);
    c2v = first_iter ? 0 : sign ? -mag : mag;
    app = $urandom_range(0, 254) - 127;
    lane_app_plan[lane_cycle+1] = app;
    lane_v2c_expect[lane_cycle+2] = app - c2v;
    if (!first_iter) lane_cov_old[code][m][ofs] = 1'b1;
  endtask

  // One row through the minimum tracking, then writes of every entry at the
  // index and at another position. The row's minimum m is min1 or min2.
  task automatic lane_row_writes(int m, bit as_min2);
    int deg, spot, other, min1, min2, index, parity;
    int value[DEG_MAX];
    bit sgn  [DEG_MAX];
    deg   = $urandom_range(3, DEG_MAX);
    spot  = $urandom_range(0, deg - 1);
    other = (spot + $urandom_range(1, deg - 1)) % deg;
    for (int k = 0; k < deg; k++) begin
      int mag;
      if (k == spot) mag = m;
      else if (as_min2 && k == other) mag = $urandom_range(0, m);
      else mag = $urandom_range(m, 127);
      sgn[k]   = (mag != 0) && ($urandom_range(0, 1) != 0);
      value[k] = sgn[k] ? -mag : mag;
    end

    // reference minima
    min1   = 31;
    min2   = 31;
    index  = 0;
    parity = 0;
    for (int k = 0; k < deg; k++) begin
      int mag;
      mag = (abs_val(value[k]) > 31) ? 31 : abs_val(value[k]);
      if (mag < min1) begin
        min2  = min1;
        min1  = mag;
        index = k;
      end else if (mag < min2) begin
        min2 = mag;
      end
      parity ^= int'(sgn[k]);
    end

    // rows are read in the first iteration, so V2C equals the APP value
    for (int k = 0; k < deg; k++) begin
      lane_upd_t upd;
      lane_step();
      lane_pre_first_iter         = 1'b1;
      lane_app_plan[lane_cycle+1] = value[k];
      upd.first                   = (k == 0);
      upd.last                    = (k == deg - 1);
      upd.pos                     = k;
      lane_upd_plan[lane_cycle+2] = upd;
    end
    repeat (3) lane_step();

    for (int entry = 0; entry < 256; entry++) begin
      for (int pass = 0; pass < 2; pass++) begin
        int pos, code, ofs, chosen, mag, c2v, sum, expect_app;
        bit sign;
        pos = (pass == 0) ? index : (index + $urandom_range(1, deg - 1)) % deg;
        code = entry >> 4;
        ofs = entry & 15;
        chosen = (pos == index) ? min2 : min1;
        lane_step();
        lane_wr_pos                     = IDX_W'(pos);
        lane_wr_sel                     = one_hot(pos);
        lane_wr_coef                    = coef_t'(entry);
        mag                             = weighted_mag(code, chosen, ofs);
        sign                            = 1'(parity) ^ sgn[pos];
        c2v                             = sign ? -mag : mag;
        sum                             = $urandom_range(0, 316) - 158;
        expect_app                      = sat127(sum + c2v);
        lane_sum_plan[lane_cycle+1]     = sum;
        lane_app_expect[lane_cycle+3]   = expect_app;
        lane_cov_new[code][chosen][ofs] = 1'b1;
      end
    end
    repeat (4) lane_step();
  endtask

  initial begin
    lane_step();
    wait (rst_n);

    for (int code = 0; code < 16; code++) begin
      for (int m = 0; m < 32; m++) begin
        for (int ofs = 0; ofs < 16; ofs++) begin
          lane_old(code, m, ofs, 1'b0, 1'b0);
          lane_old(code, m, ofs, 1'b1, 1'b0);
          if ($urandom_range(0, 7) == 0) lane_old(code, m, ofs, $urandom_range(0, 1), 1'b1);
        end
      end
    end
    repeat (3) lane_step();

    for (int m = 0; m < 32; m++) begin
      lane_row_writes(m, 1'b0);
      lane_row_writes(m, 1'b1);
    end

    for (int code = 0; code < 16; code++) begin
      for (int m = 0; m < 32; m++) begin
        for (int ofs = 0; ofs < 16; ofs++) begin
          if (!lane_cov_old[code][m][ofs]) lane_missing++;
          if (!lane_cov_new[code][m][ofs]) lane_missing++;
        end
      end
    end
    if (lane_missing != 0 || lane_v2c_expect.num() != 0 || lane_app_expect.num() != 0) begin
      errors++;
      $error("tb_cnu: lane sweep left %0d entries uncovered, %0d checks unmet", lane_missing,
             lane_v2c_expect.num() + lane_app_expect.num());
    end
    $display("tb_cnu: lane sweep %0d checks, every code, minimum and offset on both sides",
             lane_checked);
    lane_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    for (int c = 0; c < COLS; c++) busy_until[c] = NEVER;
    rd_next.valid = 1'b0;
    idle_read();
    idle_pre();
    drive_write();
    repeat (4) next_cycle();
    rst_n = 1'b1;
    repeat (2) next_cycle();

    // saturation corners: APP +-127, zero offsets so C2V reaches +-31
    make_rows(12, 3, DEG_MAX);
    init_app(127, 1'b1);
    run_job("saturation", 6, OFS_ZERO, 0);

    // ties: few distinct magnitudes
    make_rows(16, 3, DEG_MAX);
    init_app(3, 1'b0);
    run_job("ties", 4, OFS_SMALL, 20);

    // every magnitude clamped to 31
    make_rows(6, 3, DEG_MAX);
    init_app(60, 1'b1);
    run_job("all-31", 2, OFS_ZERO, 0);

    // offsets larger than the minima
    make_rows(16, 3, DEG_MAX);
    init_app(20, 1'b0);
    run_job("large-ofs", 4, OFS_LARGE, 10);

    // random rows and offsets over several iterations
    make_rows(ROWS, 3, DEG_MAX);
    init_app(31, 1'b0);
    run_job("random", 8, OFS_ANY, 15);

    make_rows(ROWS, 3, 10);
    init_app(127, 1'b0);
    run_job("random-wide", 6, OFS_SMALL, 5);

    // weights: normalized min-sum, uniform entries, random per-edge entries
    make_rows(ROWS, 3, DEG_MAX);
    init_app(40, 1'b0);
    job_coef = '{wcode: wcode_t'(6 ^ WEIGHT_ONE), ofs: '0};
    run_job("normalized", 6, COEF_NORMALIZED, 10);

    make_rows(ROWS, 3, DEG_MAX);
    init_app(31, 1'b0);
    job_coef = '{wcode: wcode_t'(12 ^ WEIGHT_ONE), ofs: ofs_t'(2)};
    run_job("uniform", 6, COEF_UNIFORM, 10);

    make_rows(ROWS, 3, DEG_MAX);
    init_app(60, 1'b0);
    run_job("random-coef", 8, COEF_ANY, 15);

    make_rows(12, 3, DEG_MAX);
    init_app(127, 1'b1);
    run_job("saturation-coef", 6, COEF_ANY, 0);

    // one side steady, the other side random
    for (int side = 0; side < SIDES; side++) begin
      make_rows(ROWS, 3, DEG_MAX);
      init_app_steady(60, side);
      run_job(side == SIDE_LOWER ? "steady-lower" : "steady-upper", 3, OFS_SMALL, 10);
    end

    // reset in mid-traffic, then a row right after it
    make_rows(4, 8, 12);
    init_app(31, 1'b0);
    fork
      run_iteration(1'b1, OFS_ANY, 0);
    join_none
    repeat (20) @(negedge clk);
    disable fork;
    rst_n = 1'b0;
    rd_next.valid = 1'b0;
    idle_read();
    idle_pre();
    wr_plan.delete();
    out_plan.delete();
    word_plan.delete();
    for (int c = 0; c < COLS; c++) busy_until[c] = NEVER;
    last_read_cycle = -1000;
    next_cycle();
    rst_n = 1'b1;
    run_job("after-reset", 2, COEF_ANY, 0);
    wait (lane_done);

    $display("tb_cnu: coverage v2c=158 %0d, v2c=-158 %0d, sat+ %0d, sat- %0d", cov_v2c_max,
             cov_v2c_min, cov_sat_pos, cov_sat_neg);
    $display("tb_cnu: coverage ties %0d, all-31 rows %0d, offset over min %0d", cov_tie_min1,
             cov_all_max, cov_ofs_over);
    $display("tb_cnu: coverage weighted above 31 %0d, weighted below min %0d", cov_weight_clamp,
             cov_weight_below);
    $display("tb_cnu: coverage degree-3 rows %0d, degree-19 rows %0d, flips %0d, odd rows %0d",
             cov_deg3, cov_deg19, cov_flip, cov_parity_bad);
    $display("tb_cnu: coverage rows even on one side only %0d lower, %0d upper",
             cov_parity_alone[0], cov_parity_alone[1]);
    $display("tb_cnu: coverage rows without flips on one side only %0d lower, %0d upper",
             cov_no_flip_alone[0], cov_no_flip_alone[1]);
    if (cov_v2c_max == 0 || cov_v2c_min == 0 || cov_sat_pos == 0 || cov_sat_neg == 0 ||
        cov_tie_min1 == 0 || cov_all_max == 0 || cov_ofs_over == 0 || cov_weight_clamp == 0 ||
        cov_weight_below == 0 || cov_deg3 == 0 ||
        cov_deg19 == 0 || cov_flip == 0 || cov_parity_bad == 0 || cov_parity_alone[0] == 0 ||
        cov_parity_alone[1] == 0 || cov_no_flip_alone[0] == 0 || cov_no_flip_alone[1] == 0) begin
      errors++;
      $error("tb_cnu: a coverage corner was not reached");
    end
    $display("tb_cnu: %0d writes and %0d rows checked, %0d errors", outputs_checked, rows_checked,
             errors);
    if (errors == 0 && rows_checked > 0 && lane_missing == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $error("tb_cnu: watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

endmodule
