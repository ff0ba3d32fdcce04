// =============================================================================
// sk_ofs_side_store.sv : table entry applied to each graph edge
// =============================================================================
module sk_ofs_side_store
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic  [EDGE_W-1:0] rd_edge,
    output coef_t              rd_coef,
    input  logic               wr_en,
    input  logic  [EDGE_W-1:0] wr_edge,
    input  coef_t              wr_coef
);

  // A read of the edge written on the same edge returns the old entry. Edge
  // ids past the last BG1 edge are never used, and their reads return zero.
  sk_ram_1r1w #(
      .DEPTH(EDGES_BG1),
      .WIDTH(COEF_W)
  ) u_ram (
      .clk  (clk),
      .re   (1'b1),
      .raddr(rd_edge),
      .rdata(rd_coef),
      .we   (rst_n && wr_en && wr_edge < EDGE_W'(EDGES_BG1)),
      .waddr(wr_edge),
      .wdata(wr_coef)
  );

endmodule
