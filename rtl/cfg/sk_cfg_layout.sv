// =============================================================================
// sk_cfg_layout.sv : reduced layout build configuration
// =============================================================================
package sk_cfg_pkg;

  localparam int CFG_LANES = 32;
  localparam int CFG_ZC_MAX = 32;
  localparam int CFG_E_MAX = 4096;

endpackage
