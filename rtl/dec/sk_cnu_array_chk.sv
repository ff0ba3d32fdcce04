// =============================================================================
// sk_cnu_array_chk.sv : check-node stream framing checks
// =============================================================================
module sk_cnu_array_chk
  import sk_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  pre_valid,
    input logic      [IDX_W-1:0] pre_pos,
    input c2v_word_t [LANES-1:0] pre_c2v_word,
    input logic                  pre_first_iter,
    input logic                  rd_valid,
    input logic                  rd_first,
    input logic                  rd_last,
    input logic      [IDX_W-1:0] rd_pos,
    input logic                  upd_valid,
    input logic                  upd_last,
    input logic                  wr_valid,
    input logic                  wr_first,
    input logic                  wr_last,
    input logic      [IDX_W-1:0] wr_pos
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Stream state
  // ---------------------------------------------------------------------------
  // in_row: a row's first read has been seen and its last read not yet.
  // row_pending: a finished row's minima are held and its writes are not over.
  // in_write: a row's first write has been seen and its last write not yet.
  logic in_row;
  logic row_pending;
  logic in_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row      <= 1'b0;
      row_pending <= 1'b0;
      in_write    <= 1'b0;
    end else begin
      if (rd_valid) begin
        in_row <= !rd_last;
      end
      if (upd_valid && upd_last) begin
        row_pending <= 1'b1;
      end else if (wr_valid && wr_last) begin
        row_pending <= 1'b0;
      end
      if (wr_valid) begin
        in_write <= !wr_last;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild stream state
  // ---------------------------------------------------------------------------
  // row_open_next: the read of the next cycle, if any, continues an open row.
  // The word and first-iteration flag of a row are kept from its first read's
  // rebuild cycle.
  logic                  row_open_next;
  logic                  pre_seen;
  logic      [IDX_W-1:0] pre_pos_seen;
  c2v_word_t [LANES-1:0] row_word_held;
  logic                  row_first_iter_held;

  assign row_open_next = rd_valid ? !rd_last : in_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_seen <= 1'b0;
    end else begin
      pre_seen <= pre_valid;
    end
  end

  always_ff @(posedge clk) begin
    pre_pos_seen <= pre_pos;
    if (pre_valid && !row_open_next) begin
      row_word_held       <= pre_c2v_word;
      row_first_iter_held <= pre_first_iter;
    end
  end

  // ---------------------------------------------------------------------------
  // Old C2V rebuild
  // ---------------------------------------------------------------------------
  a_pre_before_read :
  assert property (@(posedge clk) rd_valid |-> pre_seen)
  else $error("cnu: read at position %0d without a rebuild cycle before it", rd_pos);

  a_pre_pos :
  assert property (@(posedge clk) rd_valid |-> rd_pos == pre_pos_seen)
  else $error("cnu: read position %0d, rebuilt for position %0d", rd_pos, pre_pos_seen);

  a_pre_first_iter_stable :
  assert property (@(posedge clk) pre_valid && row_open_next
                   |-> pre_first_iter == row_first_iter_held)
  else $error("cnu: first-iteration flag changed inside a row");

  a_pre_word_stable :
  assert property (@(posedge clk) pre_valid && row_open_next && !pre_first_iter
                   |-> pre_c2v_word == row_word_held)
  else $error("cnu: old C2V word changed inside a row");

  // ---------------------------------------------------------------------------
  // Read stream
  // ---------------------------------------------------------------------------
  a_rd_pos :
  assert property (@(posedge clk) rd_valid |-> rd_pos < IDX_W'(DEG_MAX))
  else $error("cnu: read position %0d out of range", rd_pos);

  a_rd_framing :
  assert property (@(posedge clk) rd_valid |-> rd_first == !in_row)
  else $error("cnu: rd_first %b while a row is %0s", rd_first, in_row ? "open" : "closed");

  // ---------------------------------------------------------------------------
  // Write stream
  // ---------------------------------------------------------------------------
  a_wr_pos :
  assert property (@(posedge clk) wr_valid |-> wr_pos < IDX_W'(DEG_MAX))
  else $error("cnu: write position %0d out of range", wr_pos);

  a_wr_framing :
  assert property (@(posedge clk) wr_valid |-> wr_first == !in_write)
  else $error("cnu: wr_first %b while a row write is %0s", wr_first, in_write ? "open" : "closed");

  // A write needs the minima of a finished row, which are held from two cycles
  // after its last read.
  a_wr_has_row :
  assert property (@(posedge clk) wr_valid |-> row_pending)
  else $error("cnu: write with no finished row held");

  a_row_overwrite :
  assert property (@(posedge clk) upd_valid && upd_last && row_pending |-> wr_valid && wr_last)
  else $error("cnu: a row finished while the previous row still had writes to issue");

endmodule
