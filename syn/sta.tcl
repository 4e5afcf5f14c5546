# =============================================================================
# sta.tcl : both-corner timing of the synthesized netlist
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Buffering before timing
# The netlist leaves synthesis unbuffered, so high-fanout nets (rst_n among
# them) are buffered and gates resized first, without placement or wire
# parasitics.
set_dont_use $::env(DONT_USE_CELLS)
repair_design
repair_timing -setup -skip_pin_swap

# Worst paths
report_checks -path_delay max -corner WC -fields {fanout} -digits 1
report_checks -path_delay min -corner BC -digits 1

# Summary
set block [ord::get_db_block]
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts [format "setup %-8s %10.1f ps" WC [sta::worst_slack -max -corner WC]]
puts [format "hold  %-8s %10.1f ps" BC [sta::worst_slack -min -corner BC]]
puts [format "cells %-8s %10d" all [llength [$block getInsts]]]
puts [format "macros %-7s %10d" all $macros]
source $::env(LX_ROOT)/syn/async_report.tcl
