${LX_ROOT}/rtl/lx_pkg.sv
${LX_ROOT}/rtl/lx_cfg_if.sv
${LX_ROOT}/rtl/lx_seq_if.sv
${LX_ROOT}/rtl/lx_chunk_if.sv
${LX_ROOT}/rtl/lx_cand_if.sv
${LX_ROOT}/rtl/lx_cmd_if.sv
${LX_ROOT}/rtl/lx_wbuf_if.sv
${LX_ROOT}/rtl/lx_rret_if.sv
${LX_ROOT}/rtl/lx_ref_if.sv
${LX_ROOT}/rtl/lx_dly_if.sv
${LX_ROOT}/rtl/lx_axi_port.sv
${LX_ROOT}/rtl/lx_sched.sv
${LX_ROOT}/rtl/lx_bank.sv
${LX_ROOT}/rtl/lx_phyif.sv
${LX_ROOT}/rtl/lx_refresh.sv
${LX_ROOT}/rtl/lx_optab.sv
${LX_ROOT}/rtl/lx_fsc.sv
${LX_ROOT}/rtl/lx_dmc.sv
