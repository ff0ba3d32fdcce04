// =============================================================================
// sk_ofs_side_store_chk.sv : offset side store index checks
// =============================================================================
module sk_ofs_side_store_chk
  import sk_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [EDGE_W-1:0] wr_edge
);

  // Checks follow the reset as the unit's registers saw it at each edge,
  // because the registered reset changes on the edge itself.
  default disable iff (!$sampled(
      rst_n
  )); a_wr_edge :
  assert property (@(posedge clk) wr_en |-> wr_edge < EDGE_W'(EDGES_BG1))
  else $error("offset side store: write edge %0d out of range", wr_edge);

endmodule
