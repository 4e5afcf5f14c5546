rtl/lx_pkg.sv
rtl/lx_trn_pkg.sv
rtl/lx_trn_op_pkg.sv
rtl/lx_trn_cfg_if.sv
rtl/lx_trn_op_if.sv
rtl/lx_trn_cmp_if.sv
rtl/lx_trn_phy_if.sv
rtl/lx_trn_op_gap.sv
rtl/lx_trn_op_wr.sv
rtl/lx_trn_op_rd.sv
rtl/lx_trn_op.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_trn_op_chk.sv
dv/unit/trn_op/trn_op_tb_pkg.sv
dv/unit/trn_op/trn_op_phy.sv
dv/unit/trn_op/tb_trn_op.sv
