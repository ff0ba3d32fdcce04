// =============================================================================
// sk_harq_wr.sv : soft-buffer write bursts and responses
// =============================================================================
module sk_harq_wr
  import sk_pkg::*;
#(
    parameter  int W_DEPTH  = 8,
    parameter  int AW_DEPTH = 4,
    localparam int W_CNT_W  = $clog2(W_DEPTH + 1),
    localparam int AW_CNT_W = $clog2(AW_DEPTH + 1),
    localparam int OUT_W    = 8
) (
    input logic clk,
    input logic rst_n,

    // bursts and beats from the walk
    input  logic                  aw_push,
    input  logic [AXI_ADDR_W-1:0] aw_push_addr,
    input  logic [ AXI_LEN_W-1:0] aw_push_len,
    output logic [  AW_CNT_W-1:0] aw_count,
    input  logic                  w_push,
    input  logic [AXI_DATA_W-1:0] w_push_data,
    input  logic                  w_push_last,
    output logic [   W_CNT_W-1:0] w_count,

    // responses
    output logic resp_valid,
    output logic resp_error,
    output logic idle,

    // AXI write channels
    output logic                  awvalid,
    input  logic                  awready,
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [ AXI_LEN_W-1:0] awlen,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    output logic                  bready,
    // responses reach this requester already routed by ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [           1:0] bresp
);

  localparam int AW_W = AXI_ADDR_W + AXI_LEN_W;
  localparam int W_W = AXI_DATA_W + 1;

  logic             aw_empty;
  // full is checked inside the FIFO by its bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             aw_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             w_empty;
  // full is checked inside the FIFO by its bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic             w_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             aw_fire;
  logic             w_fire;
  logic             b_fire;
  logic [OUT_W-1:0] w_allowed;
  logic [OUT_W-1:0] b_pending;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  sk_input_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (aw_push),
      .push_data({aw_push_addr, aw_push_len}),
      .pop      (aw_fire),
      .head     ({awaddr, awlen}),
      .empty    (aw_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  sk_input_fifo #(
      .WIDTH(W_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (w_push),
      .push_data({w_push_data, w_push_last}),
      .pop      (w_fire),
      .head     ({wdata, wlast}),
      .empty    (w_empty),
      .full     (w_full),
      .count    (w_count)
  );

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  // W beats of a burst follow only once its address has been accepted.
  assign awvalid = !aw_empty;
  assign awid    = AXI_ID_SOFT;
  assign wvalid  = !w_empty && (w_allowed != '0);
  assign wstrb   = '1;
  assign bready  = rst_n;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_allowed <= '0;
      b_pending <= '0;
    end else begin
      w_allowed <= w_allowed + OUT_W'(aw_fire) - OUT_W'(w_fire && wlast);
      b_pending <= b_pending + OUT_W'(aw_fire) - OUT_W'(b_fire);
    end
  end

  assign resp_valid = b_fire;
  assign resp_error = b_fire && (bresp != AXI_RESP_OKAY);
  assign idle       = aw_empty && w_empty && (b_pending == '0);

endmodule
