// =============================================================================
// sk_dec_slot_bind.sv : checker binding for the decode slots
// =============================================================================
bind sk_dec_slot sk_dec_slot_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .live      (live),
    .decide    (decide),
    .row_done  (row_done),
    .row_ok    (row_ok),
    .sides     (job.sides),
    .rows      (job.rows),
    .et_enable (job.desc.et_enable),
    .et_layer  (job.desc.et_layer),
    .min_iter  (job.desc.min_iter),
    .iter      (iter),
    .iter_cap  (iter_cap),
    .proceed   (proceed),
    .stop_next (stop_next),
    .finish    (finish),
    .row_pos   (row_pos),
    .stop_pos  (job.stop_pos),
    .clean_rows(clean_rows)
);
