// =============================================================================
// tb_dmc.sv : top-level testbench with leader and follower
// =============================================================================

`default_nettype none

module tb_dmc;

  import lx_pkg::*;
  import lx_tb_pkg::*;
  import lx_tb_points_pkg::*;

  localparam int NUM_INST = 2;
  localparam int LEADER = 0;
  localparam int FOLLOWER = 1;
  localparam longint unsigned CAPACITY = 64'd1 << (ROW_MAX_W + 14);

  // ---------------------------------------------------------------------------
  // Clock, reset and system signals
  // ---------------------------------------------------------------------------
  logic                                                clk;
  logic                                                rst_n;
  logic                                                reset_hold           [NUM_INST];
  logic                                                inst_rst_n           [NUM_INST];
  logic             [           1:0]                   role                 [NUM_INST];
  logic             [ NUM_PORTS-1:0]                   urgent               [NUM_INST];
  logic                                                irq_event            [NUM_INST];
  logic                                                irq_error            [NUM_INST];
  bit                                                  debt_check           [NUM_INST];

  logic                                                dvfs_req             [NUM_INST];
  logic             [   POINT_W-1:0]                   dvfs_point           [NUM_INST];
  logic                                                dvfs_ack             [NUM_INST];
  logic             [           5:0]                   dvfs_status          [NUM_INST];

  logic                                                pmic_req             [NUM_INST];
  logic             [           7:0]                   pmic_vsel            [NUM_INST];
  logic                                                clkc_req             [NUM_INST];
  logic             [           7:0]                   clkc_sel             [NUM_INST];
  logic                                                pmic_ack;
  logic                                                pmic_nack;
  logic             [           7:0]                   pmic_vcode;
  logic                                                clkc_ack;
  logic                                                clkc_nack;
  logic             [           7:0]                   clkc_code;
  int unsigned                                         pmic_errors;
  int unsigned                                         clkc_errors;

  logic                                                peer_req             [NUM_INST];
  logic             [   POINT_W-1:0]                   peer_point           [NUM_INST];
  logic                                                peer_tag             [NUM_INST];
  logic             [           1:0]                   peer_cmd             [NUM_INST];
  logic                                                peer_park            [NUM_INST];
  logic                                                peer_done            [NUM_INST];

  // ---------------------------------------------------------------------------
  // PHY side, one channel per instance
  // ---------------------------------------------------------------------------
  logic             [NUM_PHASES-1:0][             3:0] phy_cmd              [NUM_INST];
  logic             [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank         [NUM_INST];
  logic             [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr         [NUM_INST];
  logic             [NUM_PHASES-1:0]                   phy_cmd_bl32         [NUM_INST];
  logic             [NUM_PHASES-1:0]                   phy_cmd_masked       [NUM_INST];
  logic             [NUM_PHASES-1:0][        MR_W-1:0] phy_mr_addr          [NUM_INST];
  logic             [NUM_PHASES-1:0][        MR_W-1:0] phy_mr_data          [NUM_INST];
  logic             [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata           [NUM_INST];
  logic             [NUM_PHASES-1:0]                   phy_wrdata_en        [NUM_INST];
  logic             [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask      [NUM_INST];
  logic             [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata           [NUM_INST];
  logic             [NUM_PHASES-1:0]                   phy_rddata_valid     [NUM_INST];
  logic                                                phy_dram_reset_n     [NUM_INST];
  logic                                                phy_dly_req          [NUM_INST];
  logic                                                phy_dly_we           [NUM_INST];
  logic             [ DLY_IDX_W-1:0]                   phy_dly_idx          [NUM_INST];
  logic             [    CODE_W-1:0]                   phy_dly_wdata        [NUM_INST];
  logic                                                phy_dly_ack          [NUM_INST];
  logic             [    CODE_W-1:0]                   phy_dly_rdata        [NUM_INST];
  int unsigned                                         chan_errors          [NUM_INST];
  int                                                  chan_debt            [NUM_INST];
  int                                                  chan_point           [NUM_INST];
  lx_pwr_e                                             chan_power           [NUM_INST];
  logic                                                chan_fsp_op          [NUM_INST];
  logic                                                chan_fsp_wr          [NUM_INST];

  virtual lx_axi_if                                    axi_vif              [NUM_INST] [NUM_PORTS];
  virtual lx_apb_if                                    apb_vif              [NUM_INST];

  // ---------------------------------------------------------------------------
  // Clock controller and PMIC, answering the leader
  // ---------------------------------------------------------------------------
  // The controller's outputs are random until the first clock edge in reset,
  // so the models see the requests only after that edge.
  logic                                                reset_applied = 1'b0;
  logic                                                pmic_req_seen = 1'b0;
  logic                                                clkc_req_seen = 1'b0;

  always @(posedge clk) if (rst_n === 1'b0) reset_applied <= 1'b1;

  always @* begin
    pmic_req_seen = reset_applied && pmic_req[LEADER] === 1'b1;
    clkc_req_seen = reset_applied && clkc_req[LEADER] === 1'b1;
  end

  lx_clkc_model #(
      .NAME("clkc")
  ) u_clkc (
      .clk        (clk),
      .req        (clkc_req_seen),
      .sel        (clkc_sel[LEADER]),
      .ack        (clkc_ack),
      .nack       (clkc_nack),
      .sel_code   (clkc_code),
      .error_count(clkc_errors)
  );

  lx_pmic_model #(
      .NAME("pmic")
  ) u_pmic (
      .clk        (clk),
      .req        (pmic_req_seen),
      .vsel       (pmic_vsel[LEADER]),
      .ack        (pmic_ack),
      .nack       (pmic_nack),
      .vcode      (pmic_vcode),
      .error_count(pmic_errors)
  );

  // ---------------------------------------------------------------------------
  // Controllers and channels
  // ---------------------------------------------------------------------------
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_inst
    localparam int PEER = 1 - inst;

    lx_axi_if axi[NUM_PORTS] (.clk(clk));
    lx_apb_if apb (.clk(clk));

    // Common reset, or this instance alone
    assign inst_rst_n[inst] = rst_n && !reset_hold[inst];

    initial begin
      axi_vif[inst][0] = axi[0];
      axi_vif[inst][1] = axi[1];
      axi_vif[inst][2] = axi[2];
      apb_vif[inst]    = apb;
    end

    lx_dmc u_dmc (
        .clk             (clk),
        .rst_n           (inst_rst_n[inst]),
        // Port 0
        .s0_awid         (axi[0].awid),
        .s0_awaddr       (axi[0].awaddr),
        .s0_awlen        (axi[0].awlen),
        .s0_awsize       (axi[0].awsize),
        .s0_awburst      (axi[0].awburst),
        .s0_awlock       (axi[0].awlock),
        .s0_awcache      (axi[0].awcache),
        .s0_awprot       (axi[0].awprot),
        .s0_awqos        (axi[0].awqos),
        .s0_awvalid      (axi[0].awvalid),
        .s0_awready      (axi[0].awready),
        .s0_wdata        (axi[0].wdata),
        .s0_wstrb        (axi[0].wstrb),
        .s0_wlast        (axi[0].wlast),
        .s0_wvalid       (axi[0].wvalid),
        .s0_wready       (axi[0].wready),
        .s0_bid          (axi[0].bid),
        .s0_bresp        (axi[0].bresp),
        .s0_bvalid       (axi[0].bvalid),
        .s0_bready       (axi[0].bready),
        .s0_arid         (axi[0].arid),
        .s0_araddr       (axi[0].araddr),
        .s0_arlen        (axi[0].arlen),
        .s0_arsize       (axi[0].arsize),
        .s0_arburst      (axi[0].arburst),
        .s0_arlock       (axi[0].arlock),
        .s0_arcache      (axi[0].arcache),
        .s0_arprot       (axi[0].arprot),
        .s0_arqos        (axi[0].arqos),
        .s0_arvalid      (axi[0].arvalid),
        .s0_arready      (axi[0].arready),
        .s0_rid          (axi[0].rid),
        .s0_rdata        (axi[0].rdata),
        .s0_rresp        (axi[0].rresp),
        .s0_rlast        (axi[0].rlast),
        .s0_rvalid       (axi[0].rvalid),
        .s0_rready       (axi[0].rready),
        // Port 1
        .s1_awid         (axi[1].awid),
        .s1_awaddr       (axi[1].awaddr),
        .s1_awlen        (axi[1].awlen),
        .s1_awsize       (axi[1].awsize),
        .s1_awburst      (axi[1].awburst),
        .s1_awlock       (axi[1].awlock),
        .s1_awcache      (axi[1].awcache),
        .s1_awprot       (axi[1].awprot),
        .s1_awqos        (axi[1].awqos),
        .s1_awvalid      (axi[1].awvalid),
        .s1_awready      (axi[1].awready),
        .s1_wdata        (axi[1].wdata),
        .s1_wstrb        (axi[1].wstrb),
        .s1_wlast        (axi[1].wlast),
        .s1_wvalid       (axi[1].wvalid),
        .s1_wready       (axi[1].wready),
        .s1_bid          (axi[1].bid),
        .s1_bresp        (axi[1].bresp),
        .s1_bvalid       (axi[1].bvalid),
        .s1_bready       (axi[1].bready),
        .s1_arid         (axi[1].arid),
        .s1_araddr       (axi[1].araddr),
        .s1_arlen        (axi[1].arlen),
        .s1_arsize       (axi[1].arsize),
        .s1_arburst      (axi[1].arburst),
        .s1_arlock       (axi[1].arlock),
        .s1_arcache      (axi[1].arcache),
        .s1_arprot       (axi[1].arprot),
        .s1_arqos        (axi[1].arqos),
        .s1_arvalid      (axi[1].arvalid),
        .s1_arready      (axi[1].arready),
        .s1_rid          (axi[1].rid),
        .s1_rdata        (axi[1].rdata),
        .s1_rresp        (axi[1].rresp),
        .s1_rlast        (axi[1].rlast),
        .s1_rvalid       (axi[1].rvalid),
        .s1_rready       (axi[1].rready),
        // Port 2
        .s2_awid         (axi[2].awid),
        .s2_awaddr       (axi[2].awaddr),
        .s2_awlen        (axi[2].awlen),
        .s2_awsize       (axi[2].awsize),
        .s2_awburst      (axi[2].awburst),
        .s2_awlock       (axi[2].awlock),
        .s2_awcache      (axi[2].awcache),
        .s2_awprot       (axi[2].awprot),
        .s2_awqos        (axi[2].awqos),
        .s2_awvalid      (axi[2].awvalid),
        .s2_awready      (axi[2].awready),
        .s2_wdata        (axi[2].wdata),
        .s2_wstrb        (axi[2].wstrb),
        .s2_wlast        (axi[2].wlast),
        .s2_wvalid       (axi[2].wvalid),
        .s2_wready       (axi[2].wready),
        .s2_bid          (axi[2].bid),
        .s2_bresp        (axi[2].bresp),
        .s2_bvalid       (axi[2].bvalid),
        .s2_bready       (axi[2].bready),
        .s2_arid         (axi[2].arid),
        .s2_araddr       (axi[2].araddr),
        .s2_arlen        (axi[2].arlen),
        .s2_arsize       (axi[2].arsize),
        .s2_arburst      (axi[2].arburst),
        .s2_arlock       (axi[2].arlock),
        .s2_arcache      (axi[2].arcache),
        .s2_arprot       (axi[2].arprot),
        .s2_arqos        (axi[2].arqos),
        .s2_arvalid      (axi[2].arvalid),
        .s2_arready      (axi[2].arready),
        .s2_rid          (axi[2].rid),
        .s2_rdata        (axi[2].rdata),
        .s2_rresp        (axi[2].rresp),
        .s2_rlast        (axi[2].rlast),
        .s2_rvalid       (axi[2].rvalid),
        .s2_rready       (axi[2].rready),
        .urgent_i        (urgent[inst]),
        .paddr           (apb.paddr),
        .psel            (apb.psel),
        .penable         (apb.penable),
        .pwrite          (apb.pwrite),
        .pwdata          (apb.pwdata),
        .pstrb           (apb.pstrb),
        .pprot           (apb.pprot),
        .prdata          (apb.prdata),
        .pready          (apb.pready),
        .pslverr         (apb.pslverr),
        .irq_event_o     (irq_event[inst]),
        .irq_error_o     (irq_error[inst]),
        .dvfs_req_i      (dvfs_req[inst]),
        .dvfs_point_i    (dvfs_point[inst]),
        .dvfs_ack_o      (dvfs_ack[inst]),
        .dvfs_status_o   (dvfs_status[inst]),
        .pmic_req_o      (pmic_req[inst]),
        .pmic_vsel_o     (pmic_vsel[inst]),
        .pmic_ack_i      (inst == LEADER ? pmic_ack : 1'b0),
        .pmic_nack_i     (inst == LEADER ? pmic_nack : 1'b0),
        .clkc_req_o      (clkc_req[inst]),
        .clkc_sel_o      (clkc_sel[inst]),
        .clkc_ack_i      (inst == LEADER ? clkc_ack : 1'b0),
        .clkc_nack_i     (inst == LEADER ? clkc_nack : 1'b0),
        .role_i          (role[inst]),
        .peer_req_o      (peer_req[inst]),
        .peer_point_o    (peer_point[inst]),
        .peer_tag_o      (peer_tag[inst]),
        .peer_cmd_o      (peer_cmd[inst]),
        .peer_park_o     (peer_park[inst]),
        .peer_done_o     (peer_done[inst]),
        .peer_req_i      (peer_req[PEER]),
        .peer_point_i    (peer_point[PEER]),
        .peer_tag_i      (peer_tag[PEER]),
        .peer_cmd_i      (peer_cmd[PEER]),
        .peer_park_i     (peer_park[PEER]),
        .peer_done_i     (peer_done[PEER]),
        .phy_cmd         (phy_cmd[inst]),
        .phy_cmd_bank    (phy_cmd_bank[inst]),
        .phy_cmd_addr    (phy_cmd_addr[inst]),
        .phy_cmd_bl32    (phy_cmd_bl32[inst]),
        .phy_cmd_masked  (phy_cmd_masked[inst]),
        .phy_cmd_mr_addr (phy_mr_addr[inst]),
        .phy_cmd_mr_data (phy_mr_data[inst]),
        .phy_wrdata      (phy_wrdata[inst]),
        .phy_wrdata_en   (phy_wrdata_en[inst]),
        .phy_wrdata_mask (phy_wrdata_mask[inst]),
        .phy_rddata      (phy_rddata[inst]),
        .phy_rddata_valid(phy_rddata_valid[inst]),
        .phy_dram_reset_n(phy_dram_reset_n[inst]),
        .phy_dly_req     (phy_dly_req[inst]),
        .phy_dly_we      (phy_dly_we[inst]),
        .phy_dly_idx     (phy_dly_idx[inst]),
        .phy_dly_wdata   (phy_dly_wdata[inst]),
        .phy_dly_ack     (phy_dly_ack[inst]),
        .phy_dly_rdata   (phy_dly_rdata[inst])
    );

    lx_chan_model #(
        .NAME(inst == LEADER ? "chan0" : "chan1")
    ) u_chan (
        .clk             (clk),
        .rst_n           (inst_rst_n[inst]),
        .phy_cmd         (phy_cmd[inst]),
        .phy_cmd_bank    (phy_cmd_bank[inst]),
        .phy_cmd_addr    (phy_cmd_addr[inst]),
        .phy_cmd_bl32    (phy_cmd_bl32[inst]),
        .phy_cmd_masked  (phy_cmd_masked[inst]),
        .phy_cmd_mr_addr (phy_mr_addr[inst]),
        .phy_cmd_mr_data (phy_mr_data[inst]),
        .phy_wrdata      (phy_wrdata[inst]),
        .phy_wrdata_en   (phy_wrdata_en[inst]),
        .phy_wrdata_mask (phy_wrdata_mask[inst]),
        .phy_rddata      (phy_rddata[inst]),
        .phy_rddata_valid(phy_rddata_valid[inst]),
        .phy_dram_reset_n(phy_dram_reset_n[inst]),
        .clock_ack       (clkc_ack),
        .phy_dly_req     (phy_dly_req[inst]),
        .phy_dly_we      (phy_dly_we[inst]),
        .phy_dly_idx     (phy_dly_idx[inst]),
        .phy_dly_wdata   (phy_dly_wdata[inst]),
        .phy_dly_ack     (phy_dly_ack[inst]),
        .phy_dly_rdata   (phy_dly_rdata[inst]),
        .error_count     (chan_errors[inst]),
        .refresh_debt    (chan_debt[inst]),
        .running_point   (chan_point[inst]),
        .power_state     (chan_power[inst]),
        .fsp_op          (chan_fsp_op[inst]),
        .fsp_wr          (chan_fsp_wr[inst])
    );

    lx_change_refresh_mon #(
        .INST(inst)
    ) u_change_mon (
        .clk             (clk),
        .rst_n           (inst_rst_n[inst]),
        .enable          (debt_check[inst]),
        .role            (role[inst]),
        .dvfs_req        (dvfs_req[inst]),
        .dvfs_ack        (dvfs_ack[inst]),
        .dvfs_status     (dvfs_status[inst]),
        .peer_req        (peer_req[PEER]),
        .peer_done       (peer_done[inst]),
        .aw_ready        ({axi[2].awready, axi[1].awready, axi[0].awready}),
        .ar_ready        ({axi[2].arready, axi[1].arready, axi[0].arready}),
        .phy_cmd         (phy_cmd[inst]),
        .phy_cmd_bank    (phy_cmd_bank[inst]),
        .phy_dram_reset_n(phy_dram_reset_n[inst]),
        .refresh_debt    (chan_debt[inst]),
        .running_point   (chan_point[inst])
    );
  end

  // ---------------------------------------------------------------------------
  // Testbench objects
  // ---------------------------------------------------------------------------
  lx_ref_model  refs                                [NUM_INST];
  lx_axi_master masters                             [NUM_INST] [NUM_PORTS];
  lx_apb_driver apbs                                [NUM_INST];
  lx_fw_seq     fws                                 [NUM_INST];
  bit           env_ready = 1'b0;
  string        test_name;
  longint       cycle = 0;
  longint       max_cycles;
  longint       stall_limit;
  real          period_ps = real'(CLK_PERIOD_PS[0]);
  longint       last_edge_time = -1;
  bit           edge_log_on = 1'b0;
  longint       edge_log                            [       $];
  int           debt_high                           [NUM_INST];
  int           debt_low                            [NUM_INST];
  longint       debt_peak                           [NUM_INST];

  task automatic build_env();
    for (int inst = 0; inst < NUM_INST; inst++) begin
      refs[inst] = new(inst, CAPACITY);
      apbs[inst] = new(apb_vif[inst], inst);
      fws[inst]  = new(apbs[inst]);
      apbs[inst].idle();
      for (int port = 0; port < NUM_PORTS; port++) begin
        masters[inst][port] = new(axi_vif[inst][port], inst, port, refs[inst]);
        masters[inst][port].drive_idle();
      end
      role[inst]           = ROLE_STANDALONE;
      urgent[inst]         = '0;
      dvfs_req[inst]       = 1'b0;
      dvfs_point[inst]     = '0;
      debt_check[inst]     = 1'b0;
      debt_peak[inst]      = 0;
      last_data_time[inst] = -1;
      park_data_time[inst] = -1;
      power_seen[inst]     = PWR_PD;
    end
    env_ready = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Master clocking and clock period
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;
    now = lx_now();
    if (last_edge_time >= 0) period_ps = real'(now - last_edge_time);
    last_edge_time = now;
    cycle++;
    if (edge_log_on) edge_log.push_back(now);
    if (env_ready) begin
      for (int inst = 0; inst < NUM_INST; inst++)
      for (int port = 0; port < NUM_PORTS; port++) masters[inst][port].step(now);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs in reset
  // ---------------------------------------------------------------------------
  logic [2:0] rst_sampled[NUM_INST] = '{3'b111, 3'b111};

  function automatic void check_reset_outputs(int inst);
    string bad;
    bad = "";
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (axi_vif[inst][port].awready !== 1'b0) bad = {bad, $sformatf(" s%0d_awready", port)};
      if (axi_vif[inst][port].wready !== 1'b0) bad = {bad, $sformatf(" s%0d_wready", port)};
      if (axi_vif[inst][port].arready !== 1'b0) bad = {bad, $sformatf(" s%0d_arready", port)};
      if (axi_vif[inst][port].bvalid !== 1'b0) bad = {bad, $sformatf(" s%0d_bvalid", port)};
      if (axi_vif[inst][port].rvalid !== 1'b0) bad = {bad, $sformatf(" s%0d_rvalid", port)};
    end
    if (apb_vif[inst].pready !== 1'b0) bad = {bad, " pready"};
    if (dvfs_ack[inst] !== 1'b0) bad = {bad, " dvfs_ack_o"};
    if (pmic_req[inst] !== 1'b0) bad = {bad, " pmic_req_o"};
    if (clkc_req[inst] !== 1'b0) bad = {bad, " clkc_req_o"};
    if ({peer_req[inst], peer_point[inst], peer_tag[inst], peer_cmd[inst], peer_park[inst],
         peer_done[inst]} !== '0)
      bad = {bad, " peer outputs"};
    if (phy_dram_reset_n[inst] !== 1'b0) bad = {bad, " phy_dram_reset_n"};
    if (phy_cmd[inst] !== '0) bad = {bad, " phy_cmd"};
    if (phy_wrdata_en[inst] !== '0) bad = {bad, " phy_wrdata_en"};
    if (phy_dly_req[inst] !== 1'b0) bad = {bad, " phy_dly_req"};
    if (bad != "") lx_error($sformatf("i%0d in reset:%s", inst, bad));
  endfunction

  // The outputs seen at an edge were set at the edge before. They are held
  // from the first edge that samples rst_n low to the second edge after it is
  // sampled high, so they are checked while any of the last three samples is low.
  always @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (env_ready && rst_sampled[inst] !== 3'b111) check_reset_outputs(inst);
      rst_sampled[inst] <= {rst_sampled[inst][1:0], inst_rst_n[inst]};
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh debt against its limits
  // ---------------------------------------------------------------------------
  // The channel's interval timer may run up to one unit out of phase with the
  // controller's, so one unit of slack is allowed.
  localparam int DEBT_SLACK = 1;

  always @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (!debt_check[inst] || inst_rst_n[inst] !== 1'b1) continue;
      if (chan_debt[inst] > debt_peak[inst]) debt_peak[inst] = chan_debt[inst];
      if (chan_debt[inst] > debt_high[inst] + DEBT_SLACK ||
          chan_debt[inst] < -debt_low[inst] - DEBT_SLACK)
        lx_error($sformatf(
                 "i%0d refresh debt %0d outside -%0d..%0d",
                 inst,
                 chan_debt[inst],
                 debt_low[inst],
                 debt_high[inst]
                 ));
    end
  end

  // ---------------------------------------------------------------------------
  // PHY command counts and trace
  // ---------------------------------------------------------------------------
  typedef struct {
    longint  time_ps;
    longint  cycle;
    int      phase;
    lx_cmd_e cmd;
    int      bank;
    int      addr;
    bit      bl32;
    int      mr_addr;
    int      mr_data;
  } cmd_rec_t;

  longint   cmd_count     [NUM_INST] [16];
  longint   pair_cycles   [NUM_INST];
  longint   data_phases   [NUM_INST];
  longint   last_data_time[NUM_INST];
  bit       trace_on      [NUM_INST];
  cmd_rec_t trace         [NUM_INST] [ $];

  function automatic void clear_counts(int inst);
    for (int code = 0; code < 16; code++) cmd_count[inst][code] = 0;
    pair_cycles[inst] = 0;
    data_phases[inst] = 0;
    trace[inst].delete();
  endfunction

  always @(posedge clk) begin
    cmd_rec_t rec;
    int       issued;
    if (env_ready) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (inst_rst_n[inst] !== 1'b1) continue;
        issued = 0;
        for (int phase = 0; phase < NUM_PHASES; phase++) begin
          if (phy_wrdata_en[inst][phase] === 1'b1 || phy_rddata_valid[inst][phase] === 1'b1) begin
            data_phases[inst]++;
            last_data_time[inst] = lx_now();
          end
          if (phy_cmd[inst][phase] == CMD_NOP) continue;
          issued++;
          cmd_count[inst][phy_cmd[inst][phase]]++;
          if (trace_on[inst]) begin
            rec.time_ps = lx_now() + longint'(period_ps * phase / NUM_PHASES);
            rec.cycle   = cycle;
            rec.phase   = phase;
            rec.cmd     = lx_cmd_e'(phy_cmd[inst][phase]);
            rec.bank    = int'(phy_cmd_bank[inst][phase]);
            rec.addr    = int'(phy_cmd_addr[inst][phase]);
            rec.bl32    = phy_cmd_bl32[inst][phase];
            rec.mr_addr = int'(phy_mr_addr[inst][phase]);
            rec.mr_data = int'(phy_mr_data[inst][phase]);
            trace[inst].push_back(rec);
          end
        end
        if (issued > 1) pair_cycles[inst]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Self-refresh entries
  // ---------------------------------------------------------------------------
  lx_pwr_e power_seen    [NUM_INST];
  longint  sre_time      [NUM_INST] [$];
  int      sre_debt      [NUM_INST] [$];
  longint  park_data_time[NUM_INST];
  longint  park_phases   [NUM_INST];
  longint  request_phases[NUM_INST];
  longint  request_time  [NUM_INST];

  function automatic bit in_self_refresh(lx_pwr_e state);
    return state == PWR_SR || state == PWR_SRPD;
  endfunction

  always @(posedge clk) begin
    if (env_ready) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (in_self_refresh(chan_power[inst]) && !in_self_refresh(power_seen[inst])) begin
          sre_time[inst].push_back(lx_now());
          sre_debt[inst].push_back(chan_debt[inst]);
          park_data_time[inst] = last_data_time[inst];
          park_phases[inst]    = data_phases[inst];
        end
        power_seen[inst] = chan_power[inst];
      end
    end
  end

  function automatic void mark_request(int inst);
    for (int other = 0; other < NUM_INST; other++) request_phases[other] = data_phases[other];
  endfunction

  // Data-bus share of the drain, from the request to self-refresh entry
  function automatic real drain_share(int inst, int point);
    real cycles;
    cycles = real'(park_data_time[inst] - request_time[LEADER]) / real'(CLK_PERIOD_PS[point]);
    if (cycles <= 0.0) return 0.0;
    return real'(park_phases[inst] - request_phases[inst]) / (NUM_PHASES * cycles);
  endfunction

  // ---------------------------------------------------------------------------
  // Channel model access
  // ---------------------------------------------------------------------------
  typedef enum int {
    FAULT_MISSING,
    FAULT_LATE,
    FAULT_STRAY
  } fault_e;

  function automatic void chan_configure(int inst);
    lx_fw_seq fw = fws[inst];
    if (inst == LEADER) begin
      g_inst[0].u_chan.set_refresh(3'(fw.ref_rate), fw.ref_postpone, fw.ref_pullin, DEBT_SLACK);
      g_inst[0].u_chan.set_spdesc(SP_ADDR, SP_WR_BIT, SP_OP_BIT);
      g_inst[0].u_change_mon.configure(fw.ref_postpone, fw.ref_pullin, fw.ref_rate,
                                       fw.ref_all_bank);
    end else begin
      g_inst[1].u_chan.set_refresh(3'(fw.ref_rate), fw.ref_postpone, fw.ref_pullin, DEBT_SLACK);
      g_inst[1].u_chan.set_spdesc(SP_ADDR, SP_WR_BIT, SP_OP_BIT);
      g_inst[1].u_change_mon.configure(fw.ref_postpone, fw.ref_pullin, fw.ref_rate,
                                       fw.ref_all_bank);
    end
  endfunction

  function automatic void chan_start_refresh(int inst);
    if (inst == LEADER) g_inst[0].u_chan.start_refresh();
    else g_inst[1].u_chan.start_refresh();
  endfunction

  function automatic void chan_inject(int inst, fault_e fault);
    if (inst == LEADER) begin
      case (fault)
        FAULT_MISSING: g_inst[0].u_chan.inject_read_missing();
        FAULT_LATE:    g_inst[0].u_chan.inject_read_late(RD_WINDOW + 2);
        default:       g_inst[0].u_chan.inject_read_stray();
      endcase
    end else begin
      case (fault)
        FAULT_MISSING: g_inst[1].u_chan.inject_read_missing();
        FAULT_LATE:    g_inst[1].u_chan.inject_read_late(RD_WINDOW + 2);
        default:       g_inst[1].u_chan.inject_read_stray();
      endcase
    end
  endfunction

  function automatic void chan_window(int inst, bit open);
    if (inst == LEADER) begin
      if (open) g_inst[0].u_chan.window_start();
      else g_inst[0].u_chan.window_stop();
    end else begin
      if (open) g_inst[1].u_chan.window_start();
      else g_inst[1].u_chan.window_stop();
    end
  endfunction

  function automatic real chan_utilization(int inst);
    return (inst == LEADER) ? g_inst[0].u_chan.utilization() : g_inst[1].u_chan.utilization();
  endfunction

  function automatic real chan_act_gap(int inst);
    return (inst == LEADER) ? g_inst[0].u_chan.mean_act_gap_ck() :
        g_inst[1].u_chan.mean_act_gap_ck();
  endfunction

  function automatic void chan_trace(int inst, bit enable);
    if (inst == LEADER) begin
      g_inst[0].u_chan.trace_clear();
      g_inst[0].u_chan.trace_enable(enable);
    end else begin
      g_inst[1].u_chan.trace_clear();
      g_inst[1].u_chan.trace_enable(enable);
    end
  endfunction

  function automatic void chan_trace_print(int inst, real start_ps, real stop_ps);
    if (inst == LEADER) g_inst[0].u_chan.trace_print(start_ps / 1000.0, stop_ps / 1000.0);
    else g_inst[1].u_chan.trace_print(start_ps / 1000.0, stop_ps / 1000.0);
  endfunction

  function automatic int chan_trace_size(int inst);
    return (inst == LEADER) ? g_inst[0].u_chan.trace_size() : g_inst[1].u_chan.trace_size();
  endfunction

  function automatic void chan_trace_entry(int inst, int index, output real time_ps,
                                           output real need_ns, output int cmd, output int mr_addr,
                                           output real tck_ps);
    if (inst == LEADER) begin
      time_ps = g_inst[0].u_chan.trace[index].ps;
      need_ns = g_inst[0].u_chan.trace[index].need_ns;
      cmd     = int'(g_inst[0].u_chan.trace[index].cmd);
      mr_addr = int'(g_inst[0].u_chan.trace[index].mr_addr);
      tck_ps  = g_inst[0].u_chan.trace[index].tck_ps;
    end else begin
      time_ps = g_inst[1].u_chan.trace[index].ps;
      need_ns = g_inst[1].u_chan.trace[index].need_ns;
      cmd     = int'(g_inst[1].u_chan.trace[index].cmd);
      mr_addr = int'(g_inst[1].u_chan.trace[index].mr_addr);
      tck_ps  = g_inst[1].u_chan.trace[index].tck_ps;
    end
  endfunction

  function automatic void chan_dly_delay(int min_cycles, int max_cycles);
    g_inst[0].u_chan.set_dly_delay(min_cycles, max_cycles);
    g_inst[1].u_chan.set_dly_delay(min_cycles, max_cycles);
  endfunction

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint progress_mark = 0;
  longint progress_cycle = 0;

  function automatic longint progress();
    longint total = 0;
    for (int inst = 0; inst < NUM_INST; inst++)
    for (int port = 0; port < NUM_PORTS; port++)
    total += masters[inst][port].aw_accepts + masters[inst][port].ar_accepts +
                 masters[inst][port].read_beats + masters[inst][port].writes_done;
    return total;
  endfunction

  function automatic int pending_all();
    int total = 0;
    for (int inst = 0; inst < NUM_INST; inst++)
    for (int port = 0; port < NUM_PORTS; port++) total += masters[inst][port].pending();
    return total;
  endfunction

  always @(posedge clk) begin
    if (env_ready) begin
      if (cycle > max_cycles) begin
        lx_error($sformatf("watchdog: %0d cycles passed", max_cycles));
        end_test();
      end
      if (progress() != progress_mark || pending_all() == 0) begin
        progress_mark  = progress();
        progress_cycle = cycle;
      end else if (cycle - progress_cycle > stall_limit) begin
        lx_error($sformatf(
                 "watchdog: no AXI progress for %0d cycles with %0d bursts pending",
                 stall_limit,
                 pending_all()
                 ));
        report_pending();
        end_test();
      end
    end
  end

  function automatic void report_pending();
    for (int inst = 0; inst < NUM_INST; inst++)
    for (int port = 0; port < NUM_PORTS; port++)
    if (masters[inst][port].pending() != 0)
      $display(
          "  i%0d p%0d: %0d writes and %0d reads open, %0d AW and %0d AR queued, %0d AW and %0d AR accepted, %0d W bursts unsent",
          inst,
          port,
          masters[inst][port].writes_open,
          masters[inst][port].reads_open,
          masters[inst][port].aw_queue.size(),
          masters[inst][port].ar_queue.size(),
          masters[inst][port].accepted_count(
              1'b1
          ),
          masters[inst][port].accepted_count(
              1'b0
          ),
          masters[inst][port].w_queue.size()
      );
  endfunction

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Traffic, image and DVFS request of an instance whose reset starts
  task automatic drop_instance(int inst);
    debt_check[inst] = 1'b0;
    refs[inst].clear();
    dvfs_req[inst] <= 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      masters[inst][port].enabled = 1'b0;
      masters[inst][port].flush();
    end
  endtask

  // Holds reset for some cycles. Everything in flight is dropped and the
  // system restores the boot clock and voltage before release.
  task automatic reset_dut(int cycles = 16, int boot_point = 0);
    @(posedge clk);
    rst_n <= 1'b0;
    for (int inst = 0; inst < NUM_INST; inst++) drop_instance(inst);

    // A lower boot voltage waits for the slower clock, which starts at the
    // next edge, because the PMIC model flags a clock too fast for its code.
    if (PMIC_CODE[boot_point] >= pmic_vcode) u_pmic.set_boot(PMIC_CODE[boot_point]);
    u_clkc.set_boot(CLK_SEL[boot_point]);
    wait_cycles(cycles);
    u_pmic.set_boot(PMIC_CODE[boot_point]);
    rst_n <= 1'b1;
  endtask

  // Holds one instance in reset while the other runs on. Only that
  // instance's traffic and image are dropped, and the clock and the voltage
  // stay as they are.
  task automatic reset_one(int inst, int cycles = 16);
    @(posedge clk);
    reset_hold[inst] <= 1'b1;
    drop_instance(inst);
    wait_cycles(cycles);
    reset_hold[inst] <= 1'b0;
  endtask

  // Brings up the given instances in parallel and enables their masters
  task automatic bring_up(bit [NUM_INST-1:0] which, int boot_point = 0);
    fork
      if (which[LEADER]) begin
        chan_configure(LEADER);
        fws[LEADER].bring_up(boot_point);
        chan_start_refresh(LEADER);
      end
      if (which[FOLLOWER]) begin
        chan_configure(FOLLOWER);
        fws[FOLLOWER].bring_up(boot_point);
        chan_start_refresh(FOLLOWER);
      end
    join
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (!which[inst]) continue;
      debt_high[inst]  = fws[inst].ref_postpone;
      debt_low[inst]   = fws[inst].ref_pullin;
      debt_check[inst] = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) masters[inst][port].enabled = 1'b1;
    end
  endtask

  // Standard start: roles, reset, bring-up at the 3200 MT/s point
  task automatic start(lx_role_e role0, lx_role_e role1, bit [NUM_INST-1:0] which);
    role[LEADER]   = role0;
    role[FOLLOWER] = role1;
    reset_dut();
    wait_cycles(2);
    bring_up(which, 0);
  endtask

  // Keeps a master busy with count bursts, at most window open at a time
  task automatic traffic(int inst, int port, lx_traffic gen, int count, int window = 16);
    lx_axi_master master = masters[inst][port];
    for (int n = 0; n < count; n++) begin
      while (master.pending() >= window) @(posedge clk);
      master.push(gen.make($urandom_range(99) >= gen.read_pct));
    end
  endtask

  task automatic wait_idle(bit [NUM_INST-1:0] which, longint limit = 400000);
    longint begin_cycle = cycle;
    forever begin
      bit busy = 1'b0;
      for (int inst = 0; inst < NUM_INST; inst++)
      for (int port = 0; port < NUM_PORTS; port++)
      if (which[inst] && !masters[inst][port].idle()) busy = 1'b1;
      if (!busy) return;
      if (cycle - begin_cycle > limit) begin
        lx_error($sformatf("bursts still open after %0d cycles", limit));
        report_pending();
        return;
      end
      @(posedge clk);
    end
  endtask

  // +READY_PCT and +IDLE_PCT replace the test's values, for the seeded regression
  function automatic void set_backpressure(int inst, int ready_pct, int idle_pct);
    int plus_ready;
    int plus_idle;
    if ($value$plusargs("READY_PCT=%d", plus_ready)) ready_pct = plus_ready;
    if ($value$plusargs("IDLE_PCT=%d", plus_idle)) idle_pct = plus_idle;
    for (int port = 0; port < NUM_PORTS; port++) begin
      masters[inst][port].bready_pct  = ready_pct;
      masters[inst][port].rready_pct  = ready_pct;
      masters[inst][port].aw_idle_pct = idle_pct;
      masters[inst][port].w_idle_pct  = idle_pct;
      masters[inst][port].ar_idle_pct = idle_pct;
    end
  endfunction

  // Register access by instance number
  task automatic reg_read(int inst, bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    apbs[inst].read(addr, data);
  endtask

  task automatic reg_write(int inst, bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    apbs[inst].write(addr, data);
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // With +TRACE the channel traces run throughout and their last stretch is
  // printed at the end, for debugging only.
  function automatic void print_traces();
    real stop_ns = real'(lx_now()) / 1000.0;
    real start_ns = stop_ns - 3000.0;
    int  from_ns;
    if (!$test$plusargs("TRACE")) return;
    if ($value$plusargs("TRACE_FROM=%d", from_ns)) begin
      start_ns = real'(from_ns);
      stop_ns  = start_ns + 5000.0;
    end
    g_inst[0].u_chan.trace_print(start_ns, stop_ns);
    g_inst[1].u_chan.trace_print(start_ns, stop_ns);
  endfunction

  function automatic void end_test();
    longint checked = 0;
    print_traces();
    g_inst[0].u_change_mon.finish();
    g_inst[1].u_change_mon.finish();
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (chan_errors[inst] != 0)
        lx_error($sformatf("channel model %0d counted %0d rule violations", inst, chan_errors[inst]
                 ));
      checked += refs[inst].reads_checked + refs[inst].writes_checked;
      $display(
          "i%0d: %0d reads and %0d writes checked, %0d bytes compared, %0d unknown, %0d refresh",
          inst, refs[inst].reads_checked, refs[inst].writes_checked, refs[inst].bytes_checked,
          refs[inst].bytes_unknown, cmd_count[inst][CMD_REFPB] + cmd_count[inst][CMD_REFAB]);
    end
    for (int inst = 0; inst < NUM_INST; inst++) begin
      lx_cover($sformatf("i%0d_command_pairs", inst), pair_cycles[inst]);
      for (int code = 1; code <= int'(CMD_PDX); code++) begin
        lx_cmd_e cmd = lx_cmd_e'(code);
        if (cmd_count[inst][code] != 0)
          lx_cover($sformatf("i%0d_%s", inst, cmd.name()), cmd_count[inst][code]);
      end
    end
    lx_cover_report();
    if (pmic_errors != 0) lx_error($sformatf("PMIC model counted %0d errors", pmic_errors));
    if (clkc_errors != 0) lx_error($sformatf("clock model counted %0d errors", clkc_errors));
    if (checked == 0) lx_error("no transaction was checked");
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
      return;
    end
    $display("TEST FAILED: %0d errors", error_count);
    $fatal(1, "test %s failed", test_name);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "lx_tests_traffic.svh"
  `include "lx_tests_control.svh"
  `include "lx_tests_perf.svh"
  `include "lx_tests_dvfs.svh"
  `include "lx_tests_power.svh"
  `include "lx_tests_standalone.svh"
  `include "lx_tests_corners.svh"
  `include "lx_tests_clock.svh"

  // Each test runs in a process of its own, because Verilator inlines every
  // task into its caller and a single process calling all the tests became
  // one C++ function of over 100,000 lines, which took most of the build.
  bit test_started = 1'b0;
  bit test_known = 1'b0;

  initial begin
    rst_n = 1'b0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      reset_hold[inst] = 1'b0;
      trace_on[inst]   = 1'b0;
    end
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    stall_limit = 60000;
    #1;
    build_env();
    if ($test$plusargs("TRACE")) begin
      g_inst[0].u_chan.trace_enable(1'b1);
      g_inst[1].u_chan.trace_enable(1'b1);
    end
    for (int inst = 0; inst < NUM_INST; inst++) clear_counts(inst);
    $display("test %s", test_name);
    test_started = 1'b1;
    #1;
    if (!test_known) begin
      lx_error($sformatf("unknown test %s", test_name));
      end_test();
    end
  end

`define LX_TEST(NAME, CALL) \
  initial begin \
    wait (test_started); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      CALL; \
      end_test(); \
    end \
  end

  `LX_TEST("random",                test_random())
  `LX_TEST("same_address",          test_same_address())
  `LX_TEST("id_order",              test_id_order())
  `LX_TEST("rmw_one_bank",          test_rmw_one_bank())
  `LX_TEST("starve",                test_starve())
  `LX_TEST("same_cycle",            test_same_cycle())
  `LX_TEST("refresh_reads",         test_refresh_reads())
  `LX_TEST("strobes",               test_strobes())
  `LX_TEST("errors",                test_errors())
  `LX_TEST("reset",                 test_reset())
  `LX_TEST("fw_mr",                 test_fw_mr())
  `LX_TEST("util_rd",               test_util(UTIL_RD))
  `LX_TEST("util_mix",              test_util(UTIL_MIX))
  `LX_TEST("util_seq",              test_util(UTIL_SEQ))
  `LX_TEST("dvfs_basic",            test_dvfs_basic())
  `LX_TEST("dvfs_abort",            test_dvfs_abort())
  `LX_TEST("dvfs_refresh_limit",    test_dvfs_refresh_limit())
  `LX_TEST("dvfs_corner",           test_dvfs_corner())
  `LX_TEST("dvfs_overhead",         test_dvfs_overhead())
  `LX_TEST("dvfs_stress",           test_dvfs_stress())
  `LX_TEST("urgency_toggle",        test_urgency_toggle())
  `LX_TEST("power_bursty",          test_power_bursty())
  `LX_TEST("power_wake",            test_power_wake())
  `LX_TEST("power_mr",              test_power_mr())
  `LX_TEST("power_change",          test_power_change())
  `LX_TEST("power_refresh_limits",  test_power_refresh_limits())
  `LX_TEST("dvfs_fatal",            test_dvfs_fatal())
  `LX_TEST("dvfs_abort_steps",      test_dvfs_abort_steps())
  `LX_TEST("dvfs_edit_abort",       test_dvfs_edit_abort())
  `LX_TEST("dvfs_current",          test_dvfs_current())
  `LX_TEST("dvfs_peer",             test_dvfs_peer())
  `LX_TEST("dvfs_park_abort",       test_dvfs_park_abort())
  `LX_TEST("dvfs_reset_steps",      test_dvfs_reset_steps())
  `LX_TEST("dvfs_standalone_abort", test_dvfs_standalone_abort())
  `LX_TEST("fw_mr_x4",              test_fw_mr_x4())
  `LX_TEST("power_reset",           test_power_reset())
  `LX_TEST("dvfs_fast_clock",       test_dvfs_fast_clock())
  `LX_TEST("power_slots",           test_power_slots())
  `LX_TEST("dvfs_reset_one",        test_dvfs_reset_one())
  `LX_TEST("init_txp",              test_init_txp())
  `LX_TEST("power_srx_refresh",     test_power_srx_refresh())

`undef LX_TEST

endmodule

`default_nettype wire
