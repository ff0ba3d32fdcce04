// =============================================================================
// sk_dec_ctrl_bind.sv : checker binding for the decode control
// =============================================================================
bind sk_dec_ctrl sk_dec_ctrl_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (job_in.valid),
    .in_ready     (job_in.ready),
    .in_job       (job_in.job),
    .out_valid    (job_out.valid),
    .out_ready    (job_out.ready),
    .out_job      (job_out.job),
    .out_slot     (out_slot),
    .count        (count),
    .start        (start),
    .pair         (pair),
    .head         (head),
    .next         (next),
    .running      (state == S_RUN),
    .bg           (slot_job[0].desc.bg),
    .rows         (slot_job[0].rows),
    .used         (used),
    .live         (live),
    .finish       (finish),
    .iters        ({slot_job[1].iters, slot_job[0].iters}),
    .first_handed (handed[0]),
    .job_cap      (job_cap),
    .cap_known    (cap_known),
    .decode_finish(decode_finish),
    .rel          (rel),
    .dec_acquire  (dec_acquire),
    .dec_release  (dec_release),
    .hd_claim     (hd.claim)
);
