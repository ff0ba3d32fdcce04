// =============================================================================
// sk_cfg_product.sv : product build configuration
// =============================================================================
package sk_cfg_pkg;

  localparam int CFG_LANES = 384;
  localparam int CFG_ZC_MAX = 384;
  localparam int CFG_E_MAX = 32768;

endpackage
