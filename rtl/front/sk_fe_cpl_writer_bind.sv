// =============================================================================
// sk_fe_cpl_writer_bind.sv : checker binding for the record writer
// =============================================================================
bind sk_fe_cpl_writer sk_fe_cpl_writer_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .done_valid    (done_in.valid),
    .done_ready    (done_in.ready),
    .done_job      (done_in.job),
    .done_words    (done_trace.words),
    .awvalid       (axi.awvalid),
    .awready       (axi.awready),
    .awaddr        (axi.awaddr),
    .awlen         (axi.awlen),
    .wvalid        (axi.wvalid),
    .wready        (axi.wready),
    .wdata         (axi.wdata),
    .wlast         (axi.wlast),
    .bvalid        (axi.bvalid),
    .bready        (axi.bready),
    .bresp         (axi.bresp),
    .record_written(record_written),
    .record_status (record_status),
    .record_iters  (record_iters),
    .cpl_error     (cpl_error),
    .jobs_released (jobs_released),
    .queue_count   (count),
    .open_records  (open_records),
    .open_traces   (open_traces)
);
