// =============================================================================
// sk_cfg_formal.sv : two-lane build configuration for proofs
// =============================================================================
package sk_cfg_pkg;

  localparam int CFG_LANES  = 2;
  localparam int CFG_ZC_MAX = 2;
  localparam int CFG_E_MAX  = 64;

endpackage
