# =============================================================================
# lx_dmc.sdc : 400 MHz controller clock, ASAP7 units in ps
# =============================================================================
current_design lx_dmc

set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 100 [get_clocks clk]

# Port budgets
# Inputs and outputs get 30 % of the period outside the block, and a
# minimum delay of 0 so that hold is checked at every port. rst_n is timed
# like any other input, since it only enters one flop at the top.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay  -clock clk -max [expr 0.3 * $clock_period] $inputs
set_input_delay  -clock clk -min 0 $inputs
set_output_delay -clock clk -max [expr 0.3 * $clock_period] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# Timing exceptions
# The DVFS, PMIC and clock-controller answers are asynchronous and enter
# two-flop synchronizers, so the path into the first stage is not timed.
set_false_path -from [get_ports {dvfs_req_i dvfs_point_i* pmic_ack_i pmic_nack_i clkc_ack_i clkc_nack_i}]
