rtl/lx_pkg.sv
rtl/lx_trn_pkg.sv
rtl/lx_trn_cfg_if.sv
rtl/lx_trn_stat_if.sv
rtl/lx_trn_op_if.sv
rtl/lx_trn_eval_if.sv
rtl/lx_trn_seq_drift.sv
rtl/lx_trn_seq_sweep.sv
rtl/lx_trn_seq_pass.sv
rtl/lx_trn_seq.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_trn_seq_chk.sv
dv/unit/trn_seq/tb_trn_seq.sv
