rtl/lx_pkg.sv
rtl/lx_cfg_if.sv
rtl/lx_seq_if.sv
rtl/lx_chunk_if.sv
rtl/lx_wbuf_if.sv
rtl/lx_rret_if.sv
rtl/lx_ram_1r1w.sv
rtl/lx_axi_port_fifo.sv
rtl/lx_axi_port_map.sv
rtl/lx_axi_port_burst.sv
rtl/lx_axi_port_wr.sv
rtl/lx_axi_port_wchunk.sv
rtl/lx_axi_port_rsplit.sv
rtl/lx_axi_port_rob.sv
rtl/lx_axi_port.sv
rtl/chk/lx_chk_arm.sv
rtl/chk/lx_axi_port_chk.sv
dv/unit/axi_port/tb_axi_port.sv
