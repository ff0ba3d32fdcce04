// =============================================================================
// m79.sv : arbiter miter of mutant m79
// =============================================================================
module sk_m79_side
  import sk_pkg::*;
#(
    parameter bit MUTANT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // requester side, one entry a requester
    input  logic [3:0] req_awvalid,
    input  logic [3:0][AXI_ID_W-1:0] req_awid,
    input  logic [3:0][AXI_ADDR_W-1:0] req_awaddr,
    input  logic [3:0][AXI_LEN_W-1:0] req_awlen,
    input  logic [3:0] req_wvalid,
    input  logic [3:0][AXI_DATA_W-1:0] req_wdata,
    input  logic [3:0][AXI_STRB_W-1:0] req_wstrb,
    input  logic [3:0] req_wlast,
    input  logic [3:0] req_bready,
    input  logic [3:0] req_arvalid,
    input  logic [3:0][AXI_ID_W-1:0] req_arid,
    input  logic [3:0][AXI_ADDR_W-1:0] req_araddr,
    input  logic [3:0][AXI_LEN_W-1:0] req_arlen,
    input  logic [3:0] req_rready,
    output logic [3:0] req_awready,
    output logic [3:0] req_wready,
    output logic [3:0] req_bvalid,
    output logic [3:0][AXI_ID_W-1:0] req_bid,
    output logic [3:0][1:0] req_bresp,
    output logic [3:0] req_arready,
    output logic [3:0] req_rvalid,
    output logic [3:0][AXI_ID_W-1:0] req_rid,
    output logic [3:0][AXI_DATA_W-1:0] req_rdata,
    output logic [3:0][1:0] req_rresp,
    output logic [3:0] req_rlast,

    // manager port
    output logic        mem_awvalid,
    output logic [AXI_ID_W-1:0] mem_awid,
    output logic [AXI_ADDR_W-1:0] mem_awaddr,
    output logic [AXI_LEN_W-1:0] mem_awlen,
    output logic        mem_wvalid,
    output logic [AXI_DATA_W-1:0] mem_wdata,
    output logic [AXI_STRB_W-1:0] mem_wstrb,
    output logic        mem_wlast,
    output logic        mem_bready,
    output logic        mem_arvalid,
    output logic [AXI_ID_W-1:0] mem_arid,
    output logic [AXI_ADDR_W-1:0] mem_araddr,
    output logic [AXI_LEN_W-1:0] mem_arlen,
    output logic        mem_rready,
    input  logic        mem_awready,
    input  logic        mem_wready,
    input  logic        mem_bvalid,
    input  logic [AXI_ID_W-1:0] mem_bid,
    input  logic [1:0] mem_bresp,
    input  logic        mem_arready,
    input  logic        mem_rvalid,
    input  logic [AXI_ID_W-1:0] mem_rid,
    input  logic [AXI_DATA_W-1:0] mem_rdata,
    input  logic [1:0] mem_rresp,
    input  logic        mem_rlast,
    output logic        outstanding
);

  sk_axi_if desc_axi ();
  sk_axi_if ofs_axi ();
  sk_axi_if soft_axi ();
  sk_axi_if cpl_axi ();
  sk_axi_if mem_axi ();

  // requesters
  assign desc_axi.awvalid = req_awvalid[0];
  assign desc_axi.awid = req_awid[0];
  assign desc_axi.awaddr = req_awaddr[0];
  assign desc_axi.awlen = req_awlen[0];
  assign desc_axi.wvalid = req_wvalid[0];
  assign desc_axi.wdata = req_wdata[0];
  assign desc_axi.wstrb = req_wstrb[0];
  assign desc_axi.wlast = req_wlast[0];
  assign desc_axi.bready = req_bready[0];
  assign desc_axi.arvalid = req_arvalid[0];
  assign desc_axi.arid = req_arid[0];
  assign desc_axi.araddr = req_araddr[0];
  assign desc_axi.arlen = req_arlen[0];
  assign desc_axi.rready = req_rready[0];
  assign req_awready[0] = desc_axi.awready;
  assign req_wready[0] = desc_axi.wready;
  assign req_bvalid[0] = desc_axi.bvalid;
  assign req_bid[0] = desc_axi.bid;
  assign req_bresp[0] = desc_axi.bresp;
  assign req_arready[0] = desc_axi.arready;
  assign req_rvalid[0] = desc_axi.rvalid;
  assign req_rid[0] = desc_axi.rid;
  assign req_rdata[0] = desc_axi.rdata;
  assign req_rresp[0] = desc_axi.rresp;
  assign req_rlast[0] = desc_axi.rlast;

  assign ofs_axi.awvalid = req_awvalid[1];
  assign ofs_axi.awid = req_awid[1];
  assign ofs_axi.awaddr = req_awaddr[1];
  assign ofs_axi.awlen = req_awlen[1];
  assign ofs_axi.wvalid = req_wvalid[1];
  assign ofs_axi.wdata = req_wdata[1];
  assign ofs_axi.wstrb = req_wstrb[1];
  assign ofs_axi.wlast = req_wlast[1];
  assign ofs_axi.bready = req_bready[1];
  assign ofs_axi.arvalid = req_arvalid[1];
  assign ofs_axi.arid = req_arid[1];
  assign ofs_axi.araddr = req_araddr[1];
  assign ofs_axi.arlen = req_arlen[1];
  assign ofs_axi.rready = req_rready[1];
  assign req_awready[1] = ofs_axi.awready;
  assign req_wready[1] = ofs_axi.wready;
  assign req_bvalid[1] = ofs_axi.bvalid;
  assign req_bid[1] = ofs_axi.bid;
  assign req_bresp[1] = ofs_axi.bresp;
  assign req_arready[1] = ofs_axi.arready;
  assign req_rvalid[1] = ofs_axi.rvalid;
  assign req_rid[1] = ofs_axi.rid;
  assign req_rdata[1] = ofs_axi.rdata;
  assign req_rresp[1] = ofs_axi.rresp;
  assign req_rlast[1] = ofs_axi.rlast;

  assign soft_axi.awvalid = req_awvalid[2];
  assign soft_axi.awid = req_awid[2];
  assign soft_axi.awaddr = req_awaddr[2];
  assign soft_axi.awlen = req_awlen[2];
  assign soft_axi.wvalid = req_wvalid[2];
  assign soft_axi.wdata = req_wdata[2];
  assign soft_axi.wstrb = req_wstrb[2];
  assign soft_axi.wlast = req_wlast[2];
  assign soft_axi.bready = req_bready[2];
  assign soft_axi.arvalid = req_arvalid[2];
  assign soft_axi.arid = req_arid[2];
  assign soft_axi.araddr = req_araddr[2];
  assign soft_axi.arlen = req_arlen[2];
  assign soft_axi.rready = req_rready[2];
  assign req_awready[2] = soft_axi.awready;
  assign req_wready[2] = soft_axi.wready;
  assign req_bvalid[2] = soft_axi.bvalid;
  assign req_bid[2] = soft_axi.bid;
  assign req_bresp[2] = soft_axi.bresp;
  assign req_arready[2] = soft_axi.arready;
  assign req_rvalid[2] = soft_axi.rvalid;
  assign req_rid[2] = soft_axi.rid;
  assign req_rdata[2] = soft_axi.rdata;
  assign req_rresp[2] = soft_axi.rresp;
  assign req_rlast[2] = soft_axi.rlast;

  assign cpl_axi.awvalid = req_awvalid[3];
  assign cpl_axi.awid = req_awid[3];
  assign cpl_axi.awaddr = req_awaddr[3];
  assign cpl_axi.awlen = req_awlen[3];
  assign cpl_axi.wvalid = req_wvalid[3];
  assign cpl_axi.wdata = req_wdata[3];
  assign cpl_axi.wstrb = req_wstrb[3];
  assign cpl_axi.wlast = req_wlast[3];
  assign cpl_axi.bready = req_bready[3];
  assign cpl_axi.arvalid = req_arvalid[3];
  assign cpl_axi.arid = req_arid[3];
  assign cpl_axi.araddr = req_araddr[3];
  assign cpl_axi.arlen = req_arlen[3];
  assign cpl_axi.rready = req_rready[3];
  assign req_awready[3] = cpl_axi.awready;
  assign req_wready[3] = cpl_axi.wready;
  assign req_bvalid[3] = cpl_axi.bvalid;
  assign req_bid[3] = cpl_axi.bid;
  assign req_bresp[3] = cpl_axi.bresp;
  assign req_arready[3] = cpl_axi.arready;
  assign req_rvalid[3] = cpl_axi.rvalid;
  assign req_rid[3] = cpl_axi.rid;
  assign req_rdata[3] = cpl_axi.rdata;
  assign req_rresp[3] = cpl_axi.rresp;
  assign req_rlast[3] = cpl_axi.rlast;

  // manager port
  assign mem_awvalid = mem_axi.awvalid;
  assign mem_awid = mem_axi.awid;
  assign mem_awaddr = mem_axi.awaddr;
  assign mem_awlen = mem_axi.awlen;
  assign mem_wvalid = mem_axi.wvalid;
  assign mem_wdata = mem_axi.wdata;
  assign mem_wstrb = mem_axi.wstrb;
  assign mem_wlast = mem_axi.wlast;
  assign mem_bready = mem_axi.bready;
  assign mem_arvalid = mem_axi.arvalid;
  assign mem_arid = mem_axi.arid;
  assign mem_araddr = mem_axi.araddr;
  assign mem_arlen = mem_axi.arlen;
  assign mem_rready = mem_axi.rready;
  assign mem_axi.awready = mem_awready;
  assign mem_axi.wready = mem_wready;
  assign mem_axi.bvalid = mem_bvalid;
  assign mem_axi.bid = mem_bid;
  assign mem_axi.bresp = mem_bresp;
  assign mem_axi.arready = mem_arready;
  assign mem_axi.rvalid = mem_rvalid;
  assign mem_axi.rid = mem_rid;
  assign mem_axi.rdata = mem_rdata;
  assign mem_axi.rresp = mem_rresp;
  assign mem_axi.rlast = mem_rlast;

  if (MUTANT) begin : g_gate
    sk_axi_arbiter_m79 u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .desc_axi   (desc_axi),
        .ofs_axi    (ofs_axi),
        .soft_axi   (soft_axi),
        .cpl_axi    (cpl_axi),
        .mem_axi    (mem_axi),
        .outstanding(outstanding)
    );
  end else begin : g_gold
    sk_axi_arbiter u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .desc_axi   (desc_axi),
        .ofs_axi    (ofs_axi),
        .soft_axi   (soft_axi),
        .cpl_axi    (cpl_axi),
        .mem_axi    (mem_axi),
        .outstanding(outstanding)
    );
  end

