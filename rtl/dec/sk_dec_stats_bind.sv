// =============================================================================
// sk_dec_stats_bind.sv : checker binding for the trace statistics
// =============================================================================
// Bound to the decoder core, because the checks relate the unit's slot writes
// to the check-node lane flags and to the decode control.
bind sk_dec_core sk_dec_stats_chk u_stats_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (sched_start),
    .decoding    (lock_valid),
    .decode_end  (sched_stop),
    .hd_claim    (hd.claim),
    .hd_claim_buf(hd.claim_buf),
    .cap_valid   (cap_link.cap_valid),
    .used        (u_ctrl.used),
    .skip        (cap_link.skip),
    .finish      (u_ctrl.finish),
    .slot_sides  ({u_ctrl.slot_job[1].sides, u_ctrl.slot_job[0].sides}),
    .job_bg      (job_bg),
    .job_rows    (job_rows),
    .job_zc      (job_zc),
    .out_valid   (u_cnu.out_valid),
    .out_last    (u_cnu.out_last),
    .lane_flip   (u_cnu.lane_flip),
    .lane_parity (u_cnu.lane_parity),
    .lane_mask   (lane_mask),
    .wr_sides    (commit_sides),
    .wr_last     (row_done),
    .wr_iter     (commit_iter),
    .open        (u_stats.open),
    .acc_unsat   (u_stats.acc_unsat),
    .acc_flips   (u_stats.acc_flips),
    .trace_valid (hd.trace_valid),
    .trace_buf   (hd.trace_buf),
    .trace_index (hd.trace_index),
    .trace_word  (hd.trace_word),
    .trace_done  (hd.trace_done)
);
