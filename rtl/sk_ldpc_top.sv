// =============================================================================
// sk_ldpc_top.sv : LDPC decoder subsystem top level
// =============================================================================
module sk_ldpc_top
  import sk_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    // APB4 register port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [APB_ADDR_W-1:0]   apb_paddr,
    input  logic [APB_DATA_W-1:0]   apb_pwdata,
    input  logic [3:0]              apb_pstrb,
    input  logic [2:0]              apb_pprot,
    output logic                    apb_pready,
    output logic [APB_DATA_W-1:0]   apb_prdata,
    output logic                    apb_pslverr,

    // AXI4 manager: write address
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [AXI_ID_W-1:0]     m_axi_awid,
    output logic [AXI_ADDR_W-1:0]   m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]    m_axi_awlen,
    output logic [2:0]              m_axi_awsize,
    output logic [1:0]              m_axi_awburst,
    output logic [3:0]              m_axi_awcache,
    output logic [2:0]              m_axi_awprot,

    // AXI4 manager: write data
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AXI_DATA_W-1:0]   m_axi_wdata,
    output logic [AXI_STRB_W-1:0]   m_axi_wstrb,
    output logic                    m_axi_wlast,

    // AXI4 manager: write response
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [AXI_ID_W-1:0]     m_axi_bid,
    input  logic [1:0]              m_axi_bresp,

    // AXI4 manager: read address
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [AXI_ID_W-1:0]     m_axi_arid,
    output logic [AXI_ADDR_W-1:0]   m_axi_araddr,
    output logic [AXI_LEN_W-1:0]    m_axi_arlen,
    output logic [2:0]              m_axi_arsize,
    output logic [1:0]              m_axi_arburst,
    output logic [3:0]              m_axi_arcache,
    output logic [2:0]              m_axi_arprot,

    // AXI4 manager: read data
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [AXI_ID_W-1:0]     m_axi_rid,
    input  logic [AXI_DATA_W-1:0]   m_axi_rdata,
    input  logic [1:0]              m_axi_rresp,
    input  logic                    m_axi_rlast,

    // LLR stream from the demapper
    input  logic                    s_llr_tvalid,
    output logic                    s_llr_tready,
    input  logic [IN_DATA_W-1:0]    s_llr_tdata,
    input  logic [IN_ID_W-1:0]      s_llr_tid,
    input  logic                    s_llr_tlast,

    // frame timer
    input  logic [TIME_W-1:0]       time_value,
    input  logic                    time_load,

    // hard-decision stream
    output logic                    m_hd_tvalid,
    input  logic                    m_hd_tready,
    output logic [OUT_DATA_W-1:0]   m_hd_tdata,
    output logic                    m_hd_tlast,
    output logic [OUT_USER_W-1:0]   m_hd_tuser,

    output logic                    irq
);

  // ===========================================================================
  // APP-write observation points
  // ===========================================================================
  logic                    mon_app_wr_valid;
  logic [JOB_ID_W-1:0]     mon_app_wr_job;
  logic [ITER_W-1:0]       mon_app_wr_iter;
  logic [ROW_W-1:0]        mon_app_wr_row;
  logic [COL_W-1:0]        mon_app_wr_col;
  logic [ZC_W-1:0]         mon_app_wr_rot;
  logic [LANES*APP_W-1:0]  mon_app_wr_data;

  // ===========================================================================
  // Units are wired in as they land
  // ===========================================================================
  assign apb_pready       = rst_n;
  assign apb_prdata       = '0;
  assign apb_pslverr      = 1'b0;
  assign m_axi_awvalid    = 1'b0;
  assign m_axi_awid       = '0;
  assign m_axi_awaddr     = '0;
  assign m_axi_awlen      = '0;
  assign m_axi_awsize     = AXI_SIZE_32B;
  assign m_axi_awburst    = AXI_BURST_INCR;
  assign m_axi_awcache    = 4'b0011;
  assign m_axi_awprot     = 3'b000;
  assign m_axi_wvalid     = 1'b0;
  assign m_axi_wdata      = '0;
  assign m_axi_wstrb      = '0;
  assign m_axi_wlast      = 1'b0;
  assign m_axi_bready     = 1'b0;
  assign m_axi_arvalid    = 1'b0;
  assign m_axi_arid       = '0;
  assign m_axi_araddr     = '0;
  assign m_axi_arlen      = '0;
  assign m_axi_arsize     = AXI_SIZE_32B;
  assign m_axi_arburst    = AXI_BURST_INCR;
  assign m_axi_arcache    = 4'b0011;
  assign m_axi_arprot     = 3'b000;
  assign m_axi_rready     = 1'b0;
  assign s_llr_tready     = 1'b0;
  assign m_hd_tvalid      = 1'b0;
  assign m_hd_tdata       = '0;
  assign m_hd_tlast       = 1'b0;
  assign m_hd_tuser       = '0;
  assign irq              = 1'b0;

  assign mon_app_wr_valid = 1'b0;
  assign mon_app_wr_job   = '0;
  assign mon_app_wr_iter  = '0;
  assign mon_app_wr_row   = '0;
  assign mon_app_wr_col   = '0;
  assign mon_app_wr_rot   = '0;
  assign mon_app_wr_data  = '0;

endmodule
