// =============================================================================
// sk_cnu_lane.sv : one lane of the weighted offset min-sum update
// =============================================================================
module sk_cnu_lane
  import sk_pkg::*;
(
    input logic clk,

    // old C2V rebuild (cycle r - 1)
    input c2v_word_t               pre_c2v_word,
    input logic      [  IDX_W-1:0] pre_pos,
    input logic      [DEG_MAX-1:0] pre_sel,
    input coef_t                   pre_coef_old,
    input logic                    pre_first_iter,

    // read stage (cycle r)
    input  app_t rd_app,
    output v2c_t v2c,
    output logic app_sign,

    // minimum update (cycle r + 1)
    input  logic                    upd_valid,
    input  logic                    upd_first,
    input  logic                    upd_last,
    input  logic      [  IDX_W-1:0] upd_pos,
    input  logic      [DEG_MAX-1:0] upd_sel,
    output c2v_word_t               row_word,

    // new C2V (cycle w - 3)
    input logic  [  IDX_W-1:0] wr_pos,
    input logic  [DEG_MAX-1:0] wr_sel,
    input coef_t               wr_coef,

    // add and saturate (cycle w - 2)
    input v2c_t sum_v2c,
    input logic sum_app_sign,

    // flags and output (cycle w - 1)
    input  logic out_valid,
    input  logic out_first,
    output logic flip,
    output logic parity_next,
    output app_t app_new
);

  localparam mag_t MAG_INIT = mag_t'(MAG_MAX);
  localparam int C2V_W = MAG_W + 1;

  typedef logic signed [C2V_W-1:0] c2v_t;
  typedef logic signed [NEW_APP_W-1:0] new_app_t;

  // ---------------------------------------------------------------------------
  // Weighted magnitude
  // ---------------------------------------------------------------------------
  // w m + 4 is at most 15 x 31 + 4 = 469, and 58 after the shift
  localparam int PRODUCT_W = WCODE_W + MAG_W;
  localparam int SCALED_W = PRODUCT_W - WEIGHT_FRAC;
  localparam int DIFF_W = SCALED_W + 1;
  localparam int ROUND_HALF = 1 << (WEIGHT_FRAC - 1);

  typedef logic signed [DIFF_W-1:0] diff_t;

  function automatic mag_t weigh(input mag_t minimum, input coef_t coef);
    logic  [  WCODE_W-1:0] weight;
    logic  [PRODUCT_W-1:0] product;
    logic  [ SCALED_W-1:0] scaled;
    diff_t                 difference;
    weight     = coef.wcode ^ WCODE_W'(WEIGHT_ONE);
    product    = PRODUCT_W'(weight) * PRODUCT_W'(minimum) + PRODUCT_W'(ROUND_HALF);
    scaled     = SCALED_W'(product >> WEIGHT_FRAC);
    difference = diff_t'({1'b0, scaled}) - diff_t'({1'b0, coef.ofs});
    if (difference < 0) begin
      return '0;
    end else if (difference > diff_t'(MAG_MAX)) begin
      return MAG_INIT;
    end
    return difference[MAG_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Old C2V rebuild
  // ---------------------------------------------------------------------------
  // The rebuild takes its own cycle ahead of the APP word and is registered,
  // so the V2C stage does only the subtract. That stage was the latest path
  // into the V2C register before the weights, and one multiply fits here.
  mag_t old_min;
  mag_t old_mag;
  logic old_sign;
  c2v_t old_c2v_next;
  c2v_t old_c2v;

  always_comb begin
    old_min  = (pre_pos == pre_c2v_word.index) ? pre_c2v_word.min2 : pre_c2v_word.min1;
    old_mag  = weigh(old_min, pre_coef_old);
    old_sign = ^(pre_c2v_word.signs & ~pre_sel);
    if (pre_first_iter) begin
      old_c2v_next = '0;
    end else if (old_sign) begin
      old_c2v_next = -c2v_t'({1'b0, old_mag});
    end else begin
      old_c2v_next = c2v_t'({1'b0, old_mag});
    end
  end

  always_ff @(posedge clk) begin
    old_c2v <= old_c2v_next;
  end

  // ---------------------------------------------------------------------------
  // V2C
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    v2c      <= V2C_W'(rd_app) - V2C_W'(old_c2v);
    app_sign <= rd_app[APP_W-1];
  end

  // ---------------------------------------------------------------------------
  // Minimum tracking
  // ---------------------------------------------------------------------------
  logic      [V2C_W-2:0] v2c_abs;
  mag_t                  v2c_mag;
  c2v_word_t             base;
  c2v_word_t             acc_next;
  c2v_word_t             acc;

  always_comb begin
    v2c_abs = v2c[V2C_W-1] ? (V2C_W - 1)'(-v2c) : v2c[V2C_W-2:0];
    v2c_mag = (v2c_abs > (V2C_W - 1)'(MAG_MAX)) ? MAG_INIT : v2c_abs[MAG_W-1:0];

    if (upd_first) begin
      base.min1  = MAG_INIT;
      base.min2  = MAG_INIT;
      base.index = '0;
      base.signs = '0;
    end else begin
      base = acc;
    end

    acc_next       = base;
    acc_next.signs = base.signs | (upd_sel & {DEG_MAX{v2c[V2C_W-1]}});
    if (v2c_mag < base.min1) begin
      acc_next.min1  = v2c_mag;
      acc_next.min2  = base.min1;
      acc_next.index = upd_pos;
    end else if (v2c_mag < base.min2) begin
      acc_next.min2 = v2c_mag;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_valid) begin
      acc <= acc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Finished row
  // ---------------------------------------------------------------------------
  logic row_parity;

  always_ff @(posedge clk) begin
    if (upd_valid && upd_last) begin
      row_word   <= acc_next;
      row_parity <= ^acc_next.signs;
    end
  end

  // ---------------------------------------------------------------------------
  // New C2V
  // ---------------------------------------------------------------------------
  // Both minima are weighted before the index compare picks one, so the
  // multiply runs beside the compare and not behind it.
  mag_t new_mag_min1;
  mag_t new_mag_min2;
  mag_t new_mag;
  logic new_sign;
  c2v_t new_c2v;

  always_comb begin
    new_mag_min1 = weigh(row_word.min1, wr_coef);
    new_mag_min2 = weigh(row_word.min2, wr_coef);
    new_mag      = (wr_pos == row_word.index) ? new_mag_min2 : new_mag_min1;
    new_sign     = row_parity ^ (|(row_word.signs & wr_sel));
  end

  always_ff @(posedge clk) begin
    new_c2v <= new_sign ? -c2v_t'({1'b0, new_mag}) : c2v_t'({1'b0, new_mag});
  end

  // ---------------------------------------------------------------------------
  // Add and saturate
  // ---------------------------------------------------------------------------
  // The sum is bounded by 158 + 31, so the 9-bit adder never wraps.
  new_app_t sum;
  app_t     sum_sat;
  app_t     app_sat;
  logic     read_sign;

  always_comb begin
    sum = NEW_APP_W'(sum_v2c) + NEW_APP_W'(new_c2v);
    if (sum > NEW_APP_W'(APP_MAX)) begin
      sum_sat = app_t'(APP_MAX);
    end else if (sum < -NEW_APP_W'(APP_MAX)) begin
      sum_sat = -app_t'(APP_MAX);
    end else begin
      sum_sat = sum[APP_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    app_sat   <= sum_sat;
    read_sign <= sum_app_sign;
  end

  // ---------------------------------------------------------------------------
  // Sign flags and output
  // ---------------------------------------------------------------------------
  logic parity;

  assign flip        = app_sat[APP_W-1] ^ read_sign;
  assign parity_next = (out_first ? 1'b0 : parity) ^ app_sat[APP_W-1];

  always_ff @(posedge clk) begin
    if (out_valid) begin
      parity <= parity_next;
    end
  end

  always_ff @(posedge clk) begin
    app_new <= app_sat;
  end

endmodule
