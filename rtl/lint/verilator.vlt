// =============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// ---------------------------------------------------------------------------
// Build configuration
// ---------------------------------------------------------------------------
// Both configuration files declare sk_cfg_pkg, and a file list takes exactly one.
lint_off -rule DECLFILENAME -file "*rtl/cfg/sk_cfg_*.sv"

// ---------------------------------------------------------------------------
// Shared packages
// ---------------------------------------------------------------------------
// Package constants serve many units, and a lint top rarely uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/sk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ram/sk_ram_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/gen/*.sv"
// Record decoders take the whole raw word and read only the fields they return.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sk_pkg.sv" -match "*Bits of function variable are not used*"
