// =============================================================================
// lx_trn_op.sv : engine command streams and their data
// =============================================================================

module lx_trn_op
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    input logic grant_i,

    lx_trn_cfg_if.dst cfg,
    lx_trn_op_if.op   op,
    lx_trn_cmp_if.op  cmp,
    lx_trn_phy_if.op  phy
);

  // Body written by the unit's designer

endmodule
