rtl/lx_pkg.sv
rtl/lx_trn_phy_if.sv
rtl/lx_trn_mux.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_trn_mux_chk.sv
dv/unit/trn_mux/tb_trn_mux.sv
