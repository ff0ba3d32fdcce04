// =============================================================================
// sk_c2v_store_chk.sv : C2V store write buffer checks
// =============================================================================
module sk_c2v_store_chk
  import sk_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rd_en,
    input logic [ROW_W-1:0] rd_row,
    input logic             wr_en,
    input logic [ROW_W-1:0] wr_row,
    input logic             buffer_valid
);

  a_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !buffer_valid)
  else $error("c2v store: write while the write buffer is full");

  a_rd_row :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> rd_row < ROW_W'(NROW_MAX))
  else $error("c2v store: read row %0d out of range", rd_row);

  a_wr_row :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_row < ROW_W'(NROW_MAX))
  else $error("c2v store: write row %0d out of range", wr_row);

endmodule
