// =============================================================================
// sk_ofs_side_store_bind.sv : checker binding for the offset side store
// =============================================================================
bind sk_ofs_side_store sk_ofs_side_store_chk u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_edge(wr_edge)
);
