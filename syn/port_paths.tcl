# =============================================================================
# syn/port_paths.tcl : combinational paths from input to output ports
# =============================================================================

# -----------------------------------------------------------------------------
# Allowed paths
# -----------------------------------------------------------------------------
# Pairs of input and output port patterns, matched against the port name
# without its bit index. The reset port closes every handshake output and irq
# in the first reset cycle, before the registered reset follows (Interface
# Specification, section 3.1). APB4 lets a subordinate form read data and the
# error response in the access cycle.
set port_paths_reset_inputs  {rst_n}
set port_paths_reset_outputs {apb_pready m_axi_*valid m_axi_*ready s_llr_tready m_hd_tvalid irq}
set port_paths_allowed [list \
  $port_paths_reset_inputs $port_paths_reset_outputs \
  {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb} {apb_prdata apb_pslverr}]

proc port_paths_base {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

proc port_paths_match {name patterns} {
  set base [port_paths_base $name]
  foreach pattern $patterns {
    if { [string match $pattern $base] } {
      return 1
    }
  }
  return 0
}

proc port_paths_is_allowed {start end} {
  foreach {inputs outputs} $::port_paths_allowed {
    if { [port_paths_match $start $inputs] && [port_paths_match $end $outputs] } {
      return 1
    }
  }
  return 0
}

# -----------------------------------------------------------------------------
# Check
# -----------------------------------------------------------------------------
# Searches each data input on its own, so every pair of ports that a path
# joins is found, however many paths an output has from other inputs. Prints
# the summary and each offending pair with PREFIX, and returns the number of
# failures. A search that fails, or that cannot see the reset gates above,
# fails the check, because it then proves nothing.
proc port_paths_check {prefix} {
  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]
  if { [llength $inputs] == 0 || [llength $outputs] == 0 } {
    puts "$prefix: input-to-output paths not searched, no ports found"
    return 1
  }

  # one path per pair of ports
  set pairs [dict create]
  foreach input $inputs {
    if { [catch {
      find_timing_paths -from $input -to $outputs -unconstrained -path_delay max \
        -group_path_count [llength $outputs] -endpoint_path_count 1
    } ends] } {
      puts "$prefix: input-to-output paths not searched, [lindex [split $ends \n] 0]"
      return 1
    }
    foreach end $ends {
      set start_name [get_full_name [get_property $end startpoint]]
      set end_name   [get_full_name [get_property $end endpoint]]
      dict set pairs [list $start_name $end_name] 1
    }
  }

  set inside  0
  set outside {}
  foreach pair [dict keys $pairs] {
    if { [port_paths_is_allowed {*}$pair] } {
      incr inside
    } else {
      lappend outside $pair
    }
  }
  puts "$prefix: input-to-output paths [llength $outside] outside the allowed set,\
    $inside inside"
  foreach pair [lsort -dictionary -index 0 [lsort -dictionary -index 1 $outside]] {
    puts "$prefix: input-to-output path [lindex $pair 0] to [lindex $pair 1]"
  }

  # reset gates that the search must see
  set missing {}
  foreach reset $::port_paths_reset_inputs {
    foreach output $outputs {
      set name [get_full_name $output]
      if { [port_paths_match $name $::port_paths_reset_outputs]
           && ![dict exists $pairs [list $reset $name]] } {
        lappend missing [list $reset $name]
      }
    }
  }
  foreach pair [lsort -dictionary -index 1 $missing] {
    puts "$prefix: input-to-output path [lindex $pair 0] to [lindex $pair 1] not found"
  }

  return [expr {[llength $outside] + [llength $missing]}]
}
