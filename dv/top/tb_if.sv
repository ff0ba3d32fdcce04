// =============================================================================
// tb_if.sv : testbench-side port bundles of the top level
// =============================================================================

// -----------------------------------------------------------------------------
// APB4
// -----------------------------------------------------------------------------
interface sk_tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

// -----------------------------------------------------------------------------
// AXI4, the testbench being the subordinate
// -----------------------------------------------------------------------------
interface sk_tb_axi_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [3:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic         wvalid;
  logic         wready;
  logic [255:0] wdata;
  logic [31:0]  wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [3:0]   bid;
  logic [1:0]   bresp;
  logic         arvalid;
  logic         arready;
  logic [3:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic         rvalid;
  logic         rready;
  logic [3:0]   rid;
  logic [255:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
endinterface

// -----------------------------------------------------------------------------
// LLR input stream
// -----------------------------------------------------------------------------
interface sk_tb_llr_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [15:0]  tid;
  logic         tlast;
endinterface

// -----------------------------------------------------------------------------
// Hard-decision output stream
// -----------------------------------------------------------------------------
interface sk_tb_hd_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
  logic [31:0] tuser;
endinterface

// -----------------------------------------------------------------------------
// Reset, frame timer and interrupt
// -----------------------------------------------------------------------------
interface sk_tb_sys_if (
    input logic clk
);
  logic        rst_n;
  logic [63:0] time_value;
  logic        time_load;
  logic        irq;
  longint      cycle;
endinterface
