// =============================================================================
// sk_dec_ctrl_bind.sv : checker binding for the decode control
// =============================================================================
bind sk_dec_ctrl sk_dec_ctrl_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (job_in.valid),
    .in_ready   (job_in.ready),
    .in_job     (job_in.job),
    .out_valid  (job_out.valid),
    .out_ready  (job_out.ready),
    .out_job    (job_out.job),
    .start      (start),
    .finish     (finish),
    .running    (state == S_RUN),
    .bg         (job.desc.bg),
    .rows       (job.rows),
    .iter       (iter),
    .iter_cap   (iter_cap),
    .cap_known  (cap_known),
    .rel        (rel),
    .dec_acquire(dec_acquire),
    .dec_release(dec_release)
);
