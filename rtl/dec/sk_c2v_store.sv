// =============================================================================
// sk_c2v_store.sv : compressed C2V rows on one port
// =============================================================================
module sk_c2v_store
  import sk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  rd_en,
    input  logic      [ROW_W-1:0] rd_row,
    output c2v_word_t [LANES-1:0] rd_word,
    input  logic                  wr_en,
    input  logic      [ROW_W-1:0] wr_row,
    input  c2v_word_t [LANES-1:0] wr_word
);

  localparam int WORD_W = LANES * C2V_WORD_W;

  // ---------------------------------------------------------------------------
  // Write buffer
  // ---------------------------------------------------------------------------
  // A write that meets a read waits here and goes to the RAM in the next cycle
  // without a read. A read of the buffered row is served from the buffer. A
  // write must never arrive while the buffer is full, so the buffer word stays
  // unchanged until the next read and the read data holds like the RAM's.
  logic                  buffer_valid;
  logic      [ROW_W-1:0] buffer_row;
  c2v_word_t [LANES-1:0] buffer_word;
  logic                  buffer_drain;
  logic                  buffer_fill;

  assign buffer_drain = buffer_valid && !rd_en;
  assign buffer_fill  = wr_en && rd_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_valid <= 1'b0;
    end else if (buffer_fill) begin
      buffer_valid <= 1'b1;
    end else if (buffer_drain) begin
      buffer_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_fill) begin
      buffer_row  <= wr_row;
      buffer_word <= wr_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Port
  // ---------------------------------------------------------------------------
  logic              ram_en;
  logic              ram_we;
  logic [ ROW_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  always_comb begin
    ram_en    = rd_en || buffer_valid || wr_en;
    ram_we    = !rd_en;
    ram_addr  = rd_row;
    ram_wdata = wr_word;
    if (!rd_en) begin
      if (buffer_valid) begin
        ram_addr  = buffer_row;
        ram_wdata = buffer_word;
      end else begin
        ram_addr = wr_row;
      end
    end
  end

  sk_ram_1p #(
      .DEPTH(NROW_MAX),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic read_hit;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_hit <= buffer_valid && buffer_row == rd_row;
    end
  end

  assign rd_word = read_hit ? buffer_word : ram_rdata;

endmodule
