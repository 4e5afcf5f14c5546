`verilator_config
// Lint waivers, one line each with its reason

// The package also holds the register map and constants that the testbench
// and the register header check use, so some stay unused in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/lx_pkg.sv"
