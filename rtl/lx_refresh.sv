// =============================================================================
// lx_refresh.sv : refresh debt, idle power-down and self-refresh
// =============================================================================

module lx_refresh
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lx_cfg_if.dst     cfg,
    lx_seq_if.refresh seq,
    lx_ref_if.refresh refr,

    output logic refresh_issued_o
);

endmodule
