// =============================================================================
// lx_trn.sv : training and drift-tracking engine top level
// =============================================================================

module lx_trn
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller side of the PHY interface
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
    input  logic [    CODE_W-1:0]                   phy_dly_rdata,

    // Controller hooks
    output logic                 trn_req_o,
    input  logic                 trn_grant_i,
    input  logic                 trn_revoke_i,
    output logic                 trn_tab_valid_o,
    input  logic                 trn_tab_ready_i,
    output logic [DLY_IDX_W-1:0] trn_tab_idx_o,
    output logic [   CODE_W-1:0] trn_tab_code_o,
    input  logic [  POINT_W-1:0] trn_point_i,
    input  logic                 trn_change_i,
    input  logic [     MR_W-1:0] trn_desc_addr_i,
    input  logic [     MR_W-1:0] trn_desc_value_i,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  lx_trn_cfg_if cfg ();
  lx_trn_stat_if stat ();
  lx_trn_op_if op ();
  lx_trn_cmp_if cmp ();
  lx_trn_eval_if eval ();
  lx_trn_phy_if eng ();

  // ---------------------------------------------------------------------------
  // Reset tree
  // ---------------------------------------------------------------------------
  // rst_n is registered here and again in each unit. The same flop holds the
  // request, table-write and ready outputs low from the first edge that
  // samples rst_n low, and the switch holds the engine's side of the PHY idle.
  logic top_rst_n;
  logic seq_req;
  logic seq_tab_valid;
  logic regs_pready;

  always_ff @(posedge clk) top_rst_n <= rst_n;

  // ---------------------------------------------------------------------------
  // PHY switch
  // ---------------------------------------------------------------------------
  lx_trn_mux u_mux (
      .clk                 (clk),
      .rst_in_n            (top_rst_n),
      .grant_i             (trn_grant_i),
      .eng                 (eng),
      .ctl_phy_cmd         (ctl_phy_cmd),
      .ctl_phy_cmd_bank    (ctl_phy_cmd_bank),
      .ctl_phy_cmd_addr    (ctl_phy_cmd_addr),
      .ctl_phy_cmd_bl32    (ctl_phy_cmd_bl32),
      .ctl_phy_cmd_masked  (ctl_phy_cmd_masked),
      .ctl_phy_cmd_mr_addr (ctl_phy_cmd_mr_addr),
      .ctl_phy_cmd_mr_data (ctl_phy_cmd_mr_data),
      .ctl_phy_wrdata      (ctl_phy_wrdata),
      .ctl_phy_wrdata_en   (ctl_phy_wrdata_en),
      .ctl_phy_wrdata_mask (ctl_phy_wrdata_mask),
      .ctl_phy_rddata      (ctl_phy_rddata),
      .ctl_phy_rddata_valid(ctl_phy_rddata_valid),
      .ctl_phy_dram_reset_n(ctl_phy_dram_reset_n),
      .ctl_phy_dly_req     (ctl_phy_dly_req),
      .ctl_phy_dly_we      (ctl_phy_dly_we),
      .ctl_phy_dly_idx     (ctl_phy_dly_idx),
      .ctl_phy_dly_wdata   (ctl_phy_dly_wdata),
      .ctl_phy_dly_ack     (ctl_phy_dly_ack),
      .ctl_phy_dly_rdata   (ctl_phy_dly_rdata),
      .phy_cmd             (phy_cmd),
      .phy_cmd_bank        (phy_cmd_bank),
      .phy_cmd_addr        (phy_cmd_addr),
      .phy_cmd_bl32        (phy_cmd_bl32),
      .phy_cmd_masked      (phy_cmd_masked),
      .phy_cmd_mr_addr     (phy_cmd_mr_addr),
      .phy_cmd_mr_data     (phy_cmd_mr_data),
      .phy_wrdata          (phy_wrdata),
      .phy_wrdata_en       (phy_wrdata_en),
      .phy_wrdata_mask     (phy_wrdata_mask),
      .phy_rddata          (phy_rddata),
      .phy_rddata_valid    (phy_rddata_valid),
      .phy_dram_reset_n    (phy_dram_reset_n),
      .phy_dly_req         (phy_dly_req),
      .phy_dly_we          (phy_dly_we),
      .phy_dly_idx         (phy_dly_idx),
      .phy_dly_wdata       (phy_dly_wdata),
      .phy_dly_ack         (phy_dly_ack),
      .phy_dly_rdata       (phy_dly_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sequencer, operations and evaluation
  // ---------------------------------------------------------------------------
  lx_trn_seq u_seq (
      .clk             (clk),
      .rst_in_n        (top_rst_n),
      .trn_req_o       (seq_req),
      .trn_grant_i     (trn_grant_i),
      .trn_revoke_i    (trn_revoke_i),
      .trn_tab_valid_o (seq_tab_valid),
      .trn_tab_ready_i (trn_tab_ready_i),
      .trn_tab_idx_o   (trn_tab_idx_o),
      .trn_tab_code_o  (trn_tab_code_o),
      .trn_point_i     (trn_point_i),
      .trn_change_i    (trn_change_i),
      .trn_desc_addr_i (trn_desc_addr_i),
      .trn_desc_value_i(trn_desc_value_i),
      .cfg             (cfg),
      .stat            (stat),
      .op              (op),
      .eval            (eval)
  );

  lx_trn_op u_op (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .grant_i (trn_grant_i),
      .cfg     (cfg),
      .op      (op),
      .cmp     (cmp),
      .phy     (eng)
  );

  lx_trn_eval u_eval (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .cfg     (cfg),
      .cmp     (cmp),
      .eval    (eval)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  lx_trn_regs u_regs (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pready  (regs_pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .irq_o   (irq_o),
      .cfg     (cfg),
      .stat    (stat)
  );

  // ---------------------------------------------------------------------------
  // Outputs held in reset
  // ---------------------------------------------------------------------------
  assign trn_req_o       = top_rst_n && seq_req;
  assign trn_tab_valid_o = top_rst_n && seq_tab_valid;
  assign pready          = top_rst_n && regs_pready;

endmodule
