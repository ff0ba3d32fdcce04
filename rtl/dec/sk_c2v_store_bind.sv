// =============================================================================
// sk_c2v_store_bind.sv : checker binding for the C2V store
// =============================================================================
bind sk_c2v_store sk_c2v_store_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rd_en       (rd_en),
    .rd_row      (rd_row),
    .rd_word     (rd_word),
    .wr_en       (wr_en),
    .wr_row      (wr_row),
    .wr_word     (wr_word),
    .buffer_valid(buffer_valid)
);
