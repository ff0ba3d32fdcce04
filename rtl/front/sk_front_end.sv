// =============================================================================
// sk_front_end.sv : job front end, registers, rings and stream matching
// =============================================================================
module sk_front_end (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic [sk_pkg::APB_ADDR_W-1:0] paddr,
    input  logic [sk_pkg::APB_DATA_W-1:0] pwdata,
    input  logic [                   3:0] pstrb,
    input  logic [                   2:0] pprot,
    output logic                          pready,
    output logic [sk_pkg::APB_DATA_W-1:0] prdata,
    output logic                          pslverr,

    // LLR stream
    input  logic                         s_llr_tvalid,
    output logic                         s_llr_tready,
    input  logic [sk_pkg::IN_DATA_W-1:0] s_llr_tdata,
    input  logic [  sk_pkg::IN_ID_W-1:0] s_llr_tid,
    input  logic                         s_llr_tlast,

    // block state
    input logic [sk_pkg::TIME_W-1:0] time_now,
    input logic                      pipe_busy,
    input logic                      axi_outstanding,

    // AXI requesters
    sk_axi_if.mgr desc_axi,
    sk_axi_if.mgr ofs_axi,
    sk_axi_if.mgr cpl_axi,

    // pipeline
          sk_job_if.src         job_out,
          sk_beat_if.src        beat_out,
          sk_job_if.dst         done_in,
          sk_trace_if.dst       done_trace,
    input logic                 decode_busy,
          sk_ofs_load_if.loader ofs_load,

    output logic pair_disable,
    output logic irq
);
  import sk_pkg::*;

  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                        enable;
  logic                        fatal;
  logic                        dring_clear;
  logic                        cring_clear;
  logic    [       ADDR_W-1:0] dring_base;
  logic    [       RING_W-1:0] dring_size;
  logic    [       RING_W-1:0] dring_tail;
  logic    [       RING_W-1:0] dring_head;
  logic    [       ADDR_W-1:0] cring_base;
  logic    [       RING_W-1:0] cring_size;
  logic    [       RING_W-1:0] cring_head;
  logic    [       RING_W-1:0] cring_tail;
  logic    [             31:0] nodata_timeout;
  logic                        ofs_start;
  logic    [       ADDR_W-1:0] ofs_addr;
  logic    [             31:0] ofs_crc;
  logic                        ofs_bank;
  logic                        ofs_format;
  logic                        ofs_busy;
  logic                        ofs_done;

  logic                        desc_error;
  logic                        cpl_error;
  logic                        record_written;
  status_t                     record_status;
  logic    [       ITER_W-1:0] record_iters;
  logic    [              1:0] jobs_released;
  logic                        stray_drained;

  logic                        raw_valid;
  logic                        raw_ready;
  logic    [       DESC_W-1:0] raw_desc;
  logic                        push_valid;
  job_t                        push_job;
  logic    [QUEUE_COUNT_W-1:0] queue_count;

  logic                        reader_busy;
  logic                        check_busy;
  logic                        matcher_busy;
  logic                        writer_busy;
  logic                        block_idle;
  logic                        ring_drained;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  assign block_idle = !pipe_busy && !axi_outstanding && !reader_busy && !check_busy
      && !matcher_busy && !writer_busy && !ofs_busy;
  assign ring_drained = dring_head == dring_tail;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  sk_fe_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .block_idle    (block_idle),
      .ofs_busy      (ofs_busy),
      .bank_valid    (ofs_load.bank_valid),
      .bank_format   (ofs_load.bank_format),
      .time_now      (time_now),
      .dring_head    (dring_head),
      .cring_tail    (cring_tail),
      .desc_error    (desc_error),
      .cpl_error     (cpl_error),
      .record_written(record_written),
      .record_status (record_status),
      .record_iters  (record_iters),
      .stray_drained (stray_drained),
      .ofs_done      (ofs_done),
      .decode_busy   (decode_busy),
      .enable        (enable),
      .pair_disable  (pair_disable),
      .fatal         (fatal),
      .dring_clear   (dring_clear),
      .cring_clear   (cring_clear),
      .dring_base    (dring_base),
      .dring_size    (dring_size),
      .dring_tail    (dring_tail),
      .cring_base    (cring_base),
      .cring_size    (cring_size),
      .cring_head    (cring_head),
      .nodata_timeout(nodata_timeout),
      .ofs_start     (ofs_start),
      .ofs_addr      (ofs_addr),
      .ofs_crc       (ofs_crc),
      .ofs_bank      (ofs_bank),
      .ofs_format    (ofs_format),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // Descriptor ring
  // ---------------------------------------------------------------------------
  sk_fe_desc_reader #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_desc_reader (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .fatal        (fatal),
      .clear        (dring_clear),
      .dring_base   (dring_base),
      .dring_size   (dring_size),
      .dring_tail   (dring_tail),
      .dring_head   (dring_head),
      .queue_push   (push_valid),
      .jobs_released(jobs_released),
      .raw_valid    (raw_valid),
      .raw_ready    (raw_ready),
      .raw_desc     (raw_desc),
      .desc_error   (desc_error),
      .busy         (reader_busy),
      .axi          (desc_axi)
  );

  sk_fe_desc_check u_desc_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .raw_valid (raw_valid),
      .raw_ready (raw_ready),
      .raw_desc  (raw_desc),
      .ring_index(dring_head),
      .job_valid (push_valid),
      .job       (push_job),
      .busy      (check_busy)
  );

  // ---------------------------------------------------------------------------
  // Stream matching
  // ---------------------------------------------------------------------------
  sk_fe_matcher #(
      .DEPTH(QUEUE_DEPTH)
  ) u_matcher (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_job      (push_job),
      .queue_count   (queue_count),
      .ring_drained  (ring_drained),
      .nodata_timeout(nodata_timeout),
      .s_llr_tvalid  (s_llr_tvalid),
      .s_llr_tready  (s_llr_tready),
      .s_llr_tdata   (s_llr_tdata),
      .s_llr_tid     (s_llr_tid),
      .s_llr_tlast   (s_llr_tlast),
      .job_out       (job_out),
      .beat_out      (beat_out),
      .stray_drained (stray_drained),
      .busy          (matcher_busy)
  );

  // ---------------------------------------------------------------------------
  // Completion ring
  // ---------------------------------------------------------------------------
  sk_fe_cpl_writer u_cpl_writer (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (cring_clear),
      .cring_base    (cring_base),
      .cring_size    (cring_size),
      .cring_head    (cring_head),
      .cring_tail    (cring_tail),
      .done_in       (done_in),
      .done_trace    (done_trace),
      .record_written(record_written),
      .record_status (record_status),
      .record_iters  (record_iters),
      .jobs_released (jobs_released),
      .cpl_error     (cpl_error),
      .busy          (writer_busy),
      .axi           (cpl_axi)
  );

  // ---------------------------------------------------------------------------
  // Offset table loader
  // ---------------------------------------------------------------------------
  sk_ofs_loader u_ofs_loader (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (ofs_start),
      .image_addr  (ofs_addr),
      .image_bank  (ofs_bank),
      .image_format(ofs_format),
      .image_crc   (ofs_crc),
      .busy        (ofs_busy),
      .load_done   (ofs_done),
      .axi         (ofs_axi),
      .ofs         (ofs_load)
  );

  // pprot carries no meaning for this block
  logic unused_pprot;
  assign unused_pprot = ^pprot;

endmodule
