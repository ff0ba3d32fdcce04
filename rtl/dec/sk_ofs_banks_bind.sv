// =============================================================================
// sk_ofs_banks_bind.sv : checker binding for the offset banks
// =============================================================================
bind sk_ofs_banks sk_ofs_banks_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_valid  (bank_valid),
    .bank_locked (bank_locked),
    .bank_loading(bank_loading),
    .bank_format (bank_format),
    .dec_pending (dec_pending),
    .ram_we      (ram_we),
    .load_bank   (load_bank),
    .grant       (grant_ok),
    .req_bank    (load.req_bank),
    .rd_en       (rd_en),
    .rd_bank     (rd_bank),
    .lock_valid  (lock_valid),
    .lock_bank   (lock_bank),
    .rd_iter     (rd_iter)
);
