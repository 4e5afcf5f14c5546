// =============================================================================
// lx_axi_port_cov.sv : AXI port cover points
// =============================================================================

module lx_axi_port_cov
  import lx_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic wbuf_full,
    input logic rob_free
);

  // One point per port, named apart because Verilator merges the points of
  // identical generate blocks
  c_wbuf_full_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 0 && wbuf_full);

  c_rob_full_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 0 && !rob_free);

  c_wbuf_full_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 1 && wbuf_full);

  c_rob_full_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 1 && !rob_free);

  c_wbuf_full_port2 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 2 && wbuf_full);

  c_rob_full_port2 :
  cover property (@(posedge clk) disable iff (!rst_n) PORT == 2 && !rob_free);

endmodule

bind lx_axi_port lx_axi_port_cov #(
    .PORT(PORT)
) u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .wbuf_full(chunk.wbuf_full),
    .rob_free (rob_alloc_ready)
);
