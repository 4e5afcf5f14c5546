# =============================================================================
# lx_dmc.sdc : 400 MHz controller clock, ASAP7 units in ps
# =============================================================================
set clock_period 2500
set port_max     [expr 0.3 * $clock_period]
set launch_min   20
set output_min   0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  25  [get_clocks clk]

# Port budgets
# The same budgets serve the top and every laid-out unit, so a path between
# two units gets 40 % of the period for the wire between them. Every input
# is driven by a flop on the same clock tree, so input delays are taken from
# the clock at one of this block's own register clock pins, which carries
# the tree's insertion delay at each corner. The minimum of 20 ps is below
# the clock-to-output delay of the platform's fastest flop at the fast
# corner.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set launch_pin  [lindex [all_registers -clock_pins] 0]
set_input_delay  -clock clk -max $port_max   -reference_pin $launch_pin $data_inputs
set_input_delay  -clock clk -min $launch_min -reference_pin $launch_pin $data_inputs
set_output_delay -clock clk -max $port_max   [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Asynchronous handshake inputs
# These enter two-flop synchronizers and have no phase relation to clk, so
# they are false paths. Only the top and the sequencer unit have them.
set async_inputs [get_ports -quiet {dvfs_req_i dvfs_point_i* pmic_ack_i pmic_nack_i clkc_ack_i clkc_nack_i}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
