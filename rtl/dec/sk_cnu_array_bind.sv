// =============================================================================
// sk_cnu_array_bind.sv : checker binding for the check-node array
// =============================================================================
bind sk_cnu_array sk_cnu_array_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pre_valid     (pre_valid),
    .pre_pos       (pre_pos),
    .pre_c2v_word  (pre_c2v_word),
    .pre_first_iter(pre_first_iter),
    .rd_valid      (rd_valid),
    .rd_first      (rd_first),
    .rd_last       (rd_last),
    .rd_pos        (rd_pos),
    .upd_valid     (upd_valid),
    .upd_last      (upd_last),
    .wr_valid      (wr_valid),
    .wr_first      (wr_first),
    .wr_last       (wr_last),
    .wr_pos        (wr_pos)
);
