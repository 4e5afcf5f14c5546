`verilator_config
// Lint waivers of the training engine, one line each with its reason

// The packages also hold the register map and constants that the testbench
// and the register header use, so some stay unused in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/lx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lx_trn_pkg.sv"

// Unit shells hold only their ports until the unit's body is written, so their
// inputs are unread and their outputs undriven. Each line goes with its body.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_mux.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_mux.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_seq.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_seq.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_eval.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_eval.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_regs.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_regs.sv"

// With the shells empty, no interface signal is driven or read. These lines go
// once every unit that uses the interface has its body.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lx_trn_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/lx_trn_*_if.sv"
