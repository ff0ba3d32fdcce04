# =============================================================================
# syn/synth_timing.tcl : slow-corner timing of a synthesized netlist
# =============================================================================
# Reads TECH_LEF, SC_LEF, ADDITIONAL_LEFS, the libraries in LIB_FILES, the
# netlist NETLIST of DESIGN_NAME and the SDC_FILE. High-fanout nets are
# buffered first, as layout will, with all cells unplaced, so the figures
# have ideal clocks and no wires. Hold is repaired only in layout, so its
# figure here is for information. Exits 1 on negative setup slack or on a
# combinational path between ports outside the allowed set.

read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
source $::env(PLATFORM_DIR)/setRC.tcl
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
set_dont_use $::env(DONT_USE_CELLS)

# -----------------------------------------------------------------------------
# Buffering
# -----------------------------------------------------------------------------
puts [format "timing: setup worst slack %.1f before buffering" [worst_slack -max]]
repair_design

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
set setup [worst_slack -max]
set hold  [worst_slack -min]
puts [format "timing: setup worst slack %.1f tns %.1f" $setup [total_negative_slack -max]]
puts [format "timing: hold worst slack %.1f tns %.1f (before hold repair)" $hold \
  [total_negative_slack -min]]
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max

# -----------------------------------------------------------------------------
# Input-to-output paths
# -----------------------------------------------------------------------------
# The allowed set holds the ports of the block's top level. A unit timed on
# its own has combinational paths between its ports by design, so the check
# is skipped there, and the log says so.
set port_failures 0
if { $::env(DESIGN_NAME) == "sk_ldpc_top" } {
  set port_failures [port_paths_check timing]
} else {
  puts "timing: input-to-output paths not checked, $::env(DESIGN_NAME) is not the top level"
}

set failures 0
if { $setup < 0 } {
  puts "timing: setup failed"
  incr failures
}
if { $port_failures > 0 } {
  puts "timing: input-to-output paths failed"
  incr failures
}
if { $failures > 0 } {
  exit 1
}
