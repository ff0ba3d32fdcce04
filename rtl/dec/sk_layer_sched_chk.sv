// =============================================================================
// sk_layer_sched_chk.sv : scoreboard, write window and sequencer checks
// =============================================================================
module sk_layer_sched_chk
  import sk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              stop,
    input logic              graph,
    input logic              issue,
    input logic              issue_any,
    input logic [ COL_W-1:0] issue_col,
    input logic              issue_last,
    input logic [      15:0] rel,
    input logic              commit_valid,
    input logic [ COL_W-1:0] commit_col,
    input logic              write_valid,
    input logic              write_first,
    input logic              write_last,
    input logic              row_record_valid,
    input logic              writer_active,
    input logic              writer_end,
    input logic              rd_valid,
    input logic              rd_last,
    input logic [ IDX_W-1:0] rd_pos,
    input logic [ ROW_W-1:0] rd_row,
    input logic              pre_valid,
    input logic [ IDX_W-1:0] pre_pos,
    input logic              cnu_c2v_wr_valid,
    input logic              c2v_rd_en,
    input logic [ ROW_W-1:0] c2v_rd_row,
    input logic              c2v_wr_en,
    input logic [EDGE_W-1:0] issue_edge,
    input logic [EDGE_W-1:0] side_rd_edge,
    input logic              side_wr_en,
    input logic [EDGE_W-1:0] side_wr_edge
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Shadow scoreboard
  // ---------------------------------------------------------------------------
  // Counts reads without a commit per column, apart from the design's busy
  // bits. A read may only issue on a column with none outstanding.
  logic [NCOL_MAX-1:0][5:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      outstanding <= '0;
    end else begin
      for (int c = 0; c < NCOL_MAX; c++) begin
        outstanding[c] <= outstanding[c]
                          + 6'(issue && issue_col == COL_W'(c))
                          - 6'(commit_valid && commit_col == COL_W'(c));
      end
    end
  end

  a_no_read_in_flight :
  assert property (@(posedge clk) issue |-> outstanding[issue_col] == '0)
  else $error("layer schedule: column %0d read while its update is in the pipeline", issue_col);

  a_commit_was_read :
  assert property (@(posedge clk) commit_valid |-> outstanding[commit_col] != '0)
  else $error("layer schedule: column %0d written without a read", commit_col);

  // A read waits at most for the rest of its row, held behind the previous
  // row's writes, and then for its own row's writes: 13 cycles plus three
  // times the graph's largest row degree (19 in BG1, 10 in BG2).
  localparam int COMMIT_MAX_BG1 = 70;
  localparam int COMMIT_MAX_BG2 = 43;
  localparam int AGE_W = 7;

  logic [NCOL_MAX-1:0][AGE_W-1:0] age;
  logic [   AGE_W-1:0]            age_max;
  logic                           late;
  logic [   COL_W-1:0]            late_col;

  assign age_max = graph ? AGE_W'(COMMIT_MAX_BG2) : AGE_W'(COMMIT_MAX_BG1);

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      age <= '0;
    end else begin
      for (int c = 0; c < NCOL_MAX; c++) begin
        if (issue && issue_col == COL_W'(c)) begin
          age[c] <= '0;
        end else if (outstanding[c] != '0 && age[c] != '1) begin
          age[c] <= age[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    late     = 1'b0;
    late_col = '0;
    for (int c = 0; c < NCOL_MAX; c++) begin
      if (outstanding[c] != '0 && age[c] >= age_max) begin
        late     = 1'b1;
        late_col = COL_W'(c);
      end
    end
  end

  a_read_committed :
  assert property (@(posedge clk) !late)
  else
    $error("layer schedule: column %0d read %0d cycles ago and not committed", late_col, age_max);

  a_first_read :
  assert property (@(posedge clk) issue |-> rel >= 16'(sk_sched_pkg::T_START))
  else $error("layer schedule: read before the first iteration start");

  // ---------------------------------------------------------------------------
  // Write windows
  // ---------------------------------------------------------------------------
  logic in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_window <= 1'b0;
    end else if (write_valid) begin
      in_window <= !write_last;
    end
  end

  a_window_start :
  assert property (@(posedge clk) issue_any && issue_last |-> ##8 (write_valid && write_first))
  else $error("layer schedule: row writes do not start 8 cycles after the last read");

  a_window_no_overlap :
  assert property (@(posedge clk) write_valid && write_first |-> !in_window)
  else $error("layer schedule: write windows of two rows overlap");

  a_window_no_gap :
  assert property (@(posedge clk) in_window |-> write_valid)
  else $error("layer schedule: gap inside a row's write window");

  a_sequencer_free :
  assert property (@(posedge clk) row_record_valid |-> !writer_active || writer_end)
  else $error("layer schedule: row record while the write sequencer is busy");

  // ---------------------------------------------------------------------------
  // Compressed C2V timing
  // ---------------------------------------------------------------------------
  a_c2v_latency :
  assert property (@(posedge clk) rd_valid && rd_last |-> ##2 cnu_c2v_wr_valid)
  else $error("layer schedule: compressed C2V write not two cycles after the row's last read");

  // one register holds the row of the word in flight
  a_rows_apart :
  assert property (@(posedge clk)
      rd_valid && rd_last |=> !(rd_valid && rd_last) ##1 !(rd_valid && rd_last))
  else $error("layer schedule: rows ended less than three reads apart");

  // the store's one-entry write buffer drains in the cycle after it fills
  a_c2v_buffer_drains :
  assert property (@(posedge clk) c2v_rd_en && c2v_wr_en |=> !c2v_rd_en && !c2v_wr_en)
  else $error("layer schedule: C2V access in the cycle after a write met a read");

  // the read data of a row holds until the next row's read
  a_c2v_reads_apart :
  assert property (@(posedge clk) c2v_rd_en |=> !c2v_rd_en ##1 !c2v_rd_en)
  else $error("layer schedule: C2V reads less than three cycles apart");

  // A row's word is pending from its last read up to and including the cycle
  // of its write, and a read of the row in that time returns the old word.
  logic             c2v_pending;
  logic [ROW_W-1:0] c2v_pending_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2v_pending <= 1'b0;
    end else if (rd_valid && rd_last) begin
      c2v_pending <= 1'b1;
    end else if (cnu_c2v_wr_valid) begin
      c2v_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid && rd_last) begin
      c2v_pending_row <= rd_row;
    end
  end

  a_c2v_read_after_write :
  assert property (@(posedge clk) c2v_rd_en && c2v_pending |-> c2v_rd_row != c2v_pending_row)
  else $error("layer schedule: C2V read of row %0d before its pending write", c2v_rd_row);

  // ---------------------------------------------------------------------------
  // Old C2V rebuild stream
  // ---------------------------------------------------------------------------
  a_pre_stream :
  assert property (@(posedge clk) pre_valid |=> rd_valid && rd_pos == $past(pre_pos))
  else $error("layer schedule: rebuild stream not one cycle ahead of its read");

  a_pre_before_read :
  assert property (@(posedge clk) rd_valid |-> $past(pre_valid))
  else $error("layer schedule: read without a rebuild cycle before it");

  // ---------------------------------------------------------------------------
  // Offset side store order
  // ---------------------------------------------------------------------------
  // Visits per edge, counted from the read issue to the side-store write. The
  // side-store read one cycle after an issue must find no earlier visit of
  // the edge still unwritten, or it would return the entry of the visit
  // before that.
  localparam int VISIT_W = 3;

  logic [EDGES_BG1-1:0][VISIT_W-1:0] visits;
  logic                              side_read_check;

  always_ff @(posedge clk) begin
    if (!rst_n || start || stop) begin
      visits <= '0;
    end else begin
      for (int e = 0; e < EDGES_BG1; e++) begin
        visits[e] <= visits[e]
                     + VISIT_W'(issue && issue_edge == EDGE_W'(e))
                     - VISIT_W'(side_wr_en && side_wr_edge == EDGE_W'(e) && visits[e] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_read_check <= 1'b0;
    end else begin
      side_read_check <= issue && !start && !stop;
    end
  end

  a_side_read_after_write :
  assert property (@(posedge clk)
      side_read_check && side_rd_edge < EDGE_W'(EDGES_BG1) |-> visits[side_rd_edge] < VISIT_W'(2))
  else
    $error("layer schedule: side-store read of edge %0d before its previous write", side_rd_edge);

endmodule
