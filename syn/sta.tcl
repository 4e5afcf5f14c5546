# =============================================================================
# sta.tcl : slow-corner timing of the synthesized netlist
# =============================================================================
foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design lx_dmc
read_sdc $::env(LX_ROOT)/syn/lx_dmc.sdc

report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -fields {fanout} -digits 1
report_worst_slack -max
report_tns
