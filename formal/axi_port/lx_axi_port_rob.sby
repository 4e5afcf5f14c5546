[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
timeout 900

[engines]
smtbmc boolector

[script]
read_slang --top lx_axi_port_rob_formal lx_pkg.sv lx_rret_if.sv lx_ram_1r1w.sv lx_axi_port_fifo.sv lx_axi_port_rob.sv lx_axi_port_rob_formal.sv
prep -top lx_axi_port_rob_formal

[files]
../../rtl/lx_pkg.sv
../../rtl/lx_rret_if.sv
../../rtl/lx_ram_1r1w.sv
../../rtl/lx_axi_port_fifo.sv
../../rtl/lx_axi_port_rob.sv
lx_axi_port_rob_formal.sv
