// =============================================================================
// sk_app_load_if.sv : channel column writes into the free APP bank
// =============================================================================
interface sk_app_load_if (
    input logic clk,
    input logic rst_n
);
  import sk_pkg::*;

  // bank ownership: the loader claims a free bank before its first column
  logic [      1:0] free;
  logic             claim;
  logic             claim_bank;

  // one column a cycle, never back-pressured
  logic             valid;
  logic             bank;
  logic [COL_W-1:0] col;
  app_t [LANES-1:0] data;

  modport loader(input free, output claim, claim_bank, output valid, bank, col, data);

  modport banks(output free, input claim, claim_bank, input valid, bank, col, data);

  modport mon(input free, claim, claim_bank, valid, bank, col, data);

endinterface
