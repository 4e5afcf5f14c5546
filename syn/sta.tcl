# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================
# The netlist leaves synthesis unbuffered, so the high-fanout nets are
# buffered and gates resized first, without placement or wire parasitics.
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_lef $::env(STA_TECH_LEF)
foreach lef $::env(STA_LEFS) {
  read_lef $lef
}
read_verilog $::env(STA_NETLIST)
link_design lx_dmc
read_sdc $::env(LX_ROOT)/syn/lx_dmc.sdc

source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design
repair_timing -setup -skip_pin_swap

report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_worst_slack -max
report_tns
report_design_area
