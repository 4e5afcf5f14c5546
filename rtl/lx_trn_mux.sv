// =============================================================================
// lx_trn_mux.sv : PHY switch between controller and engine
// =============================================================================

module lx_trn_mux
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    input logic grant_i,

    lx_trn_phy_if.mux eng,

    // Controller side
    input  logic [NUM_PHASES-1:0][             3:0] ctl_phy_cmd,
    input  logic [NUM_PHASES-1:0][      BANK_W-1:0] ctl_phy_cmd_bank,
    input  logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] ctl_phy_cmd_addr,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_cmd_bl32,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_cmd_masked,
    input  logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_phy_cmd_mr_addr,
    input  logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_phy_cmd_mr_data,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_phy_wrdata,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_wrdata_en,
    input  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] ctl_phy_wrdata_mask,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_phy_rddata,
    output logic [NUM_PHASES-1:0]                   ctl_phy_rddata_valid,
    input  logic                                    ctl_phy_dram_reset_n,
    input  logic                                    ctl_phy_dly_req,
    input  logic                                    ctl_phy_dly_we,
    input  logic [ DLY_IDX_W-1:0]                   ctl_phy_dly_idx,
    input  logic [    CODE_W-1:0]                   ctl_phy_dly_wdata,
    output logic                                    ctl_phy_dly_ack,
    output logic [    CODE_W-1:0]                   ctl_phy_dly_rdata,

    // PHY side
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
    output logic                                    phy_dram_reset_n,
    output logic                                    phy_dly_req,
    output logic                                    phy_dly_we,
    output logic [ DLY_IDX_W-1:0]                   phy_dly_idx,
    output logic [    CODE_W-1:0]                   phy_dly_wdata,
    input  logic                                    phy_dly_ack,
    input  logic [    CODE_W-1:0]                   phy_dly_rdata
);

  // Body written by the unit's designer

endmodule
