# =============================================================================
# syn/synth_timing.tcl : slow-corner timing of a synthesized netlist
# =============================================================================
# Reads the libraries in LIB_FILES, the netlist NETLIST of DESIGN_NAME and
# the SDC_FILE, with ideal clocks and no wires, and prints "timing:" lines.
# Hold is repaired only in layout, so its figure here is for information.
# Exits 1 on negative setup slack.

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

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

if { $setup < 0 } {
  puts "timing: setup failed"
  exit 1
}
