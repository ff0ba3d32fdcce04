// =============================================================================
// sk_dec_core.sv : layered decoder core with control and memories
// =============================================================================
module sk_dec_core
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job stages
    sk_job_if.dst job_in,
    sk_job_if.src job_out,

    // loaders, deadline scheduler and hard-decision buffers
    sk_app_load_if.banks app_load,
    sk_ofs_load_if.banks ofs_load,
    sk_cap_if.decoder    cap_link,
    sk_hd_if.decoder     hd,

    // pairing off (CTRL.pair_disable)
    input logic pair_disable,

    // a decode runs on either side
    output logic decode_busy,

    // APP write monitor, per side
    output sides_t                            mon_wr_valid,
    output logic   [ SIDES-1:0][JOB_ID_W-1:0] mon_wr_job,
    output logic   [ COL_W-1:0]               mon_wr_col,
    output logic   [  ZC_W-1:0]               mon_wr_rot,
    output logic   [ ROW_W-1:0]               mon_wr_row,
    output logic   [ITER_W-1:0]               mon_wr_iter,
    output app_t   [ LANES-1:0]               mon_wr_data
);

  localparam int SEQ_W = 6;
  localparam int REL_W = 16;

  // cycles from an APP write to its own-lane counts out of the check nodes
  localparam int COUNT_LATENCY = 2;
  localparam int COUNT_W = $clog2(HALF_LANES + 1);

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                                   sched_start;
  logic                                   sched_stop;
  logic                                   sched_stop_next;
  logic                                   job_bg;
  logic        [ SET_W-1:0]               job_set;
  logic        [  ZC_W-1:0]               job_zc;
  logic        [ ROW_W-1:0]               job_rows;
  logic        [ITER_W-1:0]               job_cap;
  logic        [ REL_W-1:0]               job_period;
  logic                                   sched_busy;

  logic                                   dec_acquire;
  sides_t                                 dec_sides;
  bank_index_t                            dec_index;
  logic                                   dec_release;
  sides_t                                 wr_sides;
  sides_t                                 wr_next_en;
  logic        [       1:0]               ofs_valid;
  logic        [       1:0]               ofs_pending;
  logic                                   lock_valid;
  logic                                   lock_bank;

  logic                                   app_rd_en;
  logic        [ COL_W-1:0]               app_rd_col;
  app_t        [ LANES-1:0]               app_rd_data;
  logic                                   rot_valid;
  logic        [  ZC_W-1:0]               rot_shift;
  app_t        [ LANES-1:0]               rot_data;

  logic                                   pre_valid;
  logic        [ IDX_W-1:0]               pre_pos;
  logic                                   pre_first_iter;
  logic                                   rd_valid;
  logic                                   rd_first;
  logic                                   rd_last;
  logic        [ IDX_W-1:0]               rd_pos;
  logic        [ SEQ_W-1:0]               rd_seq;

  logic                                   c2v_rd_en;
  logic        [ ROW_W-1:0]               c2v_rd_row;
  c2v_word_t   [ LANES-1:0]               c2v_rd_word;
  logic                                   cnu_c2v_wr_valid;
  c2v_word_t   [ LANES-1:0]               cnu_c2v_wr_word;
  logic                                   c2v_wr_en;
  logic        [ ROW_W-1:0]               c2v_wr_row;

  logic        [EDGE_W-1:0]               side_rd_edge;
  coef_t                                  side_rd_coef;
  logic                                   side_wr_en;
  logic        [EDGE_W-1:0]               side_wr_edge;
  coef_t                                  side_wr_coef;

  logic                                   ofs_rd_en;
  logic        [ITER_W-1:0]               ofs_rd_iter;
  logic        [EDGE_W-1:0]               ofs_rd_edge;
  coef_t                                  ofs_rd_data;

  logic                                   wr_valid;
  logic                                   wr_first;
  logic                                   wr_last;
  logic        [ IDX_W-1:0]               wr_pos;
  logic        [ SEQ_W-1:0]               wr_seq;
  coef_t                                  wr_coef;

  logic                                   commit_next_valid;
  logic        [ COL_W-1:0]               commit_next_col;
  logic                                   commit_valid;
  logic        [ COL_W-1:0]               commit_col;
  logic        [  ZC_W-1:0]               commit_shift;
  logic        [ ROW_W-1:0]               commit_row;
  logic        [ITER_W-1:0]               commit_iter;

  // The write valid and the flip flag of the check nodes repeat what the
  // schedule already knows, and only the bound checker reads them.
  // verilator lint_off UNUSEDSIGNAL
  logic                                   app_valid;
  logic                                   app_sign_flip_any;
  logic                                   rot_valid_out;
  // verilator lint_on UNUSEDSIGNAL
  app_t        [ LANES-1:0]               app_new;
  logic                                   row_done;
  sides_t                                 row_parity_ok;
  sides_t                                 row_no_flip;

  logic                                   hd_wr_valid;
  sides_t                                 hd_wr_sides;
  logic        [ COL_W-1:0]               hd_wr_col;
  logic        [ LANES-1:0]               hd_wr_bits;

  logic        [ SIDES-1:0][JOB_ID_W-1:0] side_job_id;

  logic        [ LANES-1:0]               lane_mask;
  logic        [ SIDES-1:0][ COUNT_W-1:0] flip_count;
  logic        [ SIDES-1:0][ COUNT_W-1:0] parity_count;
  logic                                   job_full;
  sides_t                                 trace_finish;

  // ===========================================================================
  // Control
  // ===========================================================================
  sk_dec_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_in         (job_in),
      .job_out        (job_out),
      .pair_disable   (pair_disable),
      .cap_link       (cap_link),
      .hd             (hd),
      .hd_wr_valid    (hd_wr_valid),
      .hd_wr_sides    (hd_wr_sides),
      .hd_wr_col      (hd_wr_col),
      .hd_wr_bits     (hd_wr_bits),
      .dec_acquire    (dec_acquire),
      .dec_sides      (dec_sides),
      .dec_index      (dec_index),
      .dec_release    (dec_release),
      .wr_sides       (wr_sides),
      .ofs_valid      (ofs_valid),
      .ofs_pending    (ofs_pending),
      .lock_valid     (lock_valid),
      .lock_bank      (lock_bank),
      .sched_start    (sched_start),
      .sched_stop     (sched_stop),
      .sched_stop_next(sched_stop_next),
      .job_bg         (job_bg),
      .job_set        (job_set),
      .job_zc         (job_zc),
      .job_rows       (job_rows),
      .job_cap        (job_cap),
      .job_period     (job_period),
      .sched_busy     (sched_busy),
      .row_done       (row_done),
      .row_parity_ok  (row_parity_ok),
      .row_no_flip    (row_no_flip),
      .side_job_id    (side_job_id),
      .lane_mask      (lane_mask),
      .job_full       (job_full),
      .trace_finish   (trace_finish),
      .decode_busy    (decode_busy)
  );

  sk_layer_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (sched_start),
      .stop             (sched_stop),
      .stop_next        (sched_stop_next),
      .job_bg           (job_bg),
      .job_set          (job_set),
      .job_zc           (job_zc),
      .job_rows         (job_rows),
      .job_cap          (job_cap),
      .job_period       (job_period),
      .busy_out         (sched_busy),
      .app_rd_en        (app_rd_en),
      .app_rd_col       (app_rd_col),
      .rot_valid        (rot_valid),
      .rot_shift        (rot_shift),
      .pre_valid        (pre_valid),
      .pre_pos          (pre_pos),
      .pre_first_iter   (pre_first_iter),
      .rd_valid         (rd_valid),
      .rd_first         (rd_first),
      .rd_last          (rd_last),
      .rd_pos           (rd_pos),
      .rd_seq           (rd_seq),
      .c2v_rd_en        (c2v_rd_en),
      .c2v_rd_row       (c2v_rd_row),
      .cnu_c2v_wr_valid (cnu_c2v_wr_valid),
      .c2v_wr_en        (c2v_wr_en),
      .c2v_wr_row       (c2v_wr_row),
      .side_rd_edge     (side_rd_edge),
      .side_wr_en       (side_wr_en),
      .side_wr_edge     (side_wr_edge),
      .side_wr_coef     (side_wr_coef),
      .ofs_rd_en        (ofs_rd_en),
      .ofs_rd_iter      (ofs_rd_iter),
      .ofs_rd_edge      (ofs_rd_edge),
      .ofs_rd_data      (ofs_rd_data),
      .wr_valid         (wr_valid),
      .wr_first         (wr_first),
      .wr_last          (wr_last),
      .wr_pos           (wr_pos),
      .wr_seq           (wr_seq),
      .wr_coef          (wr_coef),
      .commit_next_valid(commit_next_valid),
      .commit_next_col  (commit_next_col),
      .commit_valid     (commit_valid),
      .commit_col       (commit_col),
      .commit_shift     (commit_shift),
      .commit_row       (commit_row),
      .commit_iter      (commit_iter)
  );

  // ===========================================================================
  // Offset tables
  // ===========================================================================
  sk_ofs_banks u_ofs_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (ofs_load),
      .lock_valid (lock_valid),
      .lock_bank  (lock_bank),
      .dec_valid  (ofs_valid),
      .dec_pending(ofs_pending),
      .rd_en      (ofs_rd_en),
      .rd_bank    (lock_bank),
      .rd_graph   (job_bg),
      .rd_iter    (ofs_rd_iter),
      .rd_edge    (ofs_rd_edge),
      .rd_coef    (ofs_rd_data)
  );

  sk_ofs_side_store u_side_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_edge(side_rd_edge),
      .rd_coef(side_rd_coef),
      .wr_en  (side_wr_en),
      .wr_edge(side_wr_edge),
      .wr_coef(side_wr_coef)
  );

  // ===========================================================================
  // APP banks and forward rotation
  // ===========================================================================
  // a side whose job has stopped, or was skipped, is not written
  assign wr_next_en = {SIDES{commit_next_valid}} & wr_sides;

  sk_app_banks u_app_banks (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (app_load),
      .dec_acquire    (dec_acquire),
      .dec_sides      (dec_sides),
      .dec_index      (dec_index),
      .dec_release    (dec_release),
      .dec_rd_en      (app_rd_en),
      .dec_rd_col     (app_rd_col),
      .dec_rd_data    (app_rd_data),
      .dec_wr_next_en (wr_next_en),
      .dec_wr_next_col(commit_next_col),
      .dec_wr_data    (app_new)
  );

  sk_cyclic_shift #(
      .W(APP_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rot_valid),
      .in_data  (app_rd_data),
      .zc       (job_zc),
      .shift    (rot_shift),
      .inverse  (1'b0),
      .out_valid(rot_valid_out),
      .out_data (rot_data)
  );

  // ===========================================================================
  // Check nodes and C2V store
  // ===========================================================================
  sk_cnu_array u_cnu (
      .clk              (clk),
      .rst_n            (rst_n),
      .pre_valid        (pre_valid),
      .pre_pos          (pre_pos),
      .pre_c2v_word     (c2v_rd_word),
      .pre_coef_old     (side_rd_coef),
      .pre_first_iter   (pre_first_iter),
      .rd_valid         (rd_valid),
      .rd_first         (rd_first),
      .rd_last          (rd_last),
      .rd_pos           (rd_pos),
      .rd_seq           (rd_seq),
      .rd_app           (rot_data),
      .wr_valid         (wr_valid),
      .wr_first         (wr_first),
      .wr_last          (wr_last),
      .wr_pos           (wr_pos),
      .wr_seq           (wr_seq),
      .wr_coef          (wr_coef),
      .lane_mask        (lane_mask),
      .app_valid        (app_valid),
      .app_new          (app_new),
      .app_sign_flip_any(app_sign_flip_any),
      .row_done         (row_done),
      .row_parity_ok    (row_parity_ok),
      .row_no_flip      (row_no_flip),
      .flip_count       (flip_count),
      .parity_count     (parity_count),
      .c2v_wr_valid     (cnu_c2v_wr_valid),
      .c2v_wr_word      (cnu_c2v_wr_word)
  );

  sk_c2v_store u_c2v_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (c2v_rd_en),
      .rd_row (c2v_rd_row),
      .rd_word(c2v_rd_word),
      .wr_en  (c2v_wr_en),
      .wr_row (c2v_wr_row),
      .wr_word(cnu_c2v_wr_word)
  );

  // ===========================================================================
  // Hard decisions
  // ===========================================================================
  localparam int HD_DELAY = 2;

  sides_t             commit_sides;
  logic               hd_in_valid;
  logic   [LANES-1:0] hd_in_bits;
  logic   [COL_W-1:0] hd_col       [HD_DELAY];
  sides_t             hd_sides     [HD_DELAY];

  // the sides written in the commit cycle, as requested one cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_sides <= SIDES_NONE;
    end else begin
      commit_sides <= wr_next_en;
    end
  end

  assign hd_in_valid = commit_valid && (commit_col < sk_sched_pkg::KB[job_bg]);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hd_in_bits[lane] = app_new[lane][APP_W-1];
    end
  end

  sk_cyclic_shift #(
      .W(1)
  ) u_hd_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hd_in_valid),
      .in_data  (hd_in_bits),
      .zc       (job_zc),
      .shift    (commit_shift),
      .inverse  (1'b1),
      .out_valid(hd_wr_valid),
      .out_data (hd_wr_bits)
  );

  always_ff @(posedge clk) begin
    hd_col[0] <= commit_col;
    for (int d = 1; d < HD_DELAY; d++) begin
      hd_col[d] <= hd_col[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < HD_DELAY; d++) begin
        hd_sides[d] <= SIDES_NONE;
      end
    end else begin
      hd_sides[0] <= commit_sides;
      for (int d = 1; d < HD_DELAY; d++) begin
        hd_sides[d] <= hd_sides[d-1];
      end
    end
  end

  assign hd_wr_col = hd_col[HD_DELAY-1];
  assign hd_wr_sides = hd_sides[HD_DELAY-1];

  // ===========================================================================
  // Monitor
  // ===========================================================================
  assign mon_wr_valid = commit_sides;
  assign mon_wr_job = side_job_id;
  assign mon_wr_col = commit_col;
  assign mon_wr_rot = commit_shift;
  assign mon_wr_row = commit_row;
  assign mon_wr_iter = commit_iter;
  assign mon_wr_data = app_new;

  // ===========================================================================
  // Trace statistics
  // ===========================================================================
  sk_dec_stats #(
      .COUNT_LATENCY(COUNT_LATENCY)
  ) u_stats (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (sched_start),
      .full        (job_full),
      .hd_buf      (hd.buf_sel),
      .wr_sides    (commit_sides),
      .wr_last     (row_done),
      .wr_iter     (commit_iter),
      .flip_count  (flip_count),
      .parity_count(parity_count),
      .finish      (trace_finish),
      .trace_valid (hd.trace_valid),
      .trace_buf   (hd.trace_buf),
      .trace_index (hd.trace_index),
      .trace_word  (hd.trace_word),
      .trace_done  (hd.trace_done)
  );

endmodule
