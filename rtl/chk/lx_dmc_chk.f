rtl/chk/lx_chk_arm.sv
rtl/chk/lx_axi_port_chk.sv
rtl/chk/lx_sched_chk.sv
rtl/chk/lx_sched_wait_chk.sv
rtl/chk/lx_bank_chk.sv
rtl/chk/lx_phyif_chk.sv
rtl/chk/lx_refresh_chk.sv
rtl/chk/lx_optab_chk.sv
rtl/chk/lx_fsc_chk.sv
rtl/chk/lx_axi_port_cov.sv
rtl/chk/lx_sched_cov.sv
rtl/chk/lx_refresh_cov.sv
rtl/chk/lx_fsc_cov.sv
