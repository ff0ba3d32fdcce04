// =============================================================================
// sk_hd_if.sv : hard-decision buffer writes from the decoder
// =============================================================================
interface sk_hd_if (
    input logic clk,
    input logic rst_n
);
  import sk_pkg::*;

  // buffer reservation for a decode start
  logic   [      1:0] free;
  logic               claim;
  logic               claim_buf;

  // un-rotated hard decisions of one information column, written per side
  sides_t             valid;
  logic               buf_sel;
  logic   [COL_W-1:0] col;
  logic   [LANES-1:0] bits;

  modport decoder(input free, output claim, claim_buf, output valid, buf_sel, col, bits);

  modport output_stage(output free, input claim, claim_buf, input valid, buf_sel, col, bits);

  modport mon(input free, claim, claim_buf, valid, buf_sel, col, bits);

endinterface
