// =============================================================================
// sk_ram_pkg.sv : platform RAM macro shapes and selection
// =============================================================================
package sk_ram_pkg;

  // ---------------------------------------------------------------------------
  // Flop threshold
  // ---------------------------------------------------------------------------
  localparam int FLOP_BITS_MAX = 4096;

  // Each macro instance is charged this many bits on top of its array, so a
  // tiling with fewer, larger macros wins over one of equal bit count.
  localparam int MACRO_OVERHEAD_BITS = 2048;

  // ---------------------------------------------------------------------------
  // One-port macros
  // ---------------------------------------------------------------------------
  localparam int SHAPES_1P = 15;

  localparam int SHAPE_1P_DEPTH[SHAPES_1P] = '{
      64,  // fakeram7_64x21
      64,  // fakeram7_64x25
      64,  // fakeram7_64x28
      64,  // fakeram7_64x256
      128,  // fakeram7_128x64
      256,  // fakeram7_256x32
      256,  // fakeram7_256x34
      256,  // fakeram7_256x256
      2048,  // fakeram7_2048x39
      32,  // fakeram_32x46
      64,  // fakeram_64x20
      64,  // fakeram_64x22
      256,  // fakeram_256x64
      256,  // fakeram_256x128
      512  // fakeram_512x8
  };

  localparam int SHAPE_1P_WIDTH[SHAPES_1P] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8
  };

  // ---------------------------------------------------------------------------
  // One-read one-write macros
  // ---------------------------------------------------------------------------
  localparam int SHAPES_1R1W = 3;

  localparam int SHAPE_1R1W_DEPTH[SHAPES_1R1W] = '{
      32,  // fakeregfile_32x46
      64,  // fakeregfile_64x64
      128  // fakeregfile_128x64
  };

  localparam int SHAPE_1R1W_WIDTH[SHAPES_1R1W] = '{46, 64, 64};

  // The router left DRC faults at the pins of every fakeregfile_128x64 it
  // placed, so tiling picks only the shapes before it.
  localparam int SHAPES_1R1W_PICKED = 2;

  // ---------------------------------------------------------------------------
  // Tiling cost
  // ---------------------------------------------------------------------------
  function automatic int tiles(input int size, input int tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int tiling_cost(input int depth, input int width, input int shape_depth,
                                     input int shape_width);
    return tiles(depth, shape_depth) * tiles(width, shape_width) *
        (shape_depth * shape_width + MACRO_OVERHEAD_BITS);
  endfunction

  // ---------------------------------------------------------------------------
  // Shape selection
  // ---------------------------------------------------------------------------
  function automatic int pick_shape_1p(input int depth, input int width);
    int best;
    int best_cost;
    int cost;
    best      = 0;
    best_cost = tiling_cost(depth, width, SHAPE_1P_DEPTH[0], SHAPE_1P_WIDTH[0]);
    for (int shape = 1; shape < SHAPES_1P; shape++) begin
      cost = tiling_cost(depth, width, SHAPE_1P_DEPTH[shape], SHAPE_1P_WIDTH[shape]);
      if (cost < best_cost) begin
        best      = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int pick_shape_1r1w(input int depth, input int width);
    int best;
    int best_cost;
    int cost;
    best      = 0;
    best_cost = tiling_cost(depth, width, SHAPE_1R1W_DEPTH[0], SHAPE_1R1W_WIDTH[0]);
    for (int shape = 1; shape < SHAPES_1R1W_PICKED; shape++) begin
      cost = tiling_cost(depth, width, SHAPE_1R1W_DEPTH[shape], SHAPE_1R1W_WIDTH[shape]);
      if (cost < best_cost) begin
        best      = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
