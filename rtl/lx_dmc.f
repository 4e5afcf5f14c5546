rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_chunk_if.sv
rtl/lx_cand_if.sv
rtl/lx_cmd_if.sv
rtl/lx_wbuf_if.sv
rtl/lx_rret_if.sv
rtl/lx_ref_if.sv
rtl/lx_dly_if.sv
rtl/lx_axi_port.sv
rtl/lx_sched.sv
rtl/lx_bank.sv
rtl/lx_phyif.sv
rtl/lx_refresh.sv
rtl/lx_optab.sv
rtl/lx_fsc.sv
rtl/lx_dmc.sv
