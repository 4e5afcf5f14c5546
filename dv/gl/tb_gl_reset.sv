// =============================================================================
// tb_gl_reset.sv : netlist control outputs known after reset
// =============================================================================

`timescale 1ps / 1ps

module tb_gl_reset;
  import lx_pkg::*;

  localparam int HALF_PERIOD_PS = 1250;
  localparam int RESET_CYCLES = 2;
  localparam int HELD_CYCLES = 2;
  localparam int CHECK_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n;

  always #(HALF_PERIOD_PS) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Inputs, idle and known
  // ---------------------------------------------------------------------------
  logic [ NUM_PORTS-1:0][    AXI_ID_W-1:0] awid;
  logic [ NUM_PORTS-1:0][  AXI_ADDR_W-1:0] awaddr;
  logic [ NUM_PORTS-1:0][   AXI_LEN_W-1:0] awlen;
  logic [ NUM_PORTS-1:0][             2:0] awsize;
  logic [ NUM_PORTS-1:0][             1:0] awburst;
  logic [ NUM_PORTS-1:0]                   awlock;
  logic [ NUM_PORTS-1:0][             3:0] awcache;
  logic [ NUM_PORTS-1:0][             2:0] awprot;
  logic [ NUM_PORTS-1:0][             3:0] awqos;
  logic [ NUM_PORTS-1:0]                   awvalid;
  logic [ NUM_PORTS-1:0][  AXI_DATA_W-1:0] wdata;
  logic [ NUM_PORTS-1:0][  AXI_STRB_W-1:0] wstrb;
  logic [ NUM_PORTS-1:0]                   wlast;
  logic [ NUM_PORTS-1:0]                   wvalid;
  logic [ NUM_PORTS-1:0]                   bready;
  logic [ NUM_PORTS-1:0][    AXI_ID_W-1:0] arid;
  logic [ NUM_PORTS-1:0][  AXI_ADDR_W-1:0] araddr;
  logic [ NUM_PORTS-1:0][   AXI_LEN_W-1:0] arlen;
  logic [ NUM_PORTS-1:0][             2:0] arsize;
  logic [ NUM_PORTS-1:0][             1:0] arburst;
  logic [ NUM_PORTS-1:0]                   arlock;
  logic [ NUM_PORTS-1:0][             3:0] arcache;
  logic [ NUM_PORTS-1:0][             2:0] arprot;
  logic [ NUM_PORTS-1:0][             3:0] arqos;
  logic [ NUM_PORTS-1:0]                   arvalid;
  logic [ NUM_PORTS-1:0]                   rready;

  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata;
  logic [NUM_PHASES-1:0]                   phy_rddata_valid;

  initial begin
    awid             = '0;
    awaddr           = '0;
    awlen            = '0;
    awsize           = '0;
    awburst          = '0;
    awlock           = '0;
    awcache          = '0;
    awprot           = '0;
    awqos            = '0;
    awvalid          = '0;
    wdata            = '0;
    wstrb            = '0;
    wlast            = '0;
    wvalid           = '0;
    bready           = '1;
    arid             = '0;
    araddr           = '0;
    arlen            = '0;
    arsize           = '0;
    arburst          = '0;
    arlock           = '0;
    arcache          = '0;
    arprot           = '0;
    arqos            = '0;
    arvalid          = '0;
    rready           = '1;
    phy_rddata       = '0;
    phy_rddata_valid = '0;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic [ NUM_PORTS-1:0]                   awready;
  logic [ NUM_PORTS-1:0]                   wready;
  logic [ NUM_PORTS-1:0][    AXI_ID_W-1:0] bid;
  logic [ NUM_PORTS-1:0][             1:0] bresp;
  logic [ NUM_PORTS-1:0]                   bvalid;
  logic [ NUM_PORTS-1:0]                   arready;
  logic [ NUM_PORTS-1:0][    AXI_ID_W-1:0] rid;
  logic [ NUM_PORTS-1:0][  AXI_DATA_W-1:0] rdata;
  logic [ NUM_PORTS-1:0][             1:0] rresp;
  logic [ NUM_PORTS-1:0]                   rlast;
  logic [ NUM_PORTS-1:0]                   rvalid;
  logic [APB_DATA_W-1:0]                   prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic                                    irq_event;
  logic                                    irq_error;
  logic                                    dvfs_ack;
  logic [           5:0]                   dvfs_status;
  logic                                    pmic_req;
  logic [           7:0]                   pmic_vsel;
  logic                                    clkc_req;
  logic [           7:0]                   clkc_sel;
  logic                                    peer_req;
  logic [   POINT_W-1:0]                   peer_point;
  logic                                    peer_tag;
  logic [           1:0]                   peer_cmd;
  logic                                    peer_park;
  logic                                    peer_done;
  logic [NUM_PHASES-1:0][             3:0] phy_cmd;
  logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank;
  logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr;
  logic [NUM_PHASES-1:0]                   phy_cmd_bl32;
  logic [NUM_PHASES-1:0]                   phy_cmd_masked;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata;
  logic [NUM_PHASES-1:0]                   phy_wrdata_en;
  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask;
  logic                                    phy_dram_reset_n;
  logic                                    phy_dly_req;
  logic                                    phy_dly_we;
  logic [ DLY_IDX_W-1:0]                   phy_dly_idx;
  logic [    CODE_W-1:0]                   phy_dly_wdata;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  lx_dmc u_dmc (
      .clk             (clk),
      .rst_n           (rst_n),
      .s0_awid         (awid[0]),
      .s0_awaddr       (awaddr[0]),
      .s0_awlen        (awlen[0]),
      .s0_awsize       (awsize[0]),
      .s0_awburst      (awburst[0]),
      .s0_awlock       (awlock[0]),
      .s0_awcache      (awcache[0]),
      .s0_awprot       (awprot[0]),
      .s0_awqos        (awqos[0]),
      .s0_awvalid      (awvalid[0]),
      .s0_awready      (awready[0]),
      .s0_wdata        (wdata[0]),
      .s0_wstrb        (wstrb[0]),
      .s0_wlast        (wlast[0]),
      .s0_wvalid       (wvalid[0]),
      .s0_wready       (wready[0]),
      .s0_bid          (bid[0]),
      .s0_bresp        (bresp[0]),
      .s0_bvalid       (bvalid[0]),
      .s0_bready       (bready[0]),
      .s0_arid         (arid[0]),
      .s0_araddr       (araddr[0]),
      .s0_arlen        (arlen[0]),
      .s0_arsize       (arsize[0]),
      .s0_arburst      (arburst[0]),
      .s0_arlock       (arlock[0]),
      .s0_arcache      (arcache[0]),
      .s0_arprot       (arprot[0]),
      .s0_arqos        (arqos[0]),
      .s0_arvalid      (arvalid[0]),
      .s0_arready      (arready[0]),
      .s0_rid          (rid[0]),
      .s0_rdata        (rdata[0]),
      .s0_rresp        (rresp[0]),
      .s0_rlast        (rlast[0]),
      .s0_rvalid       (rvalid[0]),
      .s0_rready       (rready[0]),
      .s1_awid         (awid[1]),
      .s1_awaddr       (awaddr[1]),
      .s1_awlen        (awlen[1]),
      .s1_awsize       (awsize[1]),
      .s1_awburst      (awburst[1]),
      .s1_awlock       (awlock[1]),
      .s1_awcache      (awcache[1]),
      .s1_awprot       (awprot[1]),
      .s1_awqos        (awqos[1]),
      .s1_awvalid      (awvalid[1]),
      .s1_awready      (awready[1]),
      .s1_wdata        (wdata[1]),
      .s1_wstrb        (wstrb[1]),
      .s1_wlast        (wlast[1]),
      .s1_wvalid       (wvalid[1]),
      .s1_wready       (wready[1]),
      .s1_bid          (bid[1]),
      .s1_bresp        (bresp[1]),
      .s1_bvalid       (bvalid[1]),
      .s1_bready       (bready[1]),
      .s1_arid         (arid[1]),
      .s1_araddr       (araddr[1]),
      .s1_arlen        (arlen[1]),
      .s1_arsize       (arsize[1]),
      .s1_arburst      (arburst[1]),
      .s1_arlock       (arlock[1]),
      .s1_arcache      (arcache[1]),
      .s1_arprot       (arprot[1]),
      .s1_arqos        (arqos[1]),
      .s1_arvalid      (arvalid[1]),
      .s1_arready      (arready[1]),
      .s1_rid          (rid[1]),
      .s1_rdata        (rdata[1]),
      .s1_rresp        (rresp[1]),
      .s1_rlast        (rlast[1]),
      .s1_rvalid       (rvalid[1]),
      .s1_rready       (rready[1]),
      .s2_awid         (awid[2]),
      .s2_awaddr       (awaddr[2]),
      .s2_awlen        (awlen[2]),
      .s2_awsize       (awsize[2]),
      .s2_awburst      (awburst[2]),
      .s2_awlock       (awlock[2]),
      .s2_awcache      (awcache[2]),
      .s2_awprot       (awprot[2]),
      .s2_awqos        (awqos[2]),
      .s2_awvalid      (awvalid[2]),
      .s2_awready      (awready[2]),
      .s2_wdata        (wdata[2]),
      .s2_wstrb        (wstrb[2]),
      .s2_wlast        (wlast[2]),
      .s2_wvalid       (wvalid[2]),
      .s2_wready       (wready[2]),
      .s2_bid          (bid[2]),
      .s2_bresp        (bresp[2]),
      .s2_bvalid       (bvalid[2]),
      .s2_bready       (bready[2]),
      .s2_arid         (arid[2]),
      .s2_araddr       (araddr[2]),
      .s2_arlen        (arlen[2]),
      .s2_arsize       (arsize[2]),
      .s2_arburst      (arburst[2]),
      .s2_arlock       (arlock[2]),
      .s2_arcache      (arcache[2]),
      .s2_arprot       (arprot[2]),
      .s2_arqos        (arqos[2]),
      .s2_arvalid      (arvalid[2]),
      .s2_arready      (arready[2]),
      .s2_rid          (rid[2]),
      .s2_rdata        (rdata[2]),
      .s2_rresp        (rresp[2]),
      .s2_rlast        (rlast[2]),
      .s2_rvalid       (rvalid[2]),
      .s2_rready       (rready[2]),
      .urgent_i        ('0),
      .paddr           ('0),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .pwdata          ('0),
      .pstrb           ('0),
      .pprot           ('0),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq_event_o     (irq_event),
      .irq_error_o     (irq_error),
      .dvfs_req_i      (1'b0),
      .dvfs_point_i    ('0),
      .dvfs_ack_o      (dvfs_ack),
      .dvfs_status_o   (dvfs_status),
      .pmic_req_o      (pmic_req),
      .pmic_vsel_o     (pmic_vsel),
      .pmic_ack_i      (1'b0),
      .pmic_nack_i     (1'b0),
      .clkc_req_o      (clkc_req),
      .clkc_sel_o      (clkc_sel),
      .clkc_ack_i      (1'b0),
      .clkc_nack_i     (1'b0),
      .role_i          ('0),
      .peer_req_o      (peer_req),
      .peer_point_o    (peer_point),
      .peer_tag_o      (peer_tag),
      .peer_cmd_o      (peer_cmd),
      .peer_park_o     (peer_park),
      .peer_done_o     (peer_done),
      .peer_req_i      (1'b0),
      .peer_point_i    ('0),
      .peer_tag_i      (1'b0),
      .peer_cmd_i      ('0),
      .peer_park_i     (1'b0),
      .peer_done_i     (1'b0),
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
      .phy_dram_reset_n(phy_dram_reset_n),
      .phy_dly_req     (phy_dly_req),
      .phy_dly_we      (phy_dly_we),
      .phy_dly_idx     (phy_dly_idx),
      .phy_dly_wdata   (phy_dly_wdata),
      .phy_dly_ack     (1'b0),
      .phy_dly_rdata   ('0),
      .trn_req_i       (1'b0),
      .trn_grant_o     (),
      .trn_revoke_o    (),
      .trn_tab_valid_i (1'b0),
      .trn_tab_ready_o (),
      .trn_tab_idx_i   ('0),
      .trn_tab_code_i  ('0),
      .trn_point_o     (),
      .trn_change_o    (),
      .trn_desc_addr_o (),
      .trn_desc_value_o()
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors = 0;

  task automatic expect_known(string name, logic [63:0] value);
    if ($isunknown(value)) begin
      if (errors < 20) $display("ERROR %0t ps: %s unknown (%b)", $time, name, value);
      errors++;
    end
  endtask

  task automatic expect_low(string name, logic [63:0] value);
    if (value !== '0) begin
      if (errors < 20) $display("ERROR %0t ps: %s not in reset state (%b)", $time, name, value);
      errors++;
    end
  endtask

  // Held in reset state from the first edge that samples rst_n low
  task automatic check_held();
    expect_low("sN_awready", 64'(awready));
    expect_low("sN_wready", 64'(wready));
    expect_low("sN_arready", 64'(arready));
    expect_low("sN_bvalid", 64'(bvalid));
    expect_low("sN_rvalid", 64'(rvalid));
    expect_low("pready", 64'(pready));
    expect_low("dvfs_ack_o", 64'(dvfs_ack));
    expect_low("pmic_req_o", 64'(pmic_req));
    expect_low("clkc_req_o", 64'(clkc_req));
    expect_low("peer outputs", 64'({peer_req, peer_point, peer_tag, peer_cmd, peer_park, peer_done
               }));
    expect_low("phy_dram_reset_n", 64'(phy_dram_reset_n));
    expect_low("phy_cmd", 64'(phy_cmd));
    expect_low("phy_wrdata_en", 64'(phy_wrdata_en));
    expect_low("phy_dly_req", 64'(phy_dly_req));
  endtask

  task automatic check_known();
    expect_known("sN_awready", 64'(awready));
    expect_known("sN_wready", 64'(wready));
    expect_known("sN_arready", 64'(arready));
    expect_known("sN_bvalid", 64'(bvalid));
    expect_known("sN_rvalid", 64'(rvalid));
    expect_known("pready", 64'(pready));
    expect_known("pslverr", 64'(pslverr));
    expect_known("irq_event_o", 64'(irq_event));
    expect_known("irq_error_o", 64'(irq_error));
    expect_known("dvfs_ack_o", 64'(dvfs_ack));
    expect_known("pmic_req_o", 64'(pmic_req));
    expect_known("pmic_vsel_o", 64'(pmic_vsel));
    expect_known("clkc_req_o", 64'(clkc_req));
    expect_known("clkc_sel_o", 64'(clkc_sel));
    expect_known("peer outputs", 64'({peer_req, peer_point, peer_tag, peer_cmd, peer_park, peer_done
                 }));
    expect_known("phy_dram_reset_n", 64'(phy_dram_reset_n));
    expect_known("phy_cmd", 64'(phy_cmd));
    expect_known("phy_wrdata_en", 64'(phy_wrdata_en));
    expect_known("phy_dly_req", 64'(phy_dly_req));
    expect_known("phy_dly_we", 64'(phy_dly_we));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Outputs are sampled mid-cycle. With +NORESET the reset is never applied,
  // which must leave outputs unknown and fail.
  initial begin
    bit no_reset;
    no_reset = $test$plusargs("NORESET");
    rst_n    = no_reset ? 1'b1 : 1'b0;

    if (!no_reset) begin
      @(posedge clk);
      for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
        @(negedge clk);
        check_held();
        @(posedge clk);
      end
      @(negedge clk);
      check_held();
      rst_n = 1'b1;
      for (int cycle = 0; cycle < HELD_CYCLES; cycle++) begin
        @(negedge clk);
        check_held();
      end
    end

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known();
    end

    if (errors == 0) $display("TEST PASSED: control outputs known for %0d cycles", CHECK_CYCLES);
    else $display("TEST FAILED: %0d unknown or wrong output samples", errors);
    $finish;
  end

endmodule
