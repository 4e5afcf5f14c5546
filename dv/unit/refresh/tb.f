rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_ref_if.sv
rtl/lx_refresh.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_refresh_chk.sv
dv/unit/refresh/tb_refresh.sv
