// =============================================================================
// lx_bank.sv : bank machines and phase-slot arbiter
// =============================================================================

module lx_bank
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lx_cfg_if.dst   cfg,
    lx_seq_if.bank  seq,
    lx_cand_if.bank cand,
    lx_ref_if.bank  refr,
    lx_cmd_if.bank  cmd
);

endmodule
