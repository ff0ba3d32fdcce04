// =============================================================================
// sk_front_end_bind.sv : checker binding for the job front end
// =============================================================================
bind sk_front_end sk_front_end_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .s_llr_tvalid   (s_llr_tvalid),
    .s_llr_tready   (s_llr_tready),
    .s_llr_tid      (s_llr_tid),
    .s_llr_tlast    (s_llr_tlast),
    .job_valid      (job_out.valid),
    .job_ready      (job_out.ready),
    .job            (job_out.job),
    .beat_valid     (beat_out.valid),
    .beat_ready     (beat_out.ready),
    .beat_last      (beat_out.last),
    .done_valid     (done_in.valid),
    .done_ready     (done_in.ready),
    .dring_size     (dring_size),
    .dring_head     (dring_head),
    .cring_size     (cring_size),
    .cring_tail     (cring_tail),
    .cring_write_ptr(u_cpl_writer.write_ptr),
    .open_writes    (u_cpl_writer.open_writes),
    .cpl_halted     (u_cpl_writer.halted),
    .queue_count    (queue_count),
    .pending        (u_desc_reader.pending),
    .entries        (u_desc_reader.entries),
    .irq            (irq)
);
