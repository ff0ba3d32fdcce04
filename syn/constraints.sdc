# =============================================================================
# syn/constraints.sdc : clock and port timing, both builds
# =============================================================================
# Times in ps, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
# Jitter counts against setup only. The hold margin covers skew that the
# extraction misses.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Every port is registered at the neighbour, which takes 20 % of the period at
# most and holds for 50 ps at least.
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -clock clk -max $port_delay_max $data_inputs
set_input_delay  -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]
