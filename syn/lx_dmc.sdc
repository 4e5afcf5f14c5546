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
# The same budgets serve the top and every laid-out unit, so each unit of a
# path that crosses two units can use 70 % of the period. Every input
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
# These enter two-flop synchronizers and have no phase relation to clk. The
# single-bit answers of the PMIC and the clock controller are false paths.
# The DVFS point is taken a cycle after its synchronized request, so each bit
# of the request and the point must reach its synchronizer within one period
# of the others. Their delay from the port is bounded to half a period,
# without clock latency, and hold is not checked. Only the top and the
# sequencer unit have these ports.
set async_max     [expr 0.5 * $clock_period]
set dvfs_inputs   [get_ports -quiet {dvfs_req_i dvfs_point_i*}]
set answer_inputs [get_ports -quiet {pmic_ack_i pmic_nack_i clkc_ack_i clkc_nack_i}]
if {[llength $dvfs_inputs] > 0} {
  set_input_delay -clock clk 0 $dvfs_inputs
  set_max_delay -ignore_clock_latency $async_max -from $dvfs_inputs
  set_false_path -hold -from $dvfs_inputs
}
if {[llength $answer_inputs] > 0} {
  set_false_path -from $answer_inputs
}
