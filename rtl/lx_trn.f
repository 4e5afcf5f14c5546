rtl/lx_pkg.sv
rtl/lx_trn_pkg.sv
rtl/lx_trn_op_pkg.sv
rtl/lx_trn_cfg_if.sv
rtl/lx_trn_stat_if.sv
rtl/lx_trn_op_if.sv
rtl/lx_trn_cmp_if.sv
rtl/lx_trn_eval_if.sv
rtl/lx_trn_phy_if.sv
rtl/lx_trn_mux.sv
rtl/lx_trn_seq_drift.sv
rtl/lx_trn_seq_sweep.sv
rtl/lx_trn_seq_pass.sv
rtl/lx_trn_seq.sv
rtl/lx_trn_op_gap.sv
rtl/lx_trn_op_wr.sv
rtl/lx_trn_op_rd.sv
rtl/lx_trn_op.sv
rtl/lx_trn_eval.sv
rtl/lx_trn_regs.sv
rtl/lx_trn.sv
