// =============================================================================
// lx_trn_seq.sv : training runs, tracking and windows
// =============================================================================

module lx_trn_seq
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    // Window handshake and table writes
    output logic                 trn_req_o,
    input  logic                 trn_grant_i,
    input  logic                 trn_revoke_i,
    output logic                 trn_tab_valid_o,
    input  logic                 trn_tab_ready_i,
    output logic [DLY_IDX_W-1:0] trn_tab_idx_o,
    output logic [   CODE_W-1:0] trn_tab_code_o,

    // Controller state
    input logic [POINT_W-1:0] trn_point_i,
    input logic               trn_change_i,
    input logic [   MR_W-1:0] trn_desc_addr_i,
    input logic [   MR_W-1:0] trn_desc_value_i,

    lx_trn_cfg_if.dst  cfg,
    lx_trn_stat_if.seq stat,
    lx_trn_op_if.seq   op,
    lx_trn_eval_if.seq eval
);

  // Body written by the unit's designer

endmodule
