# =============================================================================
# elab.tcl : whole-design elaboration and structural checks
# =============================================================================

proc read_list {path} {
  set handle [open $path]
  set files [split [string trim [read $handle]] "\n"]
  close $handle
  return $files
}

yosys read_slang --top lx_dmc {*}[read_list rtl/lx_dmc.f] {*}[read_list rtl/sim/lx_sim.f]
yosys hierarchy -check -top lx_dmc
yosys proc
yosys flatten
yosys opt_clean

# Undriven, multiply driven nets and combinational loops stop the run
yosys check -assert

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*

yosys stat -top lx_dmc
