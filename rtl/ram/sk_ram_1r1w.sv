// =============================================================================
// sk_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================
module sk_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);
  import sk_ram_pkg::*;

  // A read of the address written on the same edge returns the old word. Read
  // data changes only on a read. Contents start unknown.
  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem      [    DEPTH];
    logic [WIDTH-1:0] read_view[2**ADDR_W];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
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
      if (re) begin
        rdata <= read_view[raddr];
      end
    end

  end else begin : g_macros

    // -------------------------------------------------------------------------
    // Tiling
    // -------------------------------------------------------------------------
    localparam int SHAPE = pick_shape_1r1w(DEPTH, WIDTH);
    localparam int TILE_DEPTH = SHAPE_1R1W_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_1R1W_WIDTH[SHAPE];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int ROWS = tiles(DEPTH, TILE_DEPTH);
    localparam int COLS = tiles(WIDTH, TILE_WIDTH);
    localparam int ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int MUX_ROWS = 2 ** ROW_W;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [      ROW_W-1:0] read_row_next;
    logic [      ROW_W-1:0] write_row;
    logic [      ROW_W-1:0] read_row;
    logic [       ROWS-1:0] row_re;
    logic [       ROWS-1:0] row_we;
    logic [  PAD_WIDTH-1:0] wdata_padded;
    logic [  PAD_WIDTH-1:0] row_rdata     [MUX_ROWS];

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    if (ROWS > 1) begin : g_rows
      assign tile_raddr    = raddr[TILE_ADDR_W-1:0];
      assign tile_waddr    = waddr[TILE_ADDR_W-1:0];
      assign read_row_next = raddr[ADDR_W-1:TILE_ADDR_W];
      assign write_row     = waddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign tile_raddr    = TILE_ADDR_W'(raddr);
      assign tile_waddr    = TILE_ADDR_W'(waddr);
      assign read_row_next = '0;
      assign write_row     = '0;
    end

    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        row_re[r] = re && (read_row_next == ROW_W'(r));
        row_we[r] = we && (write_row == ROW_W'(r));
      end
    end

    assign wdata_padded = PAD_WIDTH'(wdata);

    // -------------------------------------------------------------------------
    // Macro array
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        sk_ram_1r1w_macro #(
            .SHAPE(SHAPE)
        ) u_tile (
            .clk  (clk),
            .re   (row_re[r]),
            .raddr(tile_raddr),
            .rdata(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .we   (row_we[r]),
            .waddr(tile_waddr),
            .wdata(wdata_padded[c*TILE_WIDTH+:TILE_WIDTH])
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
      if (re) begin
        read_row <= read_row_next;
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];

  end

endmodule
