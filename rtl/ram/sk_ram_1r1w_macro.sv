// =============================================================================
// sk_ram_1r1w_macro.sv : one-read one-write platform macro by shape index
// =============================================================================
module sk_ram_1r1w_macro #(
    parameter  int SHAPE  = 0,
    localparam int DEPTH  = sk_ram_pkg::SHAPE_1R1W_DEPTH[SHAPE],
    localparam int WIDTH  = sk_ram_pkg::SHAPE_1R1W_WIDTH[SHAPE],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  localparam logic [WIDTH-1:0] FULL_MASK = '1;

  case (SHAPE)
    0: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FULL_MASK)
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FULL_MASK)
      );
    end
    2: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FULL_MASK)
      );
    end
    default:
    begin : g_unknown
      $error("sk_ram_1r1w_macro: no macro for shape %0d", SHAPE);
    end
  endcase

endmodule
