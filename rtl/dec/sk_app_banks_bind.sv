// =============================================================================
// sk_app_banks_bind.sv : checker binding for the APP half banks
// =============================================================================
bind sk_app_banks sk_app_banks_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .claim_valid    (load.claim_valid),
    .claim_need     (load.claim_need),
    .claim_ready    (load.claim_ready),
    .claim_sides    (load.claim_sides),
    .claim_index    (load.claim_index),
    .load_valid     (load.valid),
    .load_col       (load.col),
    .load_data      (load.data),
    .load_done      (load.done),
    .dec_acquire    (dec_acquire),
    .dec_sides      (dec_sides),
    .dec_index      (dec_index),
    .dec_release    (dec_release),
    .dec_rd_en      (dec_rd_en),
    .dec_rd_col     (dec_rd_col),
    .dec_rd_data    (dec_rd_data),
    .dec_wr_next_en (dec_wr_next_en),
    .dec_wr_next_col(dec_wr_next_col),
    .dec_wr_data    (dec_wr_data),
    .half_state     ({2'(state[1][1]), 2'(state[1][0]), 2'(state[0][1]), 2'(state[0][0])})
);
