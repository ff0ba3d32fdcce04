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

// ---------------------------------------------------------------------------
// Checkers and observation points
// ---------------------------------------------------------------------------
// Checker models keep testbench-style scoreboards (queues, counters) that are
// updated in order within one clocked block.
lint_off -rule BLKSEQ -file "*rtl/*/sk_*_chk.sv"
// The APP-write observation points are read by the top-level testbench only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sk_ldpc_top.sv" -match "*mon_*"

// ---------------------------------------------------------------------------
// RAM wrapper
// ---------------------------------------------------------------------------
// An unused row of a wide tiled RAM reads a zero fill as wide as the RAM
// (13,056 bits for the C2V store), which is no replication of a pattern.
lint_off -rule WIDTHCONCAT -file "*rtl/ram/sk_ram_1p.sv"
