+incdir+dv/tb
+incdir+dv/tests
dv/tb/lx_tb_pkg.sv
dv/tb/lx_axi_if.sv
dv/tb/lx_apb_if.sv
dv/tb/lx_change_refresh_mon.sv
dv/tb/tb_dmc.sv
dv/tb/lx_cov.sv
