// =============================================================================
// lx_fsc.sv : initialization and frequency change sequencer
// =============================================================================

module lx_fsc
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lx_cfg_if.dst cfg,
    lx_seq_if.fsc seq,

    input logic [1:0] role_i,

    input  logic               dvfs_req_i,
    input  logic [POINT_W-1:0] dvfs_point_i,
    output logic               dvfs_ack_o,
    output logic [        5:0] dvfs_status_o,
    output logic               pmic_req_o,
    output logic [        7:0] pmic_vsel_o,
    input  logic               pmic_ack_i,
    input  logic               pmic_nack_i,
    output logic               clkc_req_o,
    output logic [        7:0] clkc_sel_o,
    input  logic               clkc_ack_i,
    input  logic               clkc_nack_i,
    output logic               peer_req_o,
    output logic [POINT_W-1:0] peer_point_o,
    output logic               peer_tag_o,
    output logic [        1:0] peer_cmd_o,
    output logic               peer_park_o,
    output logic               peer_done_o,
    input  logic               peer_req_i,
    input  logic [POINT_W-1:0] peer_point_i,
    input  logic               peer_tag_i,
    input  logic [        1:0] peer_cmd_i,
    input  logic               peer_park_i,
    input  logic               peer_done_i,

    output logic    dram_reset_n_o,
    output lx_evt_t evt_o
);

endmodule
