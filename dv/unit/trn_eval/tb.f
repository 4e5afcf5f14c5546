rtl/lx_pkg.sv
rtl/lx_trn_pkg.sv
rtl/lx_trn_cfg_if.sv
rtl/lx_trn_cmp_if.sv
rtl/lx_trn_eval_if.sv
rtl/lx_trn_eval.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_trn_eval_chk.sv
dv/unit/trn_eval/tb_trn_eval.sv
