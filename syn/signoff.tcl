# =============================================================================
# syn/signoff.tcl : routed nets, route DRC and slack at both corners
# =============================================================================
# Runs on the flow's final database with the flow's variables set, writes the
# netlist for the equivalence check and prints one "signoff:" line per figure.
# Exits 1 when a net is open, the router left a DRC violation, a corner has
# negative slack or a combinational path between ports is outside the allowed
# set.

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] port_paths.tcl]
load_design 6_final.odb 6_final.sdc

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  read_spef -corner $corner $::env(RESULTS_DIR)/6_final.spef
}

# -----------------------------------------------------------------------------
# Netlist for the equivalence check
# -----------------------------------------------------------------------------
# Fill and tap cells carry no logic, so they are left out.
write_verilog -remove_cells [concat $::env(FILL_CELLS) $::env(TAP_CELL_NAME)] \
  $::env(RESULTS_DIR)/6_final_logic.v

set failures 0

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins must carry routing.
set block [ord::get_db_block]
set signal_nets 0
set open_nets {}
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    lappend open_nets [$net getName]
  }
}
puts "signoff: nets $signal_nets routed [expr {$signal_nets - [llength $open_nets]}] open [llength $open_nets]"
foreach name [lrange $open_nets 0 9] {
  puts "signoff: open net $name"
}
if { [llength $open_nets] > 0 } {
  incr failures
}

# -----------------------------------------------------------------------------
# Route DRC
# -----------------------------------------------------------------------------
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
file delete -force $drc_file
drt::check_drc -output_file $drc_file
set violations 0
if { [file exists $drc_file] } {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if { [string match -nocase "*violation type*" $line] } {
      incr violations
    }
  }
  close $handle
}
puts "signoff: drc violations $violations"
if { $violations > 0 } {
  incr failures
}

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------
# Both checks at both corners. Units are those of the libraries (ps).
foreach corner $::env(CORNERS) {
  foreach {check mode} {setup max hold min} {
    set slack [worst_slack -$mode -corner $corner]
    set total [total_negative_slack -$mode -corner $corner]
    puts [format "signoff: %s %s worst slack %.1f tns %.1f" $corner $check $slack $total]
    if { $slack < 0 } {
      incr failures
    }

    # worst path, named by its start and end
    set path [lindex [find_timing_paths -path_delay $mode -corner $corner -group_path_count 1] 0]
    if { $path ne "" } {
      puts [format "signoff: %s %s worst path %s to %s" $corner $check \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}

# -----------------------------------------------------------------------------
# Input-to-output paths
# -----------------------------------------------------------------------------
if { [port_paths_check signoff] > 0 } {
  incr failures
}

if { $failures > 0 } {
  puts "signoff: failed"
  exit 1
}
puts "signoff: passed"
