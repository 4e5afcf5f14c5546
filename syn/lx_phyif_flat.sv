// =============================================================================
// lx_phyif_flat.sv : lx_phyif with flat ports for layout
// =============================================================================

module lx_phyif_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer
    output logic            phy_busy,
    output logic            mrr_valid,
    output logic [MR_W-1:0] mrr_data,

    // Command slots
    input lx_cmd_t [NUM_PHASES-1:0] slot,

    // Write buffers
    output logic [NUM_PORTS-1:0]                 wbuf_rd_en,
    output logic [NUM_PORTS-1:0][    SLOT_W-1:0] wbuf_rd_slot,
    output logic [NUM_PORTS-1:0][    BEAT_W-1:0] wbuf_rd_beat,
    output logic [NUM_PORTS-1:0]                 wbuf_rd_release,
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] wbuf_rd_data,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] wbuf_rd_mask,

    // Read return
    output logic                  rret_valid,
    output logic [    PORT_W-1:0] rret_port_idx,
    output logic [    SLOT_W-1:0] rret_slot,
    output logic [    BEAT_W-1:0] rret_beat,
    output logic [AXI_DATA_W-1:0] rret_data,
    output logic                  rret_err,
    output logic                  rret_last,

    // Delay-code requests
    input  logic                 dly_req,
    input  logic                 dly_we,
    input  logic [DLY_IDX_W-1:0] dly_idx,
    input  logic [   CODE_W-1:0] dly_wdata,
    output logic                 dly_ack,
    output logic [   CODE_W-1:0] dly_rdata,

    // PHY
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

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_cmd_if cmd ();
  lx_wbuf_if wbuf0 ();
  lx_wbuf_if wbuf1 ();
  lx_wbuf_if wbuf2 ();
  lx_rret_if rret ();
  lx_dly_if dly ();

  assign cfg.timing         = timing;
  assign cfg.gcfg           = gcfg;
  assign phy_busy           = seq.phy_busy;
  assign mrr_valid          = seq.mrr_valid;
  assign mrr_data           = seq.mrr_data;
  assign cmd.slot           = slot;

  // Write buffers
  assign wbuf_rd_en[0]      = wbuf0.rd_en;
  assign wbuf_rd_slot[0]    = wbuf0.rd_slot;
  assign wbuf_rd_beat[0]    = wbuf0.rd_beat;
  assign wbuf_rd_release[0] = wbuf0.rd_release;
  assign wbuf0.rd_data      = wbuf_rd_data[0];
  assign wbuf0.rd_mask      = wbuf_rd_mask[0];
  assign wbuf_rd_en[1]      = wbuf1.rd_en;
  assign wbuf_rd_slot[1]    = wbuf1.rd_slot;
  assign wbuf_rd_beat[1]    = wbuf1.rd_beat;
  assign wbuf_rd_release[1] = wbuf1.rd_release;
  assign wbuf1.rd_data      = wbuf_rd_data[1];
  assign wbuf1.rd_mask      = wbuf_rd_mask[1];
  assign wbuf_rd_en[2]      = wbuf2.rd_en;
  assign wbuf_rd_slot[2]    = wbuf2.rd_slot;
  assign wbuf_rd_beat[2]    = wbuf2.rd_beat;
  assign wbuf_rd_release[2] = wbuf2.rd_release;
  assign wbuf2.rd_data      = wbuf_rd_data[2];
  assign wbuf2.rd_mask      = wbuf_rd_mask[2];

  // Read return
  assign rret_valid         = rret.valid;
  assign rret_port_idx      = rret.port_idx;
  assign rret_slot          = rret.slot;
  assign rret_beat          = rret.beat;
  assign rret_data          = rret.data;
  assign rret_err           = rret.err;
  assign rret_last          = rret.last;

  // Delay codes
  assign dly.req            = dly_req;
  assign dly.we             = dly_we;
  assign dly.idx            = dly_idx;
  assign dly.wdata          = dly_wdata;
  assign dly_ack            = dly.ack;
  assign dly_rdata          = dly.rdata;

  lx_phyif u_phyif (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .cmd             (cmd),
      .wbuf0           (wbuf0),
      .wbuf1           (wbuf1),
      .wbuf2           (wbuf2),
      .rret            (rret),
      .dly             (dly),
      .phy_cmd         (phy_cmd),
      .phy_cmd_bank    (phy_cmd_bank),
      .phy_cmd_addr    (phy_cmd_addr),
      .phy_cmd_bl32    (phy_cmd_bl32),
      .phy_cmd_masked  (phy_cmd_masked),
      .phy_cmd_mr_addr (phy_cmd_mr_addr),
      .phy_cmd_mr_data (phy_cmd_mr_data),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_en   (phy_wrdata_en),
      .phy_wrdata_mask (phy_wrdata_mask),
      .phy_rddata      (phy_rddata),
      .phy_rddata_valid(phy_rddata_valid),
      .phy_dly_req     (phy_dly_req),
      .phy_dly_we      (phy_dly_we),
      .phy_dly_idx     (phy_dly_idx),
      .phy_dly_wdata   (phy_dly_wdata),
      .phy_dly_ack     (phy_dly_ack),
      .phy_dly_rdata   (phy_dly_rdata),
      .rd_missing_o    (rd_missing_o),
      .rd_unexpected_o (rd_unexpected_o)
  );

endmodule
