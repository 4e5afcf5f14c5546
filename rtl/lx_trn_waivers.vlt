`verilator_config
// Lint waivers of the training engine, one line each with its reason

// The packages also hold the register map and constants that the testbench
// and the register header use, so some stay unused in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/lx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lx_trn_pkg.sv"

// The joined units leave op.mrw undriven (the sequencer does not yet choose
// the MRW kind) and op.cbt and eval.code_pass unread. These two lines go once
// the sequencer drives and reads them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_*_if.sv"
