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
// The offset image size is used by the testbenches only.
lint_off -rule UNUSEDPARAM -file "*rtl/sk_pkg.sv" -match "*'OFS_ENTRIES'*"
// The whole-job bounds show that the fixed trace count fields (TRACE_UNSAT_W,
// TRACE_FLIPS_W) cannot overflow. The counters themselves count per side.
lint_off -rule UNUSEDPARAM -file "*rtl/sk_pkg.sv" -match "*'JOB_UNSAT_MAX'*"
lint_off -rule UNUSEDPARAM -file "*rtl/sk_pkg.sv" -match "*'JOB_FLIPS_MAX'*"
// The schedule package holds every table of the generator, and some serve only
// the schedule check script, the decoder testbench and the C model.
lint_off -rule UNUSEDPARAM -file "*rtl/gen/sk_sched_pkg.sv"
// Record packers and checks take a whole job or raw word and read only the
// fields of their record (job in cpl_pack, raw in hdr_magic_ok).
lint_off -rule UNUSEDSIGNAL -file "*rtl/sk_pkg.sv" -match "*function variable are not used: 'job'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sk_pkg.sv" -match "*function variable are not used: 'raw'*"

// ---------------------------------------------------------------------------
// Interfaces
// ---------------------------------------------------------------------------
// Hard decisions carry the decoder's COL_W column number, but only information
// columns (below KB_MAX) are written, so the output stage's buffer address
// leaves the top bit unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sk_hd_if.sv" -match "*'col'[6]*"

// ---------------------------------------------------------------------------
// Checkers and observation points
// ---------------------------------------------------------------------------
// The completion record checker keeps a scoreboard of queues and counters
// that are updated in order within one clocked block.
lint_off -rule BLKSEQ -file "*rtl/front/sk_fe_cpl_writer_chk.sv"
// The APP-write observation points are read by the top-level testbench only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sk_ldpc_top.sv" -match "*'mon_app_wr_*"

// ---------------------------------------------------------------------------
// RAM wrapper
// ---------------------------------------------------------------------------
// An unused row of a wide tiled RAM reads a zero fill as wide as the RAM
// (13,056 bits for the C2V store of the product build), which is no
// replication of a pattern.
lint_off -rule WIDTHCONCAT -file "*rtl/ram/sk_ram_1p.sv"
