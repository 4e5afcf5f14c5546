// =============================================================================
// lx_dmc.sv : Largs-DMC LPDDR4X controller top level
// =============================================================================

module lx_dmc
  import lx_pkg::*;
#(
    parameter int ROW_W = ROW_MAX_W
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave 0
    input  logic [  AXI_ID_W-1:0] s0_awid,
    input  logic [AXI_ADDR_W-1:0] s0_awaddr,
    input  logic [ AXI_LEN_W-1:0] s0_awlen,
    input  logic [           2:0] s0_awsize,
    input  logic [           1:0] s0_awburst,
    input  logic                  s0_awlock,
    input  logic [           3:0] s0_awcache,
    input  logic [           2:0] s0_awprot,
    input  logic [           3:0] s0_awqos,
    input  logic                  s0_awvalid,
    output logic                  s0_awready,
    input  logic [AXI_DATA_W-1:0] s0_wdata,
    input  logic [AXI_STRB_W-1:0] s0_wstrb,
    input  logic                  s0_wlast,
    input  logic                  s0_wvalid,
    output logic                  s0_wready,
    output logic [  AXI_ID_W-1:0] s0_bid,
    output logic [           1:0] s0_bresp,
    output logic                  s0_bvalid,
    input  logic                  s0_bready,
    input  logic [  AXI_ID_W-1:0] s0_arid,
    input  logic [AXI_ADDR_W-1:0] s0_araddr,
    input  logic [ AXI_LEN_W-1:0] s0_arlen,
    input  logic [           2:0] s0_arsize,
    input  logic [           1:0] s0_arburst,
    input  logic                  s0_arlock,
    input  logic [           3:0] s0_arcache,
    input  logic [           2:0] s0_arprot,
    input  logic [           3:0] s0_arqos,
    input  logic                  s0_arvalid,
    output logic                  s0_arready,
    output logic [  AXI_ID_W-1:0] s0_rid,
    output logic [AXI_DATA_W-1:0] s0_rdata,
    output logic [           1:0] s0_rresp,
    output logic                  s0_rlast,
    output logic                  s0_rvalid,
    input  logic                  s0_rready,

    // AXI4 slave 1
    input  logic [  AXI_ID_W-1:0] s1_awid,
    input  logic [AXI_ADDR_W-1:0] s1_awaddr,
    input  logic [ AXI_LEN_W-1:0] s1_awlen,
    input  logic [           2:0] s1_awsize,
    input  logic [           1:0] s1_awburst,
    input  logic                  s1_awlock,
    input  logic [           3:0] s1_awcache,
    input  logic [           2:0] s1_awprot,
    input  logic [           3:0] s1_awqos,
    input  logic                  s1_awvalid,
    output logic                  s1_awready,
    input  logic [AXI_DATA_W-1:0] s1_wdata,
    input  logic [AXI_STRB_W-1:0] s1_wstrb,
    input  logic                  s1_wlast,
    input  logic                  s1_wvalid,
    output logic                  s1_wready,
    output logic [  AXI_ID_W-1:0] s1_bid,
    output logic [           1:0] s1_bresp,
    output logic                  s1_bvalid,
    input  logic                  s1_bready,
    input  logic [  AXI_ID_W-1:0] s1_arid,
    input  logic [AXI_ADDR_W-1:0] s1_araddr,
    input  logic [ AXI_LEN_W-1:0] s1_arlen,
    input  logic [           2:0] s1_arsize,
    input  logic [           1:0] s1_arburst,
    input  logic                  s1_arlock,
    input  logic [           3:0] s1_arcache,
    input  logic [           2:0] s1_arprot,
    input  logic [           3:0] s1_arqos,
    input  logic                  s1_arvalid,
    output logic                  s1_arready,
    output logic [  AXI_ID_W-1:0] s1_rid,
    output logic [AXI_DATA_W-1:0] s1_rdata,
    output logic [           1:0] s1_rresp,
    output logic                  s1_rlast,
    output logic                  s1_rvalid,
    input  logic                  s1_rready,

    // AXI4 slave 2
    input  logic [  AXI_ID_W-1:0] s2_awid,
    input  logic [AXI_ADDR_W-1:0] s2_awaddr,
    input  logic [ AXI_LEN_W-1:0] s2_awlen,
    input  logic [           2:0] s2_awsize,
    input  logic [           1:0] s2_awburst,
    input  logic                  s2_awlock,
    input  logic [           3:0] s2_awcache,
    input  logic [           2:0] s2_awprot,
    input  logic [           3:0] s2_awqos,
    input  logic                  s2_awvalid,
    output logic                  s2_awready,
    input  logic [AXI_DATA_W-1:0] s2_wdata,
    input  logic [AXI_STRB_W-1:0] s2_wstrb,
    input  logic                  s2_wlast,
    input  logic                  s2_wvalid,
    output logic                  s2_wready,
    output logic [  AXI_ID_W-1:0] s2_bid,
    output logic [           1:0] s2_bresp,
    output logic                  s2_bvalid,
    input  logic                  s2_bready,
    input  logic [  AXI_ID_W-1:0] s2_arid,
    input  logic [AXI_ADDR_W-1:0] s2_araddr,
    input  logic [ AXI_LEN_W-1:0] s2_arlen,
    input  logic [           2:0] s2_arsize,
    input  logic [           1:0] s2_arburst,
    input  logic                  s2_arlock,
    input  logic [           3:0] s2_arcache,
    input  logic [           2:0] s2_arprot,
    input  logic [           3:0] s2_arqos,
    input  logic                  s2_arvalid,
    output logic                  s2_arready,
    output logic [  AXI_ID_W-1:0] s2_rid,
    output logic [AXI_DATA_W-1:0] s2_rdata,
    output logic [           1:0] s2_rresp,
    output logic                  s2_rlast,
    output logic                  s2_rvalid,
    input  logic                  s2_rready,

    // Urgency
    input logic [NUM_PORTS-1:0] urgent_i,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Interrupts
    output logic irq_event_o,
    output logic irq_error_o,

    // Frequency change request
    input  logic               dvfs_req_i,
    input  logic [POINT_W-1:0] dvfs_point_i,
    output logic               dvfs_ack_o,
    output logic [        5:0] dvfs_status_o,

    // PMIC
    output logic       pmic_req_o,
    output logic [7:0] pmic_vsel_o,
    input  logic       pmic_ack_i,
    input  logic       pmic_nack_i,

    // Clock controller
    output logic       clkc_req_o,
    output logic [7:0] clkc_sel_o,
    input  logic       clkc_ack_i,
    input  logic       clkc_nack_i,

    // Peer instance
    input  logic [        1:0] role_i,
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

    // PHY commands
    output logic [NUM_PHASES-1:0][          3:0] phy_cmd,
    output logic [NUM_PHASES-1:0][   BANK_W-1:0] phy_cmd_bank,
    output logic [NUM_PHASES-1:0][ROW_MAX_W-1:0] phy_cmd_addr,
    output logic [NUM_PHASES-1:0]                phy_cmd_bl32,
    output logic [NUM_PHASES-1:0]                phy_cmd_masked,
    output logic [NUM_PHASES-1:0][     MR_W-1:0] phy_cmd_mr_addr,
    output logic [NUM_PHASES-1:0][     MR_W-1:0] phy_cmd_mr_data,

    // PHY data
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    output logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    input  logic [NUM_PHASES-1:0]                   phy_rddata_valid,

    // PHY control
    output logic                 phy_dram_reset_n,
    output logic                 phy_dly_req,
    output logic                 phy_dly_we,
    output logic [DLY_IDX_W-1:0] phy_dly_idx,
    output logic [   CODE_W-1:0] phy_dly_wdata,
    input  logic                 phy_dly_ack,
    input  logic [   CODE_W-1:0] phy_dly_rdata,

    // Training engine
    input  logic                 trn_req_i,
    output logic                 trn_grant_o,
    output logic                 trn_revoke_o,
    input  logic                 trn_tab_valid_i,
    output logic                 trn_tab_ready_o,
    input  logic [DLY_IDX_W-1:0] trn_tab_idx_i,
    input  logic [   CODE_W-1:0] trn_tab_code_i,
    output logic [  POINT_W-1:0] trn_point_o,
    output logic                 trn_change_o,
    output logic [     MR_W-1:0] trn_desc_addr_o,
    output logic [     MR_W-1:0] trn_desc_value_o
);

  localparam int PORT_0 = 0;
  localparam int PORT_1 = 1;
  localparam int PORT_2 = 2;

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk0 ();
  lx_chunk_if chunk1 ();
  lx_chunk_if chunk2 ();
  lx_wbuf_if wbuf0 ();
  lx_wbuf_if wbuf1 ();
  lx_wbuf_if wbuf2 ();
  lx_rret_if rret ();
  lx_cand_if cand ();
  lx_cmd_if cmd ();
  lx_ref_if refr ();
  lx_dly_if dly ();

  logic    [NUM_PORTS-1:0] port_busy;
  logic    [NUM_PORTS-1:0] port_req;
  logic    [NUM_PORTS-1:0] port_decerr;
  logic                    rd_missing;
  logic                    rd_unexpected;
  logic                    refresh_issued;
  lx_evt_t                 fsc_evt;
  lx_evt_t                 evt;

  assign seq.port_busy = port_busy;
  assign seq.port_req  = port_req;

  // ---------------------------------------------------------------------------
  // Reset tree
  // ---------------------------------------------------------------------------
  // rst_n is registered here and again at the top of each unit, so the units
  // leave reset at the second edge after rst_n is sampled high. The same flop
  // holds the handshake, command and DRAM reset outputs in their reset state
  // from the first edge that samples rst_n low, two edges before the units.
  logic                       top_rst_n;
  logic [ NUM_PORTS-1:0]      axi_awready;
  logic [ NUM_PORTS-1:0]      axi_wready;
  logic [ NUM_PORTS-1:0]      axi_arready;
  logic [ NUM_PORTS-1:0]      axi_bvalid;
  logic [ NUM_PORTS-1:0]      axi_rvalid;
  logic                       apb_pready;
  logic                       fsc_dvfs_ack;
  logic                       fsc_pmic_req;
  logic                       fsc_clkc_req;
  logic                       fsc_peer_req;
  logic [   POINT_W-1:0]      fsc_peer_point;
  logic                       fsc_peer_tag;
  logic [           1:0]      fsc_peer_cmd;
  logic                       fsc_peer_park;
  logic                       fsc_peer_done;
  logic                       fsc_dram_reset_n;
  logic [NUM_PHASES-1:0][3:0] phyif_cmd;
  logic [NUM_PHASES-1:0]      phyif_wrdata_en;
  logic                       phyif_dly_req;
  logic                       fsc_trn_grant;
  logic                       fsc_trn_revoke;
  logic                       fsc_trn_change;
  logic                       optab_trn_ready;

  always_ff @(posedge clk) top_rst_n <= rst_n;

  // ---------------------------------------------------------------------------
  // AXI ports
  // ---------------------------------------------------------------------------
  lx_axi_port #(
      .PORT (PORT_0),
      .ROW_W(ROW_W)
  ) u_port0 (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .awid    (s0_awid),
      .awaddr  (s0_awaddr),
      .awlen   (s0_awlen),
      .awsize  (s0_awsize),
      .awburst (s0_awburst),
      .awlock  (s0_awlock),
      .awcache (s0_awcache),
      .awprot  (s0_awprot),
      .awqos   (s0_awqos),
      .awvalid (s0_awvalid),
      .awready (axi_awready[PORT_0]),
      .wdata   (s0_wdata),
      .wstrb   (s0_wstrb),
      .wlast   (s0_wlast),
      .wvalid  (s0_wvalid),
      .wready  (axi_wready[PORT_0]),
      .bid     (s0_bid),
      .bresp   (s0_bresp),
      .bvalid  (axi_bvalid[PORT_0]),
      .bready  (s0_bready),
      .arid    (s0_arid),
      .araddr  (s0_araddr),
      .arlen   (s0_arlen),
      .arsize  (s0_arsize),
      .arburst (s0_arburst),
      .arlock  (s0_arlock),
      .arcache (s0_arcache),
      .arprot  (s0_arprot),
      .arqos   (s0_arqos),
      .arvalid (s0_arvalid),
      .arready (axi_arready[PORT_0]),
      .rid     (s0_rid),
      .rdata   (s0_rdata),
      .rresp   (s0_rresp),
      .rlast   (s0_rlast),
      .rvalid  (axi_rvalid[PORT_0]),
      .rready  (s0_rready),
      .cfg     (cfg),
      .seq     (seq),
      .chunk   (chunk0),
      .wbuf    (wbuf0),
      .rret    (rret),
      .busy_o  (port_busy[0]),
      .req_o   (port_req[0]),
      .decerr_o(port_decerr[0])
  );

  lx_axi_port #(
      .PORT (PORT_1),
      .ROW_W(ROW_W)
  ) u_port1 (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .awid    (s1_awid),
      .awaddr  (s1_awaddr),
      .awlen   (s1_awlen),
      .awsize  (s1_awsize),
      .awburst (s1_awburst),
      .awlock  (s1_awlock),
      .awcache (s1_awcache),
      .awprot  (s1_awprot),
      .awqos   (s1_awqos),
      .awvalid (s1_awvalid),
      .awready (axi_awready[PORT_1]),
      .wdata   (s1_wdata),
      .wstrb   (s1_wstrb),
      .wlast   (s1_wlast),
      .wvalid  (s1_wvalid),
      .wready  (axi_wready[PORT_1]),
      .bid     (s1_bid),
      .bresp   (s1_bresp),
      .bvalid  (axi_bvalid[PORT_1]),
      .bready  (s1_bready),
      .arid    (s1_arid),
      .araddr  (s1_araddr),
      .arlen   (s1_arlen),
      .arsize  (s1_arsize),
      .arburst (s1_arburst),
      .arlock  (s1_arlock),
      .arcache (s1_arcache),
      .arprot  (s1_arprot),
      .arqos   (s1_arqos),
      .arvalid (s1_arvalid),
      .arready (axi_arready[PORT_1]),
      .rid     (s1_rid),
      .rdata   (s1_rdata),
      .rresp   (s1_rresp),
      .rlast   (s1_rlast),
      .rvalid  (axi_rvalid[PORT_1]),
      .rready  (s1_rready),
      .cfg     (cfg),
      .seq     (seq),
      .chunk   (chunk1),
      .wbuf    (wbuf1),
      .rret    (rret),
      .busy_o  (port_busy[1]),
      .req_o   (port_req[1]),
      .decerr_o(port_decerr[1])
  );

  lx_axi_port #(
      .PORT (PORT_2),
      .ROW_W(ROW_W)
  ) u_port2 (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .awid    (s2_awid),
      .awaddr  (s2_awaddr),
      .awlen   (s2_awlen),
      .awsize  (s2_awsize),
      .awburst (s2_awburst),
      .awlock  (s2_awlock),
      .awcache (s2_awcache),
      .awprot  (s2_awprot),
      .awqos   (s2_awqos),
      .awvalid (s2_awvalid),
      .awready (axi_awready[PORT_2]),
      .wdata   (s2_wdata),
      .wstrb   (s2_wstrb),
      .wlast   (s2_wlast),
      .wvalid  (s2_wvalid),
      .wready  (axi_wready[PORT_2]),
      .bid     (s2_bid),
      .bresp   (s2_bresp),
      .bvalid  (axi_bvalid[PORT_2]),
      .bready  (s2_bready),
      .arid    (s2_arid),
      .araddr  (s2_araddr),
      .arlen   (s2_arlen),
      .arsize  (s2_arsize),
      .arburst (s2_arburst),
      .arlock  (s2_arlock),
      .arcache (s2_arcache),
      .arprot  (s2_arprot),
      .arqos   (s2_arqos),
      .arvalid (s2_arvalid),
      .arready (axi_arready[PORT_2]),
      .rid     (s2_rid),
      .rdata   (s2_rdata),
      .rresp   (s2_rresp),
      .rlast   (s2_rlast),
      .rvalid  (axi_rvalid[PORT_2]),
      .rready  (s2_rready),
      .cfg     (cfg),
      .seq     (seq),
      .chunk   (chunk2),
      .wbuf    (wbuf2),
      .rret    (rret),
      .busy_o  (port_busy[2]),
      .req_o   (port_req[2]),
      .decerr_o(port_decerr[2])
  );

  // ---------------------------------------------------------------------------
  // Scheduler and bank machines
  // ---------------------------------------------------------------------------
  lx_sched u_sched (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .cfg     (cfg),
      .seq     (seq),
      .chunk0  (chunk0),
      .chunk1  (chunk1),
      .chunk2  (chunk2),
      .cand    (cand),
      .urgent_i(urgent_i)
  );

  lx_bank u_bank (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .cfg     (cfg),
      .seq     (seq),
      .cand    (cand),
      .refr    (refr),
      .cmd     (cmd)
  );

  // ---------------------------------------------------------------------------
  // PHY interface and refresh
  // ---------------------------------------------------------------------------
  lx_phyif u_phyif (
      .clk             (clk),
      .rst_in_n        (top_rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .cmd             (cmd),
      .wbuf0           (wbuf0),
      .wbuf1           (wbuf1),
      .wbuf2           (wbuf2),
      .rret            (rret),
      .dly             (dly),
      .phy_cmd         (phyif_cmd),
      .phy_cmd_bank    (phy_cmd_bank),
      .phy_cmd_addr    (phy_cmd_addr),
      .phy_cmd_bl32    (phy_cmd_bl32),
      .phy_cmd_masked  (phy_cmd_masked),
      .phy_cmd_mr_addr (phy_cmd_mr_addr),
      .phy_cmd_mr_data (phy_cmd_mr_data),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_en   (phyif_wrdata_en),
      .phy_wrdata_mask (phy_wrdata_mask),
      .phy_rddata      (phy_rddata),
      .phy_rddata_valid(phy_rddata_valid),
      .phy_dly_req     (phyif_dly_req),
      .phy_dly_we      (phy_dly_we),
      .phy_dly_idx     (phy_dly_idx),
      .phy_dly_wdata   (phy_dly_wdata),
      .phy_dly_ack     (phy_dly_ack),
      .phy_dly_rdata   (phy_dly_rdata),
      .rd_missing_o    (rd_missing),
      .rd_unexpected_o (rd_unexpected)
  );

  lx_refresh u_refresh (
      .clk             (clk),
      .rst_in_n        (top_rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .refr            (refr),
      .refresh_issued_o(refresh_issued)
  );

  // ---------------------------------------------------------------------------
  // Tables, registers and frequency change
  // ---------------------------------------------------------------------------
  always_comb begin
    evt                = fsc_evt;
    evt.decerr         = |port_decerr;
    evt.rd_missing     = rd_missing;
    evt.rd_unexpected  = rd_unexpected;
    evt.refresh_issued = refresh_issued;
  end

  lx_optab u_optab (
      .clk            (clk),
      .rst_in_n       (top_rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (apb_pready),
      .pslverr        (pslverr),
      .trn_tab_valid_i(trn_tab_valid_i),
      .trn_tab_ready_o(optab_trn_ready),
      .trn_tab_idx_i  (trn_tab_idx_i),
      .trn_tab_code_i (trn_tab_code_i),
      .role_i         (role_i),
      .evt_i          (evt),
      .irq_event_o    (irq_event_o),
      .irq_error_o    (irq_error_o),
      .cfg            (cfg),
      .seq            (seq),
      .dly            (dly)
  );

  lx_fsc u_fsc (
      .clk             (clk),
      .rst_in_n        (top_rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .role_i          (role_i),
      .dvfs_req_i      (dvfs_req_i),
      .dvfs_point_i    (dvfs_point_i),
      .dvfs_ack_o      (fsc_dvfs_ack),
      .dvfs_status_o   (dvfs_status_o),
      .pmic_req_o      (fsc_pmic_req),
      .pmic_vsel_o     (pmic_vsel_o),
      .pmic_ack_i      (pmic_ack_i),
      .pmic_nack_i     (pmic_nack_i),
      .clkc_req_o      (fsc_clkc_req),
      .clkc_sel_o      (clkc_sel_o),
      .clkc_ack_i      (clkc_ack_i),
      .clkc_nack_i     (clkc_nack_i),
      .peer_req_o      (fsc_peer_req),
      .peer_point_o    (fsc_peer_point),
      .peer_tag_o      (fsc_peer_tag),
      .peer_cmd_o      (fsc_peer_cmd),
      .peer_park_o     (fsc_peer_park),
      .peer_done_o     (fsc_peer_done),
      .peer_req_i      (peer_req_i),
      .peer_point_i    (peer_point_i),
      .peer_tag_i      (peer_tag_i),
      .peer_cmd_i      (peer_cmd_i),
      .peer_park_i     (peer_park_i),
      .peer_done_i     (peer_done_i),
      .trn_req_i       (trn_req_i),
      .trn_grant_o     (fsc_trn_grant),
      .trn_revoke_o    (fsc_trn_revoke),
      .trn_change_o    (fsc_trn_change),
      .trn_desc_value_o(trn_desc_value_o),
      .dram_reset_n_o  (fsc_dram_reset_n),
      .evt_o           (fsc_evt)
  );

  // ---------------------------------------------------------------------------
  // Outputs held in reset
  // ---------------------------------------------------------------------------
  assign s0_awready       = top_rst_n && axi_awready[PORT_0];
  assign s0_wready        = top_rst_n && axi_wready[PORT_0];
  assign s0_arready       = top_rst_n && axi_arready[PORT_0];
  assign s0_bvalid        = top_rst_n && axi_bvalid[PORT_0];
  assign s0_rvalid        = top_rst_n && axi_rvalid[PORT_0];
  assign s1_awready       = top_rst_n && axi_awready[PORT_1];
  assign s1_wready        = top_rst_n && axi_wready[PORT_1];
  assign s1_arready       = top_rst_n && axi_arready[PORT_1];
  assign s1_bvalid        = top_rst_n && axi_bvalid[PORT_1];
  assign s1_rvalid        = top_rst_n && axi_rvalid[PORT_1];
  assign s2_awready       = top_rst_n && axi_awready[PORT_2];
  assign s2_wready        = top_rst_n && axi_wready[PORT_2];
  assign s2_arready       = top_rst_n && axi_arready[PORT_2];
  assign s2_bvalid        = top_rst_n && axi_bvalid[PORT_2];
  assign s2_rvalid        = top_rst_n && axi_rvalid[PORT_2];
  assign pready           = top_rst_n && apb_pready;
  assign dvfs_ack_o       = top_rst_n && fsc_dvfs_ack;
  assign pmic_req_o       = top_rst_n && fsc_pmic_req;
  assign clkc_req_o       = top_rst_n && fsc_clkc_req;
  assign peer_req_o       = top_rst_n && fsc_peer_req;
  assign peer_point_o     = top_rst_n ? fsc_peer_point : '0;
  assign peer_tag_o       = top_rst_n && fsc_peer_tag;
  assign peer_cmd_o       = top_rst_n ? fsc_peer_cmd : '0;
  assign peer_park_o      = top_rst_n && fsc_peer_park;
  assign peer_done_o      = top_rst_n && fsc_peer_done;
  assign phy_dram_reset_n = top_rst_n && fsc_dram_reset_n;
  assign phy_cmd          = top_rst_n ? phyif_cmd : '{default: CMD_NOP};
  assign phy_wrdata_en    = top_rst_n ? phyif_wrdata_en : '0;
  assign phy_dly_req      = top_rst_n && phyif_dly_req;
  assign trn_grant_o      = top_rst_n && fsc_trn_grant;
  assign trn_revoke_o     = top_rst_n && fsc_trn_revoke;
  assign trn_tab_ready_o  = top_rst_n && optab_trn_ready;
  assign trn_change_o     = top_rst_n && fsc_trn_change;

  // Training engine status
  assign trn_point_o      = seq.cur_point;
  assign trn_desc_addr_o  = cfg.gcfg.sp_addr;

endmodule
