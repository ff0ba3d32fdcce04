// =============================================================================
// sk_ofs_side_store.sv : offset applied to each graph edge
// =============================================================================
module sk_ofs_side_store
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [EDGE_W-1:0] rd_edge,
    output ofs_t              rd_ofs,
    input  logic              wr_en,
    input  logic [EDGE_W-1:0] wr_edge,
    input  ofs_t              wr_ofs
);

  // ---------------------------------------------------------------------------
  // Flop array
  // ---------------------------------------------------------------------------
  // A read of the edge written on the same edge returns the old offset. Edge
  // ids past the last BG1 edge are never used; their reads return zero.
  ofs_t entry[EDGES_BG1];

  always_ff @(posedge clk) begin
    if (rst_n && wr_en && wr_edge < EDGE_W'(EDGES_BG1)) begin
      entry[wr_edge] <= wr_ofs;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_edge < EDGE_W'(EDGES_BG1)) begin
      rd_ofs <= entry[rd_edge];
    end else begin
      rd_ofs <= '0;
    end
  end

endmodule
