// =============================================================================
// sk_axi_if.sv : AXI4 manager channels of one requester
// =============================================================================
interface sk_axi_if #(
    parameter int ID_W = sk_pkg::AXI_ID_W
);
  import sk_pkg::*;

  // write address
  logic                  awvalid;
  logic                  awready;
  logic [      ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;

  // write data
  logic                  wvalid;
  logic                  wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;

  // write response
  logic                  bvalid;
  logic                  bready;
  logic [      ID_W-1:0] bid;
  logic [           1:0] bresp;

  // read address
  logic                  arvalid;
  logic                  arready;
  logic [      ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;

  // read data
  logic                  rvalid;
  logic                  rready;
  logic [      ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;

  // AxSIZE is always 32 bytes and AxBURST always INCR, so they are not carried.

  modport mgr(
      output awvalid, awid, awaddr, awlen,
      input awready,
      output wvalid, wdata, wstrb, wlast,
      input wready,
      input bvalid, bid, bresp,
      output bready,
      output arvalid, arid, araddr, arlen,
      input arready,
      input rvalid, rid, rdata, rresp, rlast,
      output rready
  );

  modport sub(
      input awvalid, awid, awaddr, awlen,
      output awready,
      input wvalid, wdata, wstrb, wlast,
      output wready,
      output bvalid, bid, bresp,
      input bready,
      input arvalid, arid, araddr, arlen,
      output arready,
      output rvalid, rid, rdata, rresp, rlast,
      input rready
  );

  modport mon(
      input awvalid, awid, awaddr, awlen, awready,
      input wvalid, wdata, wstrb, wlast, wready,
      input bvalid, bid, bresp, bready,
      input arvalid, arid, araddr, arlen, arready,
      input rvalid, rid, rdata, rresp, rlast, rready
  );

endinterface
