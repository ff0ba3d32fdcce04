// =============================================================================
// sk_ldpc_top.sv : LDPC decoder subsystem top level
// =============================================================================
module sk_ldpc_top
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 register port
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // AXI4 manager: write address
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,

    // AXI4 manager: write data
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,

    // AXI4 manager: write response
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    // AXI4 manager: read address
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,

    // AXI4 manager: read data
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,

    // LLR stream from the demapper
    input  logic                 s_llr_tvalid,
    output logic                 s_llr_tready,
    input  logic [IN_DATA_W-1:0] s_llr_tdata,
    input  logic [  IN_ID_W-1:0] s_llr_tid,
    input  logic                 s_llr_tlast,

    // frame timer
    input logic [TIME_W-1:0] time_value,
    input logic              time_load,

    // hard-decision stream
    output logic                  m_hd_tvalid,
    input  logic                  m_hd_tready,
    output logic [OUT_DATA_W-1:0] m_hd_tdata,
    output logic                  m_hd_tlast,
    output logic [OUT_USER_W-1:0] m_hd_tuser,

    output logic irq
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The port drives this register alone, and every unit is reset from its
  // output, so the reset tree has a whole cycle. The register needs no reset
  // of its own, because it follows rst_n after one edge.
  logic reset_n;

  always_ff @(posedge clk) begin
    reset_n <= rst_n;
  end

  // ===========================================================================
  // Unit links
  // ===========================================================================
  sk_axi_if desc_axi ();
  sk_axi_if ofs_axi ();
  sk_axi_if soft_axi ();
  sk_axi_if cpl_axi ();
  sk_axi_if mem_axi ();

  sk_job_if ingest_job ();
  sk_beat_if ingest_beat ();
  sk_job_if load_job ();
  sk_cbuf_if cbuf ();
  sk_job_if decode_job ();
  sk_app_load_if app_load ();
  sk_ofs_load_if ofs_load ();
  sk_cap_if cap_link ();
  sk_hd_if hd ();
  sk_job_if output_job ();
  sk_job_if done_job ();

  sk_trace_if done_trace ();

  logic   [     TIME_W-1:0]               time_now;
  logic                                   time_loaded;
  logic                                   axi_outstanding;
  logic                                   out_busy;
  logic                                   pair_disable;
  logic                                   decode_busy;

  // Handshake outputs before the reset gate
  logic                                   fe_pready;
  logic                                   fe_llr_tready;
  logic                                   fe_irq;
  logic                                   out_hd_tvalid;

  // APP-write observation points
  sides_t                                 mon_app_wr_valid;
  logic   [      SIDES-1:0][JOB_ID_W-1:0] mon_app_wr_job;
  logic   [     ITER_W-1:0]               mon_app_wr_iter;
  logic   [      ROW_W-1:0]               mon_app_wr_row;
  logic   [      COL_W-1:0]               mon_app_wr_col;
  logic   [       ZC_W-1:0]               mon_app_wr_rot;
  logic   [LANES*APP_W-1:0]               mon_app_wr_data;

  // ===========================================================================
  // Time base and deadline scheduler
  // ===========================================================================
  sk_time_base u_time_base (
      .clk        (clk),
      .rst_n      (reset_n),
      .time_value (time_value),
      .time_load  (time_load),
      .time_now   (time_now),
      .time_loaded(time_loaded)
  );

  sk_deadline_sched u_deadline (
      .clk      (clk),
      .rst_n    (reset_n),
      .time_now (time_now),
      .time_load(time_loaded),
      .cap_if   (cap_link)
  );

  // ===========================================================================
  // Job front end
  // ===========================================================================
  sk_front_end u_front_end (
      .clk            (clk),
      .rst_n          (reset_n),
      .psel           (apb_psel),
      .penable        (apb_penable),
      .pwrite         (apb_pwrite),
      .paddr          (apb_paddr),
      .pwdata         (apb_pwdata),
      .pstrb          (apb_pstrb),
      .pprot          (apb_pprot),
      .pready         (fe_pready),
      .prdata         (apb_prdata),
      .pslverr        (apb_pslverr),
      .s_llr_tvalid   (s_llr_tvalid),
      .s_llr_tready   (fe_llr_tready),
      .s_llr_tdata    (s_llr_tdata),
      .s_llr_tid      (s_llr_tid),
      .s_llr_tlast    (s_llr_tlast),
      .time_now       (time_now),
      .pipe_busy      (out_busy),
      .axi_outstanding(axi_outstanding),
      .desc_axi       (desc_axi),
      .ofs_axi        (ofs_axi),
      .cpl_axi        (cpl_axi),
      .job_out        (ingest_job),
      .beat_out       (ingest_beat),
      .done_in        (done_job),
      .done_trace     (done_trace),
      .decode_busy    (decode_busy),
      .ofs_load       (ofs_load),
      .pair_disable   (pair_disable),
      .irq            (fe_irq)
  );

  // ===========================================================================
  // Rate recovery, HARQ combine and APP load
  // ===========================================================================
  sk_rate_recovery u_rate_recovery (
      .clk    (clk),
      .rst_n  (reset_n),
      .job_in (ingest_job),
      .beat_in(ingest_beat),
      .job_out(load_job),
      .cbuf   (cbuf)
  );

  sk_harq_dma u_harq_dma (
      .clk    (clk),
      .rst_n  (reset_n),
      .job_in (load_job),
      .job_out(decode_job),
      .cbuf   (cbuf),
      .axi    (soft_axi),
      .app    (app_load)
  );

  // ===========================================================================
  // Decoder core
  // ===========================================================================
  sk_dec_core u_dec_core (
      .clk         (clk),
      .rst_n       (reset_n),
      .job_in      (decode_job),
      .job_out     (output_job),
      .app_load    (app_load),
      .ofs_load    (ofs_load),
      .cap_link    (cap_link),
      .hd          (hd),
      .pair_disable(pair_disable),
      .decode_busy (decode_busy),
      .mon_wr_valid(mon_app_wr_valid),
      .mon_wr_job  (mon_app_wr_job),
      .mon_wr_col  (mon_app_wr_col),
      .mon_wr_rot  (mon_app_wr_rot),
      .mon_wr_row  (mon_app_wr_row),
      .mon_wr_iter (mon_app_wr_iter),
      .mon_wr_data (mon_app_wr_data)
  );

  // ===========================================================================
  // Termination output
  // ===========================================================================
  sk_out_stage u_out_stage (
      .clk        (clk),
      .rst_n      (reset_n),
      .hd         (hd),
      .job_in     (output_job),
      .job_out    (done_job),
      .trace_out  (done_trace),
      .m_hd_tvalid(out_hd_tvalid),
      .m_hd_tready(m_hd_tready),
      .m_hd_tdata (m_hd_tdata),
      .m_hd_tlast (m_hd_tlast),
      .m_hd_tuser (m_hd_tuser),
      .busy       (out_busy)
  );

  // ===========================================================================
  // Port handshakes in reset
  // ===========================================================================
  // The units hold these low while reset_n is low. The port's own rst_n
  // closes them in the first reset cycle too, before reset_n follows.
  assign apb_pready   = rst_n && fe_pready;
  assign s_llr_tready = rst_n && fe_llr_tready;
  assign m_hd_tvalid  = rst_n && out_hd_tvalid;
  assign irq          = rst_n && fe_irq;

  // ===========================================================================
  // AXI4 manager port
  // ===========================================================================
  sk_axi_arbiter u_axi_arbiter (
      .clk        (clk),
      .rst_n      (reset_n),
      .desc_axi   (desc_axi),
      .ofs_axi    (ofs_axi),
      .soft_axi   (soft_axi),
      .cpl_axi    (cpl_axi),
      .mem_axi    (mem_axi),
      .outstanding(axi_outstanding)
  );

  assign m_axi_awvalid   = rst_n && mem_axi.awvalid;
  assign mem_axi.awready = m_axi_awready;
  assign m_axi_awid      = mem_axi.awid;
  assign m_axi_awaddr    = mem_axi.awaddr;
  assign m_axi_awlen     = mem_axi.awlen;
  assign m_axi_awsize    = AXI_SIZE_32B;
  assign m_axi_awburst   = AXI_BURST_INCR;
  assign m_axi_awcache   = 4'b0011;
  assign m_axi_awprot    = 3'b000;

  assign m_axi_wvalid    = rst_n && mem_axi.wvalid;
  assign mem_axi.wready  = m_axi_wready;
  assign m_axi_wdata     = mem_axi.wdata;
  assign m_axi_wstrb     = mem_axi.wstrb;
  assign m_axi_wlast     = mem_axi.wlast;

  assign mem_axi.bvalid  = m_axi_bvalid;
  assign m_axi_bready    = rst_n && mem_axi.bready;
  assign mem_axi.bid     = m_axi_bid;
  assign mem_axi.bresp   = m_axi_bresp;

  assign m_axi_arvalid   = rst_n && mem_axi.arvalid;
  assign mem_axi.arready = m_axi_arready;
  assign m_axi_arid      = mem_axi.arid;
  assign m_axi_araddr    = mem_axi.araddr;
  assign m_axi_arlen     = mem_axi.arlen;
  assign m_axi_arsize    = AXI_SIZE_32B;
  assign m_axi_arburst   = AXI_BURST_INCR;
  assign m_axi_arcache   = 4'b0011;
  assign m_axi_arprot    = 3'b000;

  assign mem_axi.rvalid  = m_axi_rvalid;
  assign m_axi_rready    = rst_n && mem_axi.rready;
  assign mem_axi.rid     = m_axi_rid;
  assign mem_axi.rdata   = m_axi_rdata;
  assign mem_axi.rresp   = m_axi_rresp;
  assign mem_axi.rlast   = m_axi_rlast;

endmodule
