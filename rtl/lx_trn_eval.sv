// =============================================================================
// lx_trn_eval.sv : per-lane compare, passing runs and tracking step
// =============================================================================

module lx_trn_eval
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_trn_cfg_if.dst   cfg,
    lx_trn_cmp_if.eval  cmp,
    lx_trn_eval_if.eval eval
);

  // Body written by the unit's designer

endmodule
