// =============================================================================
// sk_cnu_lane.sv : one lane of the offset min-sum check-node update
// =============================================================================
module sk_cnu_lane
  import sk_pkg::*;
(
    input logic clk,

    // read stage (cycle r)
    input  app_t                    rd_app,
    input  c2v_word_t               rd_c2v_word,
    input  logic      [  IDX_W-1:0] rd_pos,
    input  logic      [DEG_MAX-1:0] rd_sel,
    input  ofs_t                    rd_ofs_old,
    input  logic                    rd_first_iter,
    output v2c_t                    v2c,
    output logic                    app_sign,

    // minimum update (cycle r + 1)
    input  logic                    upd_valid,
    input  logic                    upd_first,
    input  logic                    upd_last,
    input  logic      [  IDX_W-1:0] upd_pos,
    input  logic      [DEG_MAX-1:0] upd_sel,
    output c2v_word_t               row_word,

    // new C2V (cycle w - 3)
    input logic [  IDX_W-1:0] wr_pos,
    input logic [DEG_MAX-1:0] wr_sel,
    input ofs_t               wr_ofs,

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
  // Old C2V rebuild and V2C
  // ---------------------------------------------------------------------------
  mag_t old_min;
  mag_t old_mag;
  logic old_sign;
  c2v_t old_c2v;
  v2c_t v2c_next;

  always_comb begin
    old_min  = (rd_pos == rd_c2v_word.index) ? rd_c2v_word.min2 : rd_c2v_word.min1;
    old_mag  = (old_min > MAG_W'(rd_ofs_old)) ? old_min - MAG_W'(rd_ofs_old) : '0;
    old_sign = ^(rd_c2v_word.signs & ~rd_sel);
    if (rd_first_iter) begin
      old_c2v = '0;
    end else if (old_sign) begin
      old_c2v = -c2v_t'({1'b0, old_mag});
    end else begin
      old_c2v = c2v_t'({1'b0, old_mag});
    end
    v2c_next = V2C_W'(rd_app) - V2C_W'(old_c2v);
  end

  always_ff @(posedge clk) begin
    v2c      <= v2c_next;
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
  mag_t new_min;
  mag_t new_mag;
  logic new_sign;
  c2v_t new_c2v;

  always_comb begin
    new_min  = (wr_pos == row_word.index) ? row_word.min2 : row_word.min1;
    new_mag  = (new_min > MAG_W'(wr_ofs)) ? new_min - MAG_W'(wr_ofs) : '0;
    new_sign = row_parity ^ (|(row_word.signs & wr_sel));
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
