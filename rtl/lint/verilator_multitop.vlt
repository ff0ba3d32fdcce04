// =============================================================================
// rtl/lint/verilator_multitop.vlt : waiver while no top level exists
// =============================================================================
`verilator_config

// Without a top level every unit is linted as a top of its own.
lint_off -rule MULTITOP

// A unit linted as a top leaves the far side of its interfaces open, so their
// signals read as undriven or unused.
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
