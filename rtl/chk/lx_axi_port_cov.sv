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

  // One point per port, so the instances of the three ports fill their own
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    c_wbuf_full :
    cover property (@(posedge clk) disable iff (!rst_n) PORT == p && wbuf_full);

    c_rob_full :
    cover property (@(posedge clk) disable iff (!rst_n) PORT == p && !rob_free);
  end

endmodule

bind lx_axi_port lx_axi_port_cov #(
    .PORT(PORT)
) u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .wbuf_full(chunk.wbuf_full),
    .rob_free (rob_alloc_ready)
);
