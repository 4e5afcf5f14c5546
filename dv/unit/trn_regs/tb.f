rtl/lx_pkg.sv
rtl/lx_trn_pkg.sv
rtl/lx_trn_cfg_if.sv
rtl/lx_trn_stat_if.sv
rtl/lx_trn_regs.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_trn_regs_chk.sv
dv/unit/trn_regs/tb_trn_regs.sv
