rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_dly_if.sv
rtl/lx_optab_tab.sv
rtl/lx_optab_dly.sv
rtl/lx_optab_regs.sv
rtl/lx_optab.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_optab_chk.sv
dv/unit/regs/regs_dpi.c
dv/unit/regs/tb_regs.sv