endmodule

module sk_m79_arbiter_fv
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // requester side and manager port inputs, free
    input logic [3:0] req_awvalid,
    input logic [3:0][AXI_ID_W-1:0] req_awid,
    input logic [3:0][AXI_ADDR_W-1:0] req_awaddr,
    input logic [3:0][AXI_LEN_W-1:0] req_awlen,
    input logic [3:0] req_wvalid,
    input logic [3:0][AXI_DATA_W-1:0] req_wdata,
    input logic [3:0][AXI_STRB_W-1:0] req_wstrb,
    input logic [3:0] req_wlast,
    input logic [3:0] req_bready,
    input logic [3:0] req_arvalid,
    input logic [3:0][AXI_ID_W-1:0] req_arid,
    input logic [3:0][AXI_ADDR_W-1:0] req_araddr,
    input logic [3:0][AXI_LEN_W-1:0] req_arlen,
    input logic [3:0] req_rready,
    input logic        mem_awready,
    input logic        mem_wready,
    input logic        mem_bvalid,
    input logic [AXI_ID_W-1:0] mem_bid,
    input logic [1:0] mem_bresp,
    input logic        mem_arready,
    input logic        mem_rvalid,
    input logic [AXI_ID_W-1:0] mem_rid,
    input logic [AXI_DATA_W-1:0] mem_rdata,
    input logic [1:0] mem_rresp,
    input logic        mem_rlast
);

  // ===========================================================================
  // Reset at the first step
  // ===========================================================================
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ===========================================================================
  // Offset loader write channels
  // ===========================================================================
  // The offset loader only reads, and drives its write channels with the
  // constants below (sk_ofs_loader.sv, unused write channels).
  logic [3:0] awvalid;
  logic [3:0] wvalid;
  logic [3:0] bready;

  always_comb begin
    awvalid    = req_awvalid;
    wvalid     = req_wvalid;
    bready     = req_bready;
    awvalid[1] = 1'b0;
    wvalid[1]  = 1'b0;
    bready[1]  = 1'b1;
  end

  // ===========================================================================
  // Shipped and mutated arbiters
  // ===========================================================================
  logic [3:0] gold_req_awready;
  logic [3:0] gold_req_wready;
  logic [3:0] gold_req_bvalid;
  logic [3:0][AXI_ID_W-1:0] gold_req_bid;
  logic [3:0][1:0] gold_req_bresp;
  logic [3:0] gold_req_arready;
  logic [3:0] gold_req_rvalid;
  logic [3:0][AXI_ID_W-1:0] gold_req_rid;
  logic [3:0][AXI_DATA_W-1:0] gold_req_rdata;
  logic [3:0][1:0] gold_req_rresp;
  logic [3:0] gold_req_rlast;
  logic        gold_mem_awvalid;
  logic [AXI_ID_W-1:0] gold_mem_awid;
  logic [AXI_ADDR_W-1:0] gold_mem_awaddr;
  logic [AXI_LEN_W-1:0] gold_mem_awlen;
  logic        gold_mem_wvalid;
  logic [AXI_DATA_W-1:0] gold_mem_wdata;
  logic [AXI_STRB_W-1:0] gold_mem_wstrb;
  logic        gold_mem_wlast;
  logic        gold_mem_bready;
  logic        gold_mem_arvalid;
  logic [AXI_ID_W-1:0] gold_mem_arid;
  logic [AXI_ADDR_W-1:0] gold_mem_araddr;
  logic [AXI_LEN_W-1:0] gold_mem_arlen;
  logic        gold_mem_rready;
  logic gold_outstanding;
  logic [3:0] gate_req_awready;
  logic [3:0] gate_req_wready;
  logic [3:0] gate_req_bvalid;
  logic [3:0][AXI_ID_W-1:0] gate_req_bid;
  logic [3:0][1:0] gate_req_bresp;
  logic [3:0] gate_req_arready;
  logic [3:0] gate_req_rvalid;
  logic [3:0][AXI_ID_W-1:0] gate_req_rid;
  logic [3:0][AXI_DATA_W-1:0] gate_req_rdata;
  logic [3:0][1:0] gate_req_rresp;
  logic [3:0] gate_req_rlast;
  logic        gate_mem_awvalid;
  logic [AXI_ID_W-1:0] gate_mem_awid;
  logic [AXI_ADDR_W-1:0] gate_mem_awaddr;
  logic [AXI_LEN_W-1:0] gate_mem_awlen;
  logic        gate_mem_wvalid;
  logic [AXI_DATA_W-1:0] gate_mem_wdata;
  logic [AXI_STRB_W-1:0] gate_mem_wstrb;
  logic        gate_mem_wlast;
  logic        gate_mem_bready;
  logic        gate_mem_arvalid;
  logic [AXI_ID_W-1:0] gate_mem_arid;
  logic [AXI_ADDR_W-1:0] gate_mem_araddr;
  logic [AXI_LEN_W-1:0] gate_mem_arlen;
  logic        gate_mem_rready;
  logic gate_outstanding;

  sk_m79_side #(
      .MUTANT(1'b0)
  ) u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_awvalid(awvalid),
      .req_awid(req_awid),
      .req_awaddr(req_awaddr),
      .req_awlen(req_awlen),
      .req_wvalid(wvalid),
      .req_wdata(req_wdata),
      .req_wstrb(req_wstrb),
      .req_wlast(req_wlast),
      .req_bready(bready),
      .req_arvalid(req_arvalid),
      .req_arid(req_arid),
      .req_araddr(req_araddr),
      .req_arlen(req_arlen),
      .req_rready(req_rready),
      .req_awready(gold_req_awready),
      .req_wready(gold_req_wready),
      .req_bvalid(gold_req_bvalid),
      .req_bid(gold_req_bid),
      .req_bresp(gold_req_bresp),
      .req_arready(gold_req_arready),
      .req_rvalid(gold_req_rvalid),
      .req_rid(gold_req_rid),
      .req_rdata(gold_req_rdata),
      .req_rresp(gold_req_rresp),
      .req_rlast(gold_req_rlast),
      .mem_awvalid(gold_mem_awvalid),
      .mem_awid(gold_mem_awid),
      .mem_awaddr(gold_mem_awaddr),
      .mem_awlen(gold_mem_awlen),
      .mem_wvalid(gold_mem_wvalid),
      .mem_wdata(gold_mem_wdata),
      .mem_wstrb(gold_mem_wstrb),
      .mem_wlast(gold_mem_wlast),
      .mem_bready(gold_mem_bready),
      .mem_arvalid(gold_mem_arvalid),
      .mem_arid(gold_mem_arid),
      .mem_araddr(gold_mem_araddr),
      .mem_arlen(gold_mem_arlen),
      .mem_rready(gold_mem_rready),
      .mem_awready(mem_awready),
      .mem_wready(mem_wready),
      .mem_bvalid(mem_bvalid),
      .mem_bid(mem_bid),
      .mem_bresp(mem_bresp),
      .mem_arready(mem_arready),
      .mem_rvalid(mem_rvalid),
      .mem_rid(mem_rid),
      .mem_rdata(mem_rdata),
      .mem_rresp(mem_rresp),
      .mem_rlast(mem_rlast),
      .outstanding(gold_outstanding)
  );

  sk_m79_side #(
      .MUTANT(1'b1)
  ) u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_awvalid(awvalid),
      .req_awid(req_awid),
      .req_awaddr(req_awaddr),
      .req_awlen(req_awlen),
      .req_wvalid(wvalid),
      .req_wdata(req_wdata),
      .req_wstrb(req_wstrb),
      .req_wlast(req_wlast),
      .req_bready(bready),
      .req_arvalid(req_arvalid),
      .req_arid(req_arid),
      .req_araddr(req_araddr),
      .req_arlen(req_arlen),
      .req_rready(req_rready),
      .req_awready(gate_req_awready),
      .req_wready(gate_req_wready),
      .req_bvalid(gate_req_bvalid),
      .req_bid(gate_req_bid),
      .req_bresp(gate_req_bresp),
      .req_arready(gate_req_arready),
      .req_rvalid(gate_req_rvalid),
      .req_rid(gate_req_rid),
      .req_rdata(gate_req_rdata),
      .req_rresp(gate_req_rresp),
      .req_rlast(gate_req_rlast),
      .mem_awvalid(gate_mem_awvalid),
      .mem_awid(gate_mem_awid),
      .mem_awaddr(gate_mem_awaddr),
      .mem_awlen(gate_mem_awlen),
      .mem_wvalid(gate_mem_wvalid),
      .mem_wdata(gate_mem_wdata),
      .mem_wstrb(gate_mem_wstrb),
      .mem_wlast(gate_mem_wlast),
      .mem_bready(gate_mem_bready),
      .mem_arvalid(gate_mem_arvalid),
      .mem_arid(gate_mem_arid),
      .mem_araddr(gate_mem_araddr),
      .mem_arlen(gate_mem_arlen),
      .mem_rready(gate_mem_rready),
      .mem_awready(mem_awready),
      .mem_wready(mem_wready),
      .mem_bvalid(mem_bvalid),
      .mem_bid(mem_bid),
      .mem_bresp(mem_bresp),
      .mem_arready(mem_arready),
      .mem_rvalid(mem_rvalid),
      .mem_rid(mem_rid),
      .mem_rdata(mem_rdata),
      .mem_rresp(mem_rresp),
      .mem_rlast(mem_rlast),
      .outstanding(gate_outstanding)
  );

  // ===========================================================================
  // Equal outputs
  // ===========================================================================
  always_comb begin
    if (started) begin
      assert (gold_req_awready == gate_req_awready);
      assert (gold_req_wready == gate_req_wready);
      assert (gold_req_bvalid == gate_req_bvalid);
      assert (gold_req_bid == gate_req_bid);
      assert (gold_req_bresp == gate_req_bresp);
      assert (gold_req_arready == gate_req_arready);
      assert (gold_req_rvalid == gate_req_rvalid);
      assert (gold_req_rid == gate_req_rid);
      assert (gold_req_rdata == gate_req_rdata);
      assert (gold_req_rresp == gate_req_rresp);
      assert (gold_req_rlast == gate_req_rlast);
      assert (gold_mem_awvalid == gate_mem_awvalid);
      assert (gold_mem_awid == gate_mem_awid);
      assert (gold_mem_awaddr == gate_mem_awaddr);
      assert (gold_mem_awlen == gate_mem_awlen);
      assert (gold_mem_wvalid == gate_mem_wvalid);
      assert (!gold_mem_wvalid || gold_mem_wdata == gate_mem_wdata);
      assert (!gold_mem_wvalid || gold_mem_wstrb == gate_mem_wstrb);
      assert (gold_mem_wlast == gate_mem_wlast);
      assert (gold_mem_bready == gate_mem_bready);
      assert (gold_mem_arvalid == gate_mem_arvalid);
      assert (gold_mem_arid == gate_mem_arid);
      assert (gold_mem_araddr == gate_mem_araddr);
      assert (gold_mem_arlen == gate_mem_arlen);
      assert (gold_mem_rready == gate_mem_rready);
      assert (gold_outstanding == gate_outstanding);
    end
  end

  // ===========================================================================
  // Induction strengthening
  // ===========================================================================
  // The W order queue has no reset, so its entries match only where they are
  // occupied. No write address of the offset loader is ever selected, and
  // every other register matches.
  localparam int ORDER_DEPTH = 8;

  always_comb begin
    if (started) begin
      assert (!u_gold.g_gold.u_arbiter.aw_locked || u_gold.g_gold.u_arbiter.aw_sel != 2'd1);
      assert (u_gold.g_gold.u_arbiter.aw_locked == u_gate.g_gate.u_arbiter.aw_locked);
      assert (u_gold.g_gold.u_arbiter.aw_sel == u_gate.g_gate.u_arbiter.aw_sel);
      assert (u_gold.g_gold.u_arbiter.aw_last_grant == u_gate.g_gate.u_arbiter.aw_last_grant);
      assert (u_gold.g_gold.u_arbiter.ar_locked == u_gate.g_gate.u_arbiter.ar_locked);
      assert (u_gold.g_gold.u_arbiter.ar_sel == u_gate.g_gate.u_arbiter.ar_sel);
      assert (u_gold.g_gold.u_arbiter.ar_last_grant == u_gate.g_gate.u_arbiter.ar_last_grant);
      assert (u_gold.g_gold.u_arbiter.reads_open == u_gate.g_gate.u_arbiter.reads_open);
      assert (u_gold.g_gold.u_arbiter.writes_open == u_gate.g_gate.u_arbiter.writes_open);
      assert (u_gold.g_gold.u_arbiter.order_rd == u_gate.g_gate.u_arbiter.order_rd);
      assert (u_gold.g_gold.u_arbiter.order_wr == u_gate.g_gate.u_arbiter.order_wr);
      assert (u_gold.g_gold.u_arbiter.order_count == u_gate.g_gate.u_arbiter.order_count);
      assert (u_gold.g_gold.u_arbiter.order_count <= 4'(ORDER_DEPTH));
      assert (u_gold.g_gold.u_arbiter.order_wr
              == 3'(u_gold.g_gold.u_arbiter.order_rd + u_gold.g_gold.u_arbiter.order_count));
      for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
        if (3'(entry - int'(u_gold.g_gold.u_arbiter.order_rd)) < u_gold.g_gold.u_arbiter.order_count) begin
          assert (u_gold.g_gold.u_arbiter.order_mem[entry] == u_gate.g_gate.u_arbiter.order_mem[entry]);
        end
      end
    end
  end

endmodule
