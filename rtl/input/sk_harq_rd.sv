// =============================================================================
// sk_harq_rd.sv : soft-buffer read bursts into the read data buffer
// =============================================================================
module sk_harq_rd
  import sk_pkg::*;
#(
    parameter  int BURSTS_MAX = 8,
    localparam int BUF_DEPTH  = BURSTS_MAX * BURST_MAX,
    localparam int BUF_ADDR_W = $clog2(BUF_DEPTH),
    localparam int SB_BEAT_W  = POS_W - 4,
    localparam int OUT_W      = $clog2(BURSTS_MAX + 1)
) (
    input logic clk,
    input logic rst_n,

    // job control
    input  logic                 start,
    input  logic [   ADDR_W-1:0] base,
    input  logic [SB_BEAT_W-1:0] beats,
    input  logic                 abort,
    input  logic                 halt,
    input  logic [SB_BEAT_W-1:0] consumed,
    output logic [SB_BEAT_W-1:0] arrived,
    output logic                 error,
    output logic                 idle,

    // buffer read port of the walk
    input  logic                  buf_re,
    input  logic [BUF_ADDR_W-1:0] buf_raddr,
    output logic [AXI_DATA_W-1:0] buf_rdata,

    // AXI read channels
    output logic                  arvalid,
    input  logic                  arready,
    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic [ AXI_LEN_W-1:0] arlen,
    input  logic                  rvalid,
    output logic                  rready,
    input  logic [AXI_DATA_W-1:0] rdata,
    input  logic [           1:0] rresp,
    input  logic                  rlast
);

  localparam int BURST_SEL_W = SB_BEAT_W - 4;

  logic [      OUT_W-1:0] outstanding;
  logic                   active;
  logic                   discard;
  logic [BURST_SEL_W-1:0] next_burst;
  logic [  SB_BEAT_W-1:0] next_beat;
  logic [  SB_BEAT_W-1:0] burst_end;
  logic                   slot_free;
  logic                   issue;
  logic                   ar_fire;
  logic                   r_fire;
  logic                   r_keep;

  assign next_beat = {next_burst, 4'd0};
  assign burst_end = ((next_beat | SB_BEAT_W'(BURST_MAX - 1)) < beats)
                   ? (next_beat | SB_BEAT_W'(BURST_MAX - 1)) : beats - SB_BEAT_W'(1);

  // the slot of burst q is free once every beat of burst q - BURSTS_MAX is consumed
  assign slot_free = (SB_BEAT_W'(next_beat + SB_BEAT_W'(BURST_MAX)) <= consumed + SB_BEAT_W'(BUF_DEPTH))
                   && (outstanding < OUT_W'(BURSTS_MAX));
  assign issue = active && !discard && !halt && !arvalid && (next_beat < beats) && slot_free;

  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign r_keep = r_fire && !discard;
  assign rready = rst_n;
  assign arid = AXI_ID_SOFT;
  assign idle = (outstanding == '0) && !arvalid;

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      discard    <= 1'b0;
      next_burst <= '0;
      arvalid    <= 1'b0;
      araddr     <= '0;
      arlen      <= '0;
    end else begin
      if (start) begin
        active     <= 1'b1;
        discard    <= 1'b0;
        next_burst <= '0;
      end else if (abort) begin
        active  <= 1'b0;
        discard <= 1'b1;
      end else if (issue && burst_end == beats - SB_BEAT_W'(1)) begin
        active <= 1'b0;
      end

      if (ar_fire) begin
        arvalid <= 1'b0;
      end else if (issue && !start) begin
        arvalid    <= 1'b1;
        araddr     <= base + AXI_ADDR_W'({next_beat, 5'd0});
        arlen      <= AXI_LEN_W'(burst_end - next_beat);
        next_burst <= next_burst + BURST_SEL_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived     <= '0;
      error       <= 1'b0;
      outstanding <= '0;
    end else begin
      if (start) begin
        arrived <= '0;
        error   <= 1'b0;
      end else if (r_keep) begin
        arrived <= arrived + SB_BEAT_W'(1);
        if (rresp != AXI_RESP_OKAY) begin
          error <= 1'b1;
        end
      end

      if (ar_fire && !(r_fire && rlast)) begin
        outstanding <= outstanding + OUT_W'(1);
      end else if (!ar_fire && r_fire && rlast) begin
        outstanding <= outstanding - OUT_W'(1);
      end
    end
  end

  sk_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk  (clk),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata),
      .we   (r_keep),
      .waddr(BUF_ADDR_W'(arrived)),
      .wdata(rdata)
  );

endmodule
