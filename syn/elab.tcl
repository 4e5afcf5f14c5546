# =============================================================================
# elab.tcl : whole-design elaboration and structural checks
# =============================================================================
yosys -import

proc read_list {path} {
  set handle [open $path]
  set files [split [string trim [read $handle]] "\n"]
  close $handle
  return $files
}

read_slang --top lx_dmc {*}[read_list rtl/lx_dmc.f] {*}[read_list rtl/sim/lx_sim.f]
hierarchy -check -top lx_dmc
proc
flatten
opt_clean

# Undriven, multiply driven nets and combinational loops stop the run
check -assert

# No latch anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_*

stat -top lx_dmc
