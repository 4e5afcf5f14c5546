rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_cmd_if.sv
rtl/lx_wbuf_if.sv
rtl/lx_rret_if.sv
rtl/lx_dly_if.sv
rtl/lx_phyif_wr.sv
rtl/lx_phyif_rd.sv
rtl/lx_phyif.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_phyif_chk.sv
dv/unit/phyif/tb_phyif.sv
