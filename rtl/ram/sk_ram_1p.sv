// =============================================================================
// sk_ram_1p.sv : one-port RAM wrapper
// =============================================================================
module sk_ram_1p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
  import sk_ram_pkg::*;

  // Read data changes only on a read (en high, we low) and is held otherwise,
  // also across writes. Contents start unknown.
  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem      [    DEPTH];
    logic [WIDTH-1:0] read_view[2**ADDR_W];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    // Addresses past the last word read zero, so the read never passes the array.
    for (genvar word = 0; word < 2 ** ADDR_W; word++) begin : g_read_view
      if (word < DEPTH) begin : g_word
        assign read_view[word] = mem[word];
      end else begin : g_pad
        assign read_view[word] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= read_view[addr];
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Tiling
    // -------------------------------------------------------------------------
    localparam int SHAPE = pick_shape_1p(DEPTH, WIDTH);
    localparam int TILE_DEPTH = SHAPE_1P_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_1P_WIDTH[SHAPE];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = tiles(DEPTH, TILE_DEPTH);
    localparam int COLS = tiles(WIDTH, TILE_WIDTH);
    localparam int ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int MUX_ROWS = 2 ** ROW_W;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] read_row;
    logic [       ROWS-1:0] row_en;
    logic [  PAD_WIDTH-1:0] wdata_padded;
    logic [  PAD_WIDTH-1:0] row_rdata    [MUX_ROWS];

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    if (ROWS > 1) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row       = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row       = '0;
    end

    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        row_en[r] = en && (row == ROW_W'(r));
      end
    end

    assign wdata_padded = PAD_WIDTH'(wdata);

    // -------------------------------------------------------------------------
    // Macro array
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        sk_ram_1p_macro #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk  (clk),
            .en   (row_en[r]),
            .we   (we),
            .addr (tile_addr),
            .wdata(wdata_padded[c*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // -------------------------------------------------------------------------
    // Read row select
    // -------------------------------------------------------------------------
    // Rows past the last macro row read zero, so the mux never selects past the array.
    for (genvar r = ROWS; r < MUX_ROWS; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

  end

endmodule
