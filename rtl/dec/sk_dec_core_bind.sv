// =============================================================================
// sk_dec_core_bind.sv : checker binding for the decoder core
// =============================================================================
bind sk_dec_core sk_dec_core_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .write_valid      (u_sched.write_stage_valid[5]),
    .app_valid        (app_valid),
    .rd_valid         (rd_valid),
    .rot_valid_out    (rot_valid_out),
    .decide           (u_ctrl.decide),
    .iter_last_commit (commit_valid && u_sched.write_stage[5].iter_last),
    .row_done         (row_done),
    .write_last       (u_sched.write_stage[5].last),
    .commit_next_valid(commit_next_valid),
    .commit_next_col  (commit_next_col),
    .commit_valid     (commit_valid),
    .commit_col       (commit_col),
    .finish_next      (sched_stop_next),
    .finish           (u_ctrl.decode_finish),
    .wr_next_en       (wr_next_en),
    .held_sides       (u_ctrl.held_sides),
    .commit_sides     (commit_sides),
    .hd_valid         (hd.valid),
    .hd_wr_valid      (hd_wr_valid),
    .start            (u_ctrl.start),
    .slot_stop        (u_ctrl.stop_next),
    .slot_sides       ({u_ctrl.slot_job[1].sides, u_ctrl.slot_job[0].sides})
);
