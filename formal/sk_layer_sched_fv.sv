// =============================================================================
// sk_layer_sched_fv.sv : proof harness of the layer scheduler scoreboard
// =============================================================================
module sk_layer_sched_fv
  import sk_pkg::*;
#(
    parameter  int PROOF = 0,
    localparam int REL_W = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               stop,
    input logic               stop_next,
    input logic               job_bg,
    input logic  [ SET_W-1:0] job_set,
    input logic  [  ZC_W-1:0] job_zc,
    input logic  [ ROW_W-1:0] job_rows,
    input logic  [ITER_W-1:0] job_cap,
    input logic  [ REL_W-1:0] job_period,
    input logic               cnu_c2v_wr_valid,
    input coef_t              ofs_rd_data
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  logic               busy_out;
  logic               app_rd_en;
  logic  [ COL_W-1:0] app_rd_col;
  logic               rot_valid;
  logic  [  ZC_W-1:0] rot_shift;
  logic               pre_valid;
  logic  [ IDX_W-1:0] pre_pos;
  logic               pre_first_iter;
  logic               rd_valid;
  logic               rd_first;
  logic               rd_last;
  logic  [ IDX_W-1:0] rd_pos;
  logic  [       5:0] rd_seq;
  logic               c2v_rd_en;
  logic  [ ROW_W-1:0] c2v_rd_row;
  logic               c2v_wr_en;
  logic  [ ROW_W-1:0] c2v_wr_row;
  logic  [EDGE_W-1:0] side_rd_edge;
  logic               side_wr_en;
  logic  [EDGE_W-1:0] side_wr_edge;
  coef_t              side_wr_coef;
  logic               ofs_rd_en;
  logic  [ITER_W-1:0] ofs_rd_iter;
  logic  [EDGE_W-1:0] ofs_rd_edge;
  logic               wr_valid;
  logic               wr_first;
  logic               wr_last;
  logic  [ IDX_W-1:0] wr_pos;
  logic  [       5:0] wr_seq;
  coef_t              wr_coef;
  logic               commit_valid;
  logic  [ COL_W-1:0] commit_col;
  logic  [  ZC_W-1:0] commit_shift;
  logic  [ ROW_W-1:0] commit_row;
  logic  [ITER_W-1:0] commit_iter;

  sk_layer_sched u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .stop             (stop),
      .stop_next        (stop_next),
      .job_bg           (job_bg),
      .job_set          (job_set),
      .job_zc           (job_zc),
      .job_rows         (job_rows),
      .job_cap          (job_cap),
      .job_period       (job_period),
      .busy_out         (busy_out),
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
      .commit_next_valid(),
      .commit_next_col  (),
      .commit_valid     (commit_valid),
      .commit_col       (commit_col),
      .commit_shift     (commit_shift),
      .commit_row       (commit_row),
      .commit_iter      (commit_iter)
  );

  // ===========================================================================
  // Decode control rules
  // ===========================================================================
  // A decode starts only once the scheduler is idle, with a row count the
  // graph defines. The iteration cap may rise or fall at any time, as it does
  // when one job of a pair stops before the other. A decode of at most 63
  // iterations stops well inside 2^15 cycles, so the cycle count never wraps.
  localparam int ROWS_MIN = 4;

  always_comb begin
    if (rst_n) begin
      if (start) begin
        assume (!busy_out);
        assume (!stop);
        assume (job_rows >= ROW_W'(ROWS_MIN));
        assume (job_rows <= sk_sched_pkg::BG_ROWS[job_bg]);
      end
      if (u_dut.running) begin
        assume (u_dut.rel < 16'h8000);
      end
    end
  end

  // ===========================================================================
  // Watched column
  // ===========================================================================
  // The watched column is any column of the graph, fixed for the whole run.
  // Its one read in flight is tracked from the read to the commit of its
  // write, and a stop drops it.
  logic [COL_W-1:0] watched;
  logic             pending;
  logic             read_watched;
  logic             commit_watched;

  always_ff @(posedge clk) begin
    watched <= watched;
  end

  always_comb begin
    assume (watched < COL_W'(NCOL_MAX));
  end

  assign read_watched   = app_rd_en && app_rd_col == watched;
  assign commit_watched = commit_valid && commit_col == watched;

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      pending <= 1'b0;
    end else if (read_watched) begin
      pending <= 1'b1;
    end else if (commit_watched) begin
      pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Proof 0 is bounded and checks both properties. Proof 1 checks the read
  // property by induction.
  // No read of the column between its read and the commit of its write.
  always_comb begin
    if (rst_n && read_watched) begin
      assert (!pending);
    end
  end

  // A commit of the column follows a read of it, so none is duplicated.
  always_comb begin
    if (PROOF == 0 && rst_n && commit_watched) begin
      assert (pending);
    end
  end

  // ===========================================================================
  // Induction invariant
  // ===========================================================================
  // The scoreboard bit of the watched column is set and cleared with the
  // read-in-flight flag, so the read check is inductive.
  always_comb begin
    if (PROOF == 1 && rst_n) begin
      assert (u_dut.busy[watched] == pending);
      assert (!pending || u_dut.running);
    end
  end

endmodule
