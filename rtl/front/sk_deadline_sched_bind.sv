// =============================================================================
// sk_deadline_sched_bind.sv : checker binding for the deadline scheduler
// =============================================================================
bind sk_deadline_sched sk_deadline_sched_chk u_deadline_sched_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (cap_if.start),
    .pair     (cap_if.pair),
    .cap_valid(cap_if.cap_valid),
    .cap      (cap_if.cap),
    .skip     (cap_if.skip),
    .max_iter (cap_if.max_iter),
    .proceed  (cap_if.proceed),
    .late     (cap_if.late)
);
