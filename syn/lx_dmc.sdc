# =============================================================================
# lx_dmc.sdc : 400 MHz controller clock, ASAP7 units in ps
# =============================================================================
set clock_period 2500
set port_max     [expr 0.3 * $clock_period]
set input_min    100
set output_min   0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  25  [get_clocks clk]

# Port budgets
# The same budgets serve the top and every laid-out unit, so a path between
# two units gets 40 % of the period for the wire between them. Every input
# is driven by a flop on the same clock tree, so its minimum delay of 100 ps
# stands for that tree's insertion delay at the fast corner plus one
# clock-to-output delay. A launch at time zero would ask for hold delay that
# the real source never lacks.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max $port_max   $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $port_max   [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Asynchronous handshake inputs
# These enter two-flop synchronizers and have no phase relation to clk, so
# they are false paths. Only the top and the sequencer unit have them.
set async_inputs [get_ports -quiet {dvfs_req_i dvfs_point_i* pmic_ack_i pmic_nack_i clkc_ack_i clkc_nack_i}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
