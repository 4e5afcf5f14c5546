// =============================================================================
// lx_phyif.sv : PHY command, write and read data paths
// =============================================================================

module lx_phyif
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lx_cfg_if.dst    cfg,
    lx_seq_if.phyif  seq,
    lx_cmd_if.phyif  cmd,
    lx_wbuf_if.phyif wbuf0,
    lx_wbuf_if.phyif wbuf1,
    lx_wbuf_if.phyif wbuf2,
    lx_rret_if.phyif rret,
    lx_dly_if.phyif  dly,

    output logic [NUM_PHASES-1:0][             3:0] phy_cmd,
    output logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank,
    output logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr,
    output logic [NUM_PHASES-1:0]                   phy_cmd_bl32,
    output logic [NUM_PHASES-1:0]                   phy_cmd_masked,
    output logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr,
    output logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    output logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    input  logic [NUM_PHASES-1:0]                   phy_rddata_valid,
    output logic                                    phy_dly_req,
    output logic                                    phy_dly_we,
    output logic [ DLY_IDX_W-1:0]                   phy_dly_idx,
    output logic [    CODE_W-1:0]                   phy_dly_wdata,
    input  logic                                    phy_dly_ack,
    input  logic [    CODE_W-1:0]                   phy_dly_rdata,

    output logic rd_missing_o,
    output logic rd_unexpected_o
);

endmodule
