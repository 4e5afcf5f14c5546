// =============================================================================
// tb_regs.sv : register header test against the package and the registers
// =============================================================================

module tb_regs;
  import lx_pkg::*;

  import "DPI-C" function int regs_count();
  import "DPI-C" function string regs_name(input int index);
  import "DPI-C" function int unsigned regs_value(input int index);

  localparam int SEED = 5;
  localparam int FIELD_ROUNDS = 8;

  logic clk;
  logic rst_n;
  int   errors;
  int   passed;

  initial clk = 1'b0;
  always #5 clk = ~clk;


  function automatic void finish_test();
    $display("regs: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "regs failed");
    end
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 40) finish_test();
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
    else passed++;
  endfunction

  // Watchdog
  // A handshake that never completes would otherwise hang the run, as a
  // planted fault in the delay-code command did. A full run takes about
  // 2,000 cycles.
  initial begin
    repeat (200_000) @(posedge clk);
    fail("watchdog");
    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Register block with stand-ins for the sequencer and the PHY
  // ---------------------------------------------------------------------------
  logic    [APB_ADDR_W-1:0] paddr;
  logic                     psel;
  logic                     penable;
  logic                     pwrite;
  logic    [APB_DATA_W-1:0] pwdata;
  logic    [           3:0] pstrb;
  logic    [APB_DATA_W-1:0] prdata;
  logic                     pready;
  logic                     pslverr;
  logic    [           1:0] role;
  lx_evt_t                  evt;
  logic                     irq_event;
  logic                     irq_error;
  logic                     trn_tab_valid;
  logic                     trn_tab_ready;
  logic    [ DLY_IDX_W-1:0] trn_tab_idx;
  logic    [    CODE_W-1:0] trn_tab_code;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_dly_if dly ();

  lx_optab dut (
      .clk            (clk),
      .rst_in_n       (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (3'b000),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .trn_tab_valid_i(trn_tab_valid),
      .trn_tab_ready_o(trn_tab_ready),
      .trn_tab_idx_i  (trn_tab_idx),
      .trn_tab_code_i (trn_tab_code),
      .role_i         (role),
      .evt_i          (evt),
      .irq_event_o    (irq_event),
      .irq_error_o    (irq_error),
      .cfg            (cfg),
      .seq            (seq),
      .dly            (dly)
  );

  // Delay codes of the PHY, acknowledged a cycle after the request
  logic  [7:0] phy_codes[NUM_DLY];
  logic        dly_ack;
  string       dly_log  [      $];

  assign dly.ack   = dly_ack;
  assign dly.rdata = phy_codes[dly.idx];

  always @(posedge clk) begin
    dly_ack <= dly.req && !dly_ack;
    if (dly.req && !dly_ack && dly.we) begin
      phy_codes[dly.idx] <= dly.wdata;
      dly_log.push_back($sformatf("%0d %02h", dly.idx, dly.wdata));
    end
  end

  // Sequencer pulses seen at the registers
  int         init_pulses;
  int         mr_pulses;
  logic [1:0] boot_seen;
  logic [7:0] mr_addr_seen;
  logic [7:0] mr_data_seen;
  logic       mr_read_seen;
  int         load_dones;
  int         ca_dones;
  int         codes_at_ca;

  always @(posedge clk) begin
    if (seq.fw_init_req) begin
      init_pulses++;
      boot_seen <= seq.fw_boot_point;
    end
    if (seq.fw_mr_req) begin
      mr_pulses++;
      mr_addr_seen <= seq.fw_mr_addr;
      mr_data_seen <= seq.fw_mr_data;
      mr_read_seen <= seq.fw_mr_read;
    end
    if (seq.load_done) load_dones++;
    if (seq.load_ca_done) begin
      ca_dones++;
      codes_at_ca = dly_log.size();
    end
  end

  // A load writes the CA code (kind 0) of each lane first, then the other
  // codes in index order
  function automatic void push_load_order(ref string expected[$], input lx_point_t t);
    for (int i = 0; i < NUM_DLY; i += 4) expected.push_back($sformatf("%0d %02h", i, t.dly[i]));
    for (int i = 0; i < NUM_DLY; i++)
    if (i % 4 != 0) expected.push_back($sformatf("%0d %02h", i, t.dly[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // Header values
  // ---------------------------------------------------------------------------
  int unsigned header[string];
  bit          used  [string];

  function automatic int unsigned hv(input string name);
    if (!header.exists(name)) begin
      fail($sformatf("header lacks %s", name));
      return 0;
    end
    used[name] = 1'b1;
    return header[name];
  endfunction

  function automatic int unsigned shift_of(input string field);
    return hv({field, "_SHIFT"});
  endfunction

  function automatic int unsigned mask_of(input string field);
    return hv({field, "_MASK"});
  endfunction

  function automatic int unsigned field_get(input string field, input int unsigned word);
    return (word & mask_of(field)) >> shift_of(field);
  endfunction

  function automatic int unsigned field_put(input string field, input int unsigned value);
    return (value << shift_of(field)) & mask_of(field);
  endfunction

  function automatic int unsigned field_max(input string field);
    return mask_of(field) >> shift_of(field);
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     input logic [3:0] strobe, output int unsigned rdata, output bit error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'b0000;
    @(negedge clk);
    check(!pready, "PREADY in the setup phase");
    penable = 1'b1;

    // PREADY here is what the first access cycle ends with
    #1;
    check(!pready, "no wait state");
    @(negedge clk);
    waited = 0;
    while (!pready && waited < 8) begin
      @(negedge clk);
      waited++;
    end
    check(pready, $sformatf("no PREADY for 0x%03h", addr));
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input int unsigned addr, input int unsigned value);
    int unsigned ignored;
    bit          error;
    apb(1'b1, addr, value, 4'hf, ignored, error);
    check(!error, $sformatf("PSLVERR on write of 0x%03h", addr));
  endtask

  task automatic read_reg(input int unsigned addr, output int unsigned value);
    bit error;
    apb(1'b0, addr, 0, 4'h0, value, error);
    check(!error, $sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Part 1: constants against the package
  // ---------------------------------------------------------------------------
  int unsigned expected[string];

  task automatic expect_value(input string name, input int unsigned value);
    expected[name] = value;
  endtask

  task automatic build_expected();
    int unsigned tix[string];
    expect_value("LX_REG_ID", REG_ID);
    expect_value("LX_REG_INIT", REG_INIT);
    expect_value("LX_REG_STATE", REG_STATE);
    expect_value("LX_REG_ADDRMAP", REG_ADDRMAP);
    expect_value("LX_REG_QUEUE", REG_QUEUE);
    expect_value("LX_REG_QOS", REG_QOS);
    expect_value("LX_REG_PAGE", REG_PAGE);
    expect_value("LX_REG_REFCTL", REG_REFCTL);
    expect_value("LX_REG_PDCTL", REG_PDCTL);
    expect_value("LX_REG_SRCTL", REG_SRCTL);
    expect_value("LX_REG_INIT_T1", REG_INIT_T1);
    expect_value("LX_REG_INIT_T3", REG_INIT_T3);
    expect_value("LX_REG_INIT_T5", REG_INIT_T5);
    expect_value("LX_REG_SPDESC", REG_SPDESC);
    expect_value("LX_REG_MRCMD", REG_MRCMD);
    expect_value("LX_REG_MRRDATA", REG_MRRDATA);
    expect_value("LX_REG_DLYCMD", REG_DLYCMD);
    expect_value("LX_REG_DLYDATA", REG_DLYDATA);
    expect_value("LX_REG_TO_DRAIN", REG_TO_DRAIN);
    expect_value("LX_REG_TO_HS", REG_TO_HS);
    expect_value("LX_REG_TO_PEER", REG_TO_PEER);
    expect_value("LX_REG_DVFS", REG_DVFS);
    expect_value("LX_REG_IRQ_STATUS", REG_IRQ_STATUS);
    expect_value("LX_REG_IRQ_EVENT_MASK", REG_IRQ_EVENT_MASK);
    expect_value("LX_REG_IRQ_ERROR_MASK", REG_IRQ_ERROR_MASK);
    expect_value("LX_REG_CNT_CHANGE", REG_CNT_CHANGE);
    expect_value("LX_REG_CNT_ABORT", REG_CNT_ABORT);
    expect_value("LX_REG_CNT_REFRESH", REG_CNT_REFRESH);
    expect_value("LX_REG_CNT_RDERR", REG_CNT_RDERR);
    expect_value("LX_ID_VALUE", ID_VALUE);

    // Tables
    expect_value("LX_NUM_POINTS", NUM_POINTS);
    expect_value("LX_TAB_BASE", TAB_BASE);
    expect_value("LX_TAB_STRIDE", TAB_STRIDE);
    for (int n = 0; n < NUM_POINTS; n++) begin
      expect_value($sformatf("LX_TAB(%0d)", n), TAB_BASE + n * TAB_STRIDE);
    end
    tix = '{
        "T_RCD": TIX_RCD,
        "T_RP_PB": TIX_RP_PB,
        "T_RP_AB": TIX_RP_AB,
        "T_RAS": TIX_RAS,
        "T_RRD": TIX_RRD,
        "T_FAW": TIX_FAW,
        "T_PPD": TIX_PPD,
        "T_CCD": TIX_CCD,
        "T_CCDMW": TIX_CCDMW,
        "T_WTR": TIX_WTR,
        "T_RTW": TIX_RTW,
        "T_RTP": TIX_RTP,
        "T_WR": TIX_WR,
        "T_RFC_PB": TIX_RFC_PB,
        "T_RFC_AB": TIX_RFC_AB,
        "T_PBR2PBR": TIX_PBR2PBR,
        "T_MRW": TIX_MRW,
        "T_MRR": TIX_MRR,
        "T_XP": TIX_XP,
        "T_CKE": TIX_CKE,
        "T_SR": TIX_SR,
        "T_XSR": TIX_XSR,
        "T_FC": TIX_FC,
        "RL": TIX_RL,
        "WL": TIX_WL,
        "PHY_RL": TIX_PHY_RL,
        "T_REFI": TIX_REFI
    };
    foreach (tix[name]) expect_value({"LX_TAB_", name}, TAB_TIMING + 4 * tix[name]);
    expect_value("LX_TAB_TCK_PS", TAB_TCK_PS);
    expect_value("LX_TAB_PMIC_CODE", TAB_PMIC_CODE);
    expect_value("LX_TAB_CLK_SEL", TAB_CLK_SEL);
    expect_value("LX_TAB_MR_COUNT", TAB_MR_COUNT);
    expect_value("LX_TAB_T_CKELCK", TAB_T_CKELCK);
    expect_value("LX_TAB_T_CKCKEH", TAB_T_CKCKEH);
    for (int i = 0; i < PRE_MR_MAX; i++) begin
      expect_value($sformatf("LX_TAB_PRE_MR(%0d)", i), TAB_PRE_MR + 4 * i);
    end
    for (int i = 0; i < SW_MR_MAX; i++) begin
      expect_value($sformatf("LX_TAB_SW_MR(%0d)", i), TAB_SW_MR + 4 * i);
    end
    for (int i = 0; i < NUM_DLY; i++)
      expect_value($sformatf("LX_TAB_DLY(%0d)", i), TAB_DLY + 4 * i);
    expect_value("LX_TAB_PRE_MR_MAX", PRE_MR_MAX);
    expect_value("LX_TAB_SW_MR_MAX", SW_MR_MAX);
    expect_value("LX_TAB_NUM_DLY", NUM_DLY);
    expect_value("LX_TAB_TIMING_MASK", (1 << TIM_W) - 1);
    expect_value("LX_TAB_PHY_RL_MASK", (1 << PHYRL_W) - 1);
    expect_value("LX_TAB_T_REFI_MASK", (1 << REFI_W) - 1);
    expect_value("LX_TAB_TCK_PS_MASK", (1 << TCK_PS_W) - 1);
    expect_value("LX_TAB_DLY_MASK", (1 << CODE_W) - 1);
    expect_value("LX_DLY_KIND_CA", DLY_CA);
    expect_value("LX_DLY_KIND_WDQ", DLY_WDQ);
    expect_value("LX_DLY_KIND_RDQ", DLY_RDQ);
    expect_value("LX_DLY_KIND_RGATE", DLY_RGATE);
    for (int lane = 0; lane < 2; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        expect_value($sformatf("LX_DLY_INDEX(%0d, %0d)", lane, kind), lane * 4 + kind);
      end
    end

    // Codes
    expect_value("LX_POWER_ACTIVE", PWR_ACTIVE);
    expect_value("LX_POWER_PD", PWR_PD);
    expect_value("LX_POWER_SR", PWR_SR);
    expect_value("LX_POWER_SRPD", PWR_SRPD);
    expect_value("LX_ROLE_STANDALONE", ROLE_STANDALONE);
    expect_value("LX_ROLE_LEADER", ROLE_LEADER);
    expect_value("LX_ROLE_FOLLOWER", ROLE_FOLLOWER);
    expect_value("LX_RATE_QUARTER", RATE_QUARTER);
    expect_value("LX_RATE_HALF", RATE_HALF);
    expect_value("LX_RATE_ONE", RATE_ONE);
    expect_value("LX_RATE_TWO", RATE_TWO);
    expect_value("LX_RATE_FOUR", RATE_FOUR);
    expect_value("LX_RESULT_NONE", DVFS_NONE);
    expect_value("LX_RESULT_DONE", DVFS_DONE);
    expect_value("LX_RESULT_ABORTED", DVFS_ABORTED);
    expect_value("LX_RESULT_REJECTED", DVFS_REJECTED);
    expect_value("LX_CAUSE_NONE", CAUSE_NONE);
    expect_value("LX_CAUSE_PMIC_NACK", CAUSE_PMIC_NACK);
    expect_value("LX_CAUSE_PMIC_TIMEOUT", CAUSE_PMIC_TIMEOUT);
    expect_value("LX_CAUSE_CLK_NACK", CAUSE_CLK_NACK);
    expect_value("LX_CAUSE_CLK_TIMEOUT", CAUSE_CLK_TIMEOUT);
    expect_value("LX_CAUSE_DRAIN_TIMEOUT", CAUSE_DRAIN_TIMEOUT);
    expect_value("LX_CAUSE_PEER_TIMEOUT", CAUSE_PEER_TIMEOUT);
    expect_value("LX_CAUSE_UNINIT", CAUSE_UNINIT);
    expect_value("LX_CAUSE_FOLLOWER", CAUSE_FOLLOWER);
    expect_value("LX_CAUSE_LEADER_ABORT", CAUSE_PEER_ABORT);
    expect_value("LX_CAUSE_FATAL", CAUSE_FATAL);

    // Status bits
    expect_value("LX_IRQ_INIT_DONE", 1 << ST_INIT_DONE);
    expect_value("LX_IRQ_MR_DONE", 1 << ST_MR_DONE);
    expect_value("LX_IRQ_CHG_DONE", 1 << ST_CHG_DONE);
    expect_value("LX_IRQ_CHG_ABORT", 1 << ST_CHG_ABORT);
    expect_value("LX_IRQ_DECERR", 1 << ST_DECERR);
    expect_value("LX_IRQ_RD_MISSING", 1 << ST_RD_MISSING);
    expect_value("LX_IRQ_RD_UNEXPECTED", 1 << ST_RD_UNEXPECTED);
    expect_value("LX_IRQ_APB_ERR", 1 << ST_APB_ERR);
    expect_value("LX_IRQ_DVFS_REJECT", 1 << ST_DVFS_REJECT);
    expect_value("LX_IRQ_PMIC_NACK", 1 << ST_PMIC_NACK);
    expect_value("LX_IRQ_PMIC_TIMEOUT", 1 << ST_PMIC_TIMEOUT);
    expect_value("LX_IRQ_CLK_NACK", 1 << ST_CLK_NACK);
    expect_value("LX_IRQ_CLK_TIMEOUT", 1 << ST_CLK_TIMEOUT);
    expect_value("LX_IRQ_DRAIN_TIMEOUT", 1 << ST_DRAIN_TIMEOUT);
    expect_value("LX_IRQ_PEER_TIMEOUT", 1 << ST_PEER_TIMEOUT);
    expect_value("LX_IRQ_FATAL", 1 << ST_FATAL);
    expect_value("LX_IRQ_DONE_LATE", 1 << ST_DONE_LATE);
    expect_value("LX_IRQ_EVENT_BITS", ST_EVENT_BITS);
    expect_value("LX_IRQ_ERROR_BITS", ST_ERROR_BITS);

    // Field widths that the package gives
    expect_value("LX_INIT_BOOT_POINT_MASK", (1 << POINT_W) - 1);
    expect_value("LX_STATE_POINT_MASK", ((1 << POINT_W) - 1) << hv("LX_STATE_POINT_SHIFT"));
    expect_value("LX_QUEUE_WM_HIGH_MASK", ((1 << QCNT_W) - 1) << hv("LX_QUEUE_WM_HIGH_SHIFT"));
    expect_value("LX_QUEUE_WM_LOW_MASK", ((1 << QCNT_W) - 1) << hv("LX_QUEUE_WM_LOW_SHIFT"));
    expect_value("LX_QUEUE_AGE_CAP_MASK", ((1 << AGE_W) - 1) << hv("LX_QUEUE_AGE_CAP_SHIFT"));
    expect_value("LX_REFCTL_RATE_MASK", ((1 << RATE_W) - 1) << hv("LX_REFCTL_RATE_SHIFT"));
    expect_value("LX_REFCTL_POSTPONE_MASK", ((1 << LIMIT_W) - 1) << hv("LX_REFCTL_POSTPONE_SHIFT"));
    expect_value("LX_REFCTL_PULLIN_MASK", ((1 << LIMIT_W) - 1) << hv("LX_REFCTL_PULLIN_SHIFT"));
    expect_value("LX_SPDESC_ADDR_MASK", ((1 << MR_W) - 1) << hv("LX_SPDESC_ADDR_SHIFT"));
    expect_value("LX_MRCMD_ADDR_MASK", ((1 << MR_W) - 1) << hv("LX_MRCMD_ADDR_SHIFT"));
    expect_value("LX_MRCMD_VALUE_MASK", ((1 << MR_W) - 1) << hv("LX_MRCMD_VALUE_SHIFT"));
    expect_value("LX_DLYCMD_INDEX_MASK", ((1 << DLY_IDX_W) - 1) << hv("LX_DLYCMD_INDEX_SHIFT"));
    expect_value("LX_DLYCMD_VALUE_MASK", ((1 << CODE_W) - 1) << hv("LX_DLYCMD_VALUE_SHIFT"));
    expect_value("LX_MR_COUNT_PRE_MASK", ((1 << PRE_CNT_W) - 1) << hv("LX_MR_COUNT_PRE_SHIFT"));
    expect_value("LX_MR_COUNT_SW_MASK", ((1 << SW_CNT_W) - 1) << hv("LX_MR_COUNT_SW_SHIFT"));
    expect_value("LX_DVFS_TARGET_MASK", ((1 << POINT_W) - 1) << hv("LX_DVFS_TARGET_SHIFT"));
    expect_value("LX_DVFS_CAUSE_MASK", ((1 << $bits(lx_cause_e)) - 1) << hv("LX_DVFS_CAUSE_SHIFT"));
  endtask

  task automatic compare_constants();
    int count;
    count = regs_count();
    check(count > 0, "header table is empty");
    for (int i = 0; i < count; i++) header[regs_name(i)] = regs_value(i);
    check(header.size() == count, "header names repeat");
    build_expected();
    foreach (expected[name]) begin
      if (!header.exists(name)) begin
        fail($sformatf("header lacks %s", name));
      end else begin
        used[name] = 1'b1;
        if (header[name] != expected[name]) begin
          fail($sformatf(
               "%s is 0x%0h in the header, 0x%0h in the package", name, header[name], expected[name]
               ));
        end else begin
          passed++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Part 2: fields against the register block
  // ---------------------------------------------------------------------------
  function automatic int unsigned gcfg_field(input string register, input string field);
    case (field)
      "LX_ADDRMAP_BRC":      return cfg.gcfg.map_brc;
      "LX_ADDRMAP_BANK_XOR": return cfg.gcfg.map_xor;
      "LX_QUEUE_WM_HIGH":    return cfg.gcfg.wm_high;
      "LX_QUEUE_WM_LOW":     return cfg.gcfg.wm_low;
      "LX_QUEUE_AGE_CAP":    return cfg.gcfg.age_cap;
      "LX_PAGE_IDLE_CLOSE":  return cfg.gcfg.page_idle;
      "LX_REFCTL_ALL_BANK":  return cfg.gcfg.ref_all_bank;
      "LX_REFCTL_RATE":      return cfg.gcfg.ref_rate;
      "LX_REFCTL_POSTPONE":  return cfg.gcfg.ref_postpone;
      "LX_REFCTL_PULLIN":    return cfg.gcfg.ref_pullin;
      "LX_PDCTL_PD_IDLE":    return cfg.gcfg.pd_idle;
      "LX_SRCTL_SR_IDLE":    return cfg.gcfg.sr_idle;
      "LX_SRCTL_SR_EN":      return cfg.gcfg.sr_enable;
      "LX_SPDESC_ADDR":      return cfg.gcfg.sp_addr;
      "LX_SPDESC_WR_BIT":    return cfg.gcfg.sp_wr_bit;
      "LX_SPDESC_OP_BIT":    return cfg.gcfg.sp_op_bit;
      "LX_INIT_T": begin
        if (register == "LX_REG_INIT_T1") return cfg.gcfg.init_t1;
        if (register == "LX_REG_INIT_T3") return cfg.gcfg.init_t3;
        return cfg.gcfg.init_t5;
      end
      "LX_TIMEOUT": begin
        if (register == "LX_REG_TO_DRAIN") return cfg.gcfg.to_drain;
        if (register == "LX_REG_TO_HS") return cfg.gcfg.to_handshake;
        return cfg.gcfg.to_peer;
      end
      default: begin
        fail($sformatf("no configuration field for %s", field));
        return 0;
      end
    endcase
  endfunction

  // Random words through each register, field by field
  task automatic check_config_fields();
    string       fields     [string][$];
    int unsigned word;
    int unsigned back;
    int unsigned union_mask;
    fields["LX_REG_ADDRMAP"] = '{"LX_ADDRMAP_BRC", "LX_ADDRMAP_BANK_XOR"};
    fields["LX_REG_QUEUE"] = '{"LX_QUEUE_WM_HIGH", "LX_QUEUE_WM_LOW", "LX_QUEUE_AGE_CAP"};
    fields["LX_REG_PAGE"] = '{"LX_PAGE_IDLE_CLOSE"};
    fields["LX_REG_REFCTL"] = '{
        "LX_REFCTL_ALL_BANK",
        "LX_REFCTL_RATE",
        "LX_REFCTL_POSTPONE",
        "LX_REFCTL_PULLIN"
    };
    fields["LX_REG_PDCTL"] = '{"LX_PDCTL_PD_IDLE"};
    fields["LX_REG_SRCTL"] = '{"LX_SRCTL_SR_IDLE", "LX_SRCTL_SR_EN"};
    fields["LX_REG_SPDESC"] = '{"LX_SPDESC_ADDR", "LX_SPDESC_WR_BIT", "LX_SPDESC_OP_BIT"};
    fields["LX_REG_INIT_T1"] = '{"LX_INIT_T"};
    fields["LX_REG_INIT_T3"] = '{"LX_INIT_T"};
    fields["LX_REG_INIT_T5"] = '{"LX_INIT_T"};
    fields["LX_REG_TO_DRAIN"] = '{"LX_TIMEOUT"};
    fields["LX_REG_TO_HS"] = '{"LX_TIMEOUT"};
    fields["LX_REG_TO_PEER"] = '{"LX_TIMEOUT"};
    foreach (fields[register]) begin
      for (int round = 0; round < FIELD_ROUNDS; round++) begin
        word = (round == 0) ? 32'hffff_ffff : $urandom;
        write_reg(hv(register), word);
        read_reg(hv(register), back);
        union_mask = 0;
        foreach (fields[register][i]) begin
          string field;
          field = fields[register][i];
          union_mask |= mask_of(field);
          check(gcfg_field(register, field) == field_get(field, word), $sformatf(
                "%s: configuration 0x%0h, written 0x%0h",
                field,
                gcfg_field(
                    register, field
                ),
                field_get(
                    field, word
                )
                ));
          check(field_get(field, back) == field_get(field, word), $sformatf("%s read back", field));
        end
        check((back & ~union_mask) == 0, $sformatf("%s reserved bits read 0x%08h", register, back));
      end
    end

    // QoS levels, one field per port
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      word = $urandom;
      write_reg(hv("LX_REG_QOS"), word);
      for (int port = 0; port < NUM_PORTS; port++) begin
        int unsigned level;
        level = (word & hv($sformatf("LX_QOS_PORT_MASK(%0d)", port))) >>
            hv($sformatf("LX_QOS_PORT_SHIFT(%0d)", port));
        check(cfg.gcfg.qos[port] == QOS_W'(level), $sformatf("QoS level of port %0d", port));
      end
    end
  endtask

  task automatic check_reset_values();
    int unsigned word;
    read_reg(hv("LX_REG_QUEUE"), word);
    check(field_get("LX_QUEUE_WM_HIGH", word) == hv("LX_QUEUE_WM_HIGH_RESET"
          ) && cfg.gcfg.wm_high == QCNT_W'(hv("LX_QUEUE_WM_HIGH_RESET")), "WM_HIGH reset");
    check(field_get("LX_QUEUE_WM_LOW", word) == hv("LX_QUEUE_WM_LOW_RESET"), "WM_LOW reset");
    check(field_get("LX_QUEUE_AGE_CAP", word) == hv("LX_QUEUE_AGE_CAP_RESET"), "AGE_CAP reset");
    read_reg(hv("LX_REG_PAGE"), word);
    check(field_get("LX_PAGE_IDLE_CLOSE", word) == hv("LX_PAGE_IDLE_CLOSE_RESET"), "PAGE reset");
    read_reg(hv("LX_REG_REFCTL"), word);
    check(field_get("LX_REFCTL_RATE", word) == hv("LX_REFCTL_RATE_RESET") && field_get(
          "LX_REFCTL_POSTPONE", word) == hv("LX_REFCTL_POSTPONE_RESET") && field_get(
          "LX_REFCTL_PULLIN", word) == hv("LX_REFCTL_PULLIN_RESET") && field_get(
          "LX_REFCTL_ALL_BANK", word) == 0, "REFCTL reset");
    read_reg(hv("LX_REG_SPDESC"), word);
    check(field_get("LX_SPDESC_ADDR", word) == hv("LX_SPDESC_ADDR_RESET") && field_get(
          "LX_SPDESC_WR_BIT", word) == hv("LX_SPDESC_WR_BIT_RESET") && field_get(
          "LX_SPDESC_OP_BIT", word) == hv("LX_SPDESC_OP_BIT_RESET"), "SPDESC reset");
    read_reg(hv("LX_REG_PDCTL"), word);
    check(word == 0, "PDCTL reset");
    read_reg(hv("LX_REG_ID"), word);
    check(word == hv("LX_ID_VALUE"), "ID value");
  endtask

  // ---------------------------------------------------------------------------
  // Firmware commands, state and status
  // ---------------------------------------------------------------------------
  task automatic check_commands();
    int unsigned word;
    int          earlier;

    // INIT
    earlier = init_pulses;
    write_reg(hv("LX_REG_INIT"), field_put("LX_INIT_BOOT_POINT", 2) | field_put("LX_INIT_START", 1
              ));
    cycles(2);
    check(init_pulses == earlier + 1 && boot_seen == 2, "INIT.START pulse");
    read_reg(hv("LX_REG_INIT"), word);
    check(field_get("LX_INIT_START", word) == 0 && field_get("LX_INIT_BOOT_POINT", word) == 2,
          "INIT read back");

    // MRCMD, then a GO while busy
    earlier = mr_pulses;
    write_reg(hv("LX_REG_MRCMD"), field_put("LX_MRCMD_ADDR", 8'h2b) | field_put(
              "LX_MRCMD_VALUE", 8'hc4) | field_put("LX_MRCMD_READ", 1) | field_put("LX_MRCMD_GO", 1
              ));
    cycles(2);
    check(
        mr_pulses == earlier + 1 && mr_addr_seen == 8'h2b && mr_data_seen == 8'hc4 && mr_read_seen,
        "MRCMD fields");
    seq.fw_mr_busy = 1'b1;
    read_reg(hv("LX_REG_MRCMD"), word);
    check(field_get("LX_MRCMD_GO", word) == 1 && field_get("LX_MRCMD_ADDR", word) == 8'h2b,
          "MRCMD busy");
    write_reg(hv("LX_REG_MRCMD"), field_put("LX_MRCMD_ADDR", 8'h11) | field_put("LX_MRCMD_GO", 1));
    cycles(2);
    check(mr_pulses == earlier + 1 && seq.fw_mr_addr == 8'h2b, "GO while busy not ignored");
    seq.fw_mr_busy  = 1'b0;
    seq.fw_mrr_data = 8'h9e;
    read_reg(hv("LX_REG_MRRDATA"), word);
    check(field_get("LX_MRRDATA_VALUE", word) == 8'h9e && (word & ~mask_of("LX_MRRDATA_VALUE"
          )) == 0, "MRRDATA");
    read_reg(hv("LX_REG_STATE"), word);
    check(field_get("LX_STATE_MR_BUSY", word) == 0, "MR_BUSY later the command");

    // DLYCMD write then read
    write_reg(hv("LX_REG_DLYCMD"), field_put("LX_DLYCMD_INDEX", 5) | field_put(
              "LX_DLYCMD_VALUE", 8'h3c) | field_put("LX_DLYCMD_WRITE", 1) | field_put(
              "LX_DLYCMD_GO", 1));
    cycles(6);
    check(phy_codes[5] == 8'h3c, "DLYCMD write");
    phy_codes[6] = 8'ha7;
    write_reg(hv("LX_REG_DLYCMD"), field_put("LX_DLYCMD_INDEX", 6) | field_put("LX_DLYCMD_GO", 1));
    cycles(6);
    read_reg(hv("LX_REG_DLYCMD"), word);
    check(field_get("LX_DLYCMD_GO", word) == 0 && field_get("LX_DLYCMD_INDEX", word) == 6,
          "DLYCMD busy cleared");
    read_reg(hv("LX_REG_DLYDATA"), word);
    check(field_get("LX_DLYDATA_VALUE", word) == 8'ha7, "DLYDATA");
  endtask

  task automatic check_state();
    int unsigned word;
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      seq.init_done   = 1'($urandom);
      seq.chg_busy    = 1'($urandom);
      seq.cur_point   = 2'($urandom);
      seq.fsp_op      = 1'($urandom);
      seq.fsp_wr      = 1'($urandom);
      seq.pwr_state   = lx_pwr_e'($urandom);
      seq.fatal       = 1'($urandom);
      seq.init_busy   = 1'($urandom);
      seq.last_target = 2'($urandom);
      seq.last_result = lx_dvfs_result_e'($urandom);
      seq.last_cause  = lx_cause_e'($urandom_range(0, 10));
      role            = 2'($urandom_range(0, 2));
      read_reg(hv("LX_REG_STATE"), word);
      check(field_get("LX_STATE_INIT_DONE", word) == seq.init_done && field_get(
            "LX_STATE_CHANGE_BUSY", word) == seq.chg_busy && field_get("LX_STATE_POINT", word
            ) == seq.cur_point && field_get("LX_STATE_FSP_OP", word) == seq.fsp_op && field_get(
            "LX_STATE_FSP_WR", word) == seq.fsp_wr && field_get("LX_STATE_POWER", word
            ) == seq.pwr_state && field_get("LX_STATE_FATAL", word) == seq.fatal && field_get(
            "LX_STATE_INIT_BUSY", word) == seq.init_busy && field_get("LX_STATE_ROLE", word
            ) == role, $sformatf("STATE 0x%08h", word));
      read_reg(hv("LX_REG_DVFS"), word);
      check(field_get("LX_DVFS_TARGET", word) == seq.last_target && field_get("LX_DVFS_RESULT", word
            ) == seq.last_result && field_get("LX_DVFS_CAUSE", word) == seq.last_cause, $sformatf(
            "DVFS 0x%08h", word));
    end
    seq.chg_busy = 1'b0;
    seq.fatal    = 1'b0;
  endtask

  task automatic pulse_event(input string bit_name);
    @(negedge clk);
    case (bit_name)
      "LX_IRQ_INIT_DONE":     evt.init_done = 1'b1;
      "LX_IRQ_MR_DONE":       evt.mr_done = 1'b1;
      "LX_IRQ_CHG_DONE":      evt.chg_done = 1'b1;
      "LX_IRQ_CHG_ABORT":     evt.chg_abort = 1'b1;
      "LX_IRQ_DECERR":        evt.decerr = 1'b1;
      "LX_IRQ_RD_MISSING":    evt.rd_missing = 1'b1;
      "LX_IRQ_RD_UNEXPECTED": evt.rd_unexpected = 1'b1;
      "LX_IRQ_DVFS_REJECT":   evt.dvfs_reject = 1'b1;
      "LX_IRQ_PMIC_NACK":     evt.pmic_nack = 1'b1;
      "LX_IRQ_PMIC_TIMEOUT":  evt.pmic_timeout = 1'b1;
      "LX_IRQ_CLK_NACK":      evt.clk_nack = 1'b1;
      "LX_IRQ_CLK_TIMEOUT":   evt.clk_timeout = 1'b1;
      "LX_IRQ_DRAIN_TIMEOUT": evt.drain_timeout = 1'b1;
      "LX_IRQ_PEER_TIMEOUT":  evt.peer_timeout = 1'b1;
      "LX_IRQ_FATAL":         evt.fatal = 1'b1;
      "LX_IRQ_DONE_LATE":     evt.done_late = 1'b1;
      default:                fail($sformatf("no event for %s", bit_name));
    endcase
    @(negedge clk);
    evt = '0;
  endtask

  task automatic check_status();
    string       names     [$];
    int unsigned word;
    int unsigned bit_value;
    bit          is_event;
    names = '{
        "LX_IRQ_INIT_DONE",
        "LX_IRQ_MR_DONE",
        "LX_IRQ_CHG_DONE",
        "LX_IRQ_CHG_ABORT",
        "LX_IRQ_DECERR",
        "LX_IRQ_RD_MISSING",
        "LX_IRQ_RD_UNEXPECTED",
        "LX_IRQ_DVFS_REJECT",
        "LX_IRQ_PMIC_NACK",
        "LX_IRQ_PMIC_TIMEOUT",
        "LX_IRQ_CLK_NACK",
        "LX_IRQ_CLK_TIMEOUT",
        "LX_IRQ_DRAIN_TIMEOUT",
        "LX_IRQ_PEER_TIMEOUT",
        "LX_IRQ_FATAL",
        "LX_IRQ_DONE_LATE"
    };
    write_reg(hv("LX_REG_IRQ_STATUS"), 32'hffff_ffff);
    write_reg(hv("LX_REG_IRQ_EVENT_MASK"), hv("LX_IRQ_EVENT_BITS"));
    write_reg(hv("LX_REG_IRQ_ERROR_MASK"), hv("LX_IRQ_ERROR_BITS"));
    foreach (names[i]) begin
      bit_value = hv(names[i]);
      is_event  = (bit_value & hv("LX_IRQ_EVENT_BITS")) != 0;
      pulse_event(names[i]);
      read_reg(hv("LX_REG_IRQ_STATUS"), word);
      check(word == bit_value, $sformatf("%s sets 0x%08h", names[i], word));
      check(irq_event == is_event && irq_error == !is_event, $sformatf("%s interrupt", names[i]));
      write_reg(hv("LX_REG_IRQ_STATUS"), bit_value);
      read_reg(hv("LX_REG_IRQ_STATUS"), word);
      check(word == 0 && !irq_event && !irq_error, $sformatf("%s not cleared", names[i]));
    end

    // Masked bits stay sticky without an interrupt
    write_reg(hv("LX_REG_IRQ_ERROR_MASK"), 0);
    pulse_event("LX_IRQ_FATAL");
    read_reg(hv("LX_REG_IRQ_STATUS"), word);
    check(word == hv("LX_IRQ_FATAL") && !irq_error, "masked error bit");
    write_reg(hv("LX_REG_IRQ_STATUS"), word);

    // Counters, with one of each event already counted above
    pulse_event("LX_IRQ_CHG_DONE");
    pulse_event("LX_IRQ_CHG_ABORT");
    pulse_event("LX_IRQ_RD_MISSING");
    read_reg(hv("LX_REG_CNT_CHANGE"), word);
    check(word == 2, $sformatf("CNT_CHANGE %0d", word));
    read_reg(hv("LX_REG_CNT_ABORT"), word);
    check(word == 2, $sformatf("CNT_ABORT %0d", word));
    read_reg(hv("LX_REG_CNT_RDERR"), word);
    check(word == 3, $sformatf("CNT_RDERR %0d", word));
    read_reg(hv("LX_REG_CNT_REFRESH"), word);
    check(word == 0, "CNT_REFRESH");
    write_reg(hv("LX_REG_IRQ_STATUS"), 32'hffff_ffff);
  endtask

  // ---------------------------------------------------------------------------
  // Tables, load and errors
  // ---------------------------------------------------------------------------
  task automatic check_tables();
    string       timings[$];
    int unsigned values [string];
    int unsigned word;
    int unsigned base;
    lx_point_t   t;
    timings = '{
        "LX_TAB_T_RCD",
        "LX_TAB_T_RP_PB",
        "LX_TAB_T_RP_AB",
        "LX_TAB_T_RAS",
        "LX_TAB_T_RRD",
        "LX_TAB_T_FAW",
        "LX_TAB_T_PPD",
        "LX_TAB_T_CCD",
        "LX_TAB_T_CCDMW",
        "LX_TAB_T_WTR",
        "LX_TAB_T_RTW",
        "LX_TAB_T_RTP",
        "LX_TAB_T_WR",
        "LX_TAB_T_RFC_PB",
        "LX_TAB_T_RFC_AB",
        "LX_TAB_T_PBR2PBR",
        "LX_TAB_T_MRW",
        "LX_TAB_T_MRR",
        "LX_TAB_T_XP",
        "LX_TAB_T_CKE",
        "LX_TAB_T_SR",
        "LX_TAB_T_XSR",
        "LX_TAB_T_FC",
        "LX_TAB_RL",
        "LX_TAB_WL"
    };
    for (int point = 0; point < NUM_POINTS; point++) begin
      base = hv($sformatf("LX_TAB(%0d)", point));
      foreach (timings[i]) begin
        values[timings[i]] = $urandom & hv("LX_TAB_TIMING_MASK");
        write_reg(base + hv(timings[i]), values[timings[i]] | 32'hf000_0000);
      end
      values["PHY_RL"] = $urandom & hv("LX_TAB_PHY_RL_MASK");
      values["T_REFI"] = $urandom & hv("LX_TAB_T_REFI_MASK");
      values["TCK_PS"] = $urandom & hv("LX_TAB_TCK_PS_MASK");
      values["PMIC"]   = $urandom & hv("LX_TAB_PMIC_CODE_MASK");
      values["CLK"]    = $urandom & hv("LX_TAB_CLK_SEL_MASK");
      values["CKELCK"] = $urandom & hv("LX_TAB_TIMING_MASK");
      values["CKCKEH"] = $urandom & hv("LX_TAB_TIMING_MASK");
      values["PRE"]    = $urandom_range(0, 16);
      values["SW"]     = $urandom_range(0, 4);
      write_reg(base + hv("LX_TAB_PHY_RL"), values["PHY_RL"]);
      write_reg(base + hv("LX_TAB_T_REFI"), values["T_REFI"]);
      write_reg(base + hv("LX_TAB_TCK_PS"), values["TCK_PS"]);
      write_reg(base + hv("LX_TAB_PMIC_CODE"), values["PMIC"]);
      write_reg(base + hv("LX_TAB_CLK_SEL"), values["CLK"]);
      write_reg(base + hv("LX_TAB_T_CKELCK"), values["CKELCK"] | 32'hf000_0000);
      write_reg(base + hv("LX_TAB_T_CKCKEH"), values["CKCKEH"] | 32'hf000_0000);
      write_reg(base + hv("LX_TAB_MR_COUNT"), field_put("LX_MR_COUNT_PRE", values["PRE"]
                ) | field_put("LX_MR_COUNT_SW", values["SW"]));
      for (int i = 0; i < PRE_MR_MAX; i++) begin
        values[$sformatf("PRE%0d", i)] = $urandom & 32'hffff;
        write_reg(base + hv($sformatf("LX_TAB_PRE_MR(%0d)", i)), values[$sformatf("PRE%0d", i)]);
      end
      for (int i = 0; i < SW_MR_MAX; i++) begin
        values[$sformatf("SW%0d", i)] = $urandom & 32'hffff;
        write_reg(base + hv($sformatf("LX_TAB_SW_MR(%0d)", i)), values[$sformatf("SW%0d", i)]);
      end
      for (int i = 0; i < NUM_DLY; i++) begin
        values[$sformatf("DLY%0d", i)] = $urandom & hv("LX_TAB_DLY_MASK");
        write_reg(base + hv($sformatf("LX_TAB_DLY(%0d)", i)), values[$sformatf("DLY%0d", i)]);
      end

      // The sequencer's view of the table
      seq.tab_point = 2'(point);
      #1;
      t = seq.tab;
      foreach (timings[i]) begin
        check(timing_field(t.timing, timings[i]) == values[timings[i]], $sformatf(
              "table %0d %s", point, timings[i]));
      end
      check(
          t.timing.phy_rl == PHYRL_W'(values["PHY_RL"]) && t.timing.t_refi == REFI_W'(values["T_REFI"]) &&
            t.tck_ps == TCK_PS_W'(values["TCK_PS"]) && t.pmic_code == 8'(values["PMIC"]) &&
            t.clk_sel == 8'(values["CLK"]) && t.t_ckelck == TIM_W'(values["CKELCK"]) &&
            t.t_ckckeh == TIM_W'(values["CKCKEH"]) && t.pre_count == PRE_CNT_W'(values["PRE"]) &&
            t.sw_count == SW_CNT_W'(values["SW"]),
          $sformatf("table %0d fields", point));
      for (int i = 0; i < PRE_MR_MAX; i++) begin
        word = values[$sformatf("PRE%0d", i)];
        check(t.pre_mr[i].addr == 8'(field_get("LX_MR_PAIR_ADDR", word
              )) && t.pre_mr[i].data == 8'(field_get("LX_MR_PAIR_VALUE", word)), $sformatf(
              "table %0d pre-stage pair %0d", point, i));
      end
      for (int i = 0; i < SW_MR_MAX; i++) begin
        word = values[$sformatf("SW%0d", i)];
        check(t.sw_mr[i].addr == 8'(field_get("LX_MR_PAIR_ADDR", word
              )) && t.sw_mr[i].data == 8'(field_get("LX_MR_PAIR_VALUE", word)), $sformatf(
              "table %0d switch pair %0d", point, i));
      end
      for (int i = 0; i < NUM_DLY; i++) begin
        check(t.dly[i] == 8'(values[$sformatf("DLY%0d", i)]), $sformatf(
              "table %0d code %0d", point, i));
      end
      read_reg(base + hv("LX_TAB_T_RCD"), word);
      check(word == values["LX_TAB_T_RCD"], "timing reserved bits");
      read_reg(base + hv("LX_TAB_T_CKELCK"), word);
      check(word == values["CKELCK"], "T_CKELCK read back");
      read_reg(base + hv("LX_TAB_T_CKCKEH"), word);
      check(word == values["CKCKEH"], "T_CKCKEH read back");
      read_reg(base + hv("LX_TAB_MR_COUNT"), word);
      check(field_get("LX_MR_COUNT_PRE", word) == values["PRE"] && field_get("LX_MR_COUNT_SW", word
            ) == values["SW"], "MR_COUNT read back");

      // Load of the active set and the eight codes
      load_table(point, t);
    end
  endtask

  function automatic int unsigned timing_field(input lx_timing_t timing, input string name);
    case (name)
      "LX_TAB_T_RCD":     return timing.t_rcd;
      "LX_TAB_T_RP_PB":   return timing.t_rp_pb;
      "LX_TAB_T_RP_AB":   return timing.t_rp_ab;
      "LX_TAB_T_RAS":     return timing.t_ras;
      "LX_TAB_T_RRD":     return timing.t_rrd;
      "LX_TAB_T_FAW":     return timing.t_faw;
      "LX_TAB_T_PPD":     return timing.t_ppd;
      "LX_TAB_T_CCD":     return timing.t_ccd;
      "LX_TAB_T_CCDMW":   return timing.t_ccdmw;
      "LX_TAB_T_WTR":     return timing.t_wtr;
      "LX_TAB_T_RTW":     return timing.t_rtw;
      "LX_TAB_T_RTP":     return timing.t_rtp;
      "LX_TAB_T_WR":      return timing.t_wr;
      "LX_TAB_T_RFC_PB":  return timing.t_rfc_pb;
      "LX_TAB_T_RFC_AB":  return timing.t_rfc_ab;
      "LX_TAB_T_PBR2PBR": return timing.t_pbr2pbr;
      "LX_TAB_T_MRW":     return timing.t_mrw;
      "LX_TAB_T_MRR":     return timing.t_mrr;
      "LX_TAB_T_XP":      return timing.t_xp;
      "LX_TAB_T_CKE":     return timing.t_cke;
      "LX_TAB_T_SR":      return timing.t_sr;
      "LX_TAB_T_XSR":     return timing.t_xsr;
      "LX_TAB_T_FC":      return timing.t_fc;
      "LX_TAB_RL":        return timing.rl;
      "LX_TAB_WL":        return timing.wl;
      default: begin
        fail($sformatf("no timing field %s", name));
        return 0;
      end
    endcase
  endfunction

  task automatic load_table(input int point, input lx_point_t t);
    string  expected   [$];
    int     earlier;
    int     ca_earlier;
    int     waited;
    longint start;
    dly_log.delete();
    earlier     = load_dones;
    ca_earlier  = ca_dones;
    codes_at_ca = -1;
    @(negedge clk);
    seq.load_point = 2'(point);
    seq.load_req   = 1'b1;
    @(negedge clk);
    seq.load_req = 1'b0;
    waited       = 0;
    while (load_dones == earlier && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(load_dones == earlier + 1, $sformatf("no load done for table %0d", point));
    check(waited <= 2 * NUM_DLY + 2, $sformatf("load took %0d cycles", waited));
    check(cfg.timing == t.timing, $sformatf("active set later loading table %0d", point));
    check(ca_dones == ca_earlier + 1 && codes_at_ca == 2, $sformatf(
          "table %0d: %0d CA done pulses, %0d codes written at the first",
          point,
          ca_dones - ca_earlier,
          codes_at_ca
          ));
    push_load_order(expected, t);
    if (dly_log != expected) begin
      fail($sformatf("delay codes of table %0d", point));
      $display("  expected %p", expected);
      $display("  seen     %p", dly_log);
    end else begin
      passed++;
    end
  endtask

  // A load that arrives during a firmware code access must wait for it
  task automatic check_load_behind_dlycmd();
    lx_point_t t;
    string     expected[$];
    int        earlier;
    int        waited;
    seq.tab_point = 2'd1;
    #1;
    t = seq.tab;
    dly_log.delete();
    earlier = load_dones;
    fork
      write_reg(hv("LX_REG_DLYCMD"), field_put("LX_DLYCMD_INDEX", 2) | field_put(
                "LX_DLYCMD_VALUE", 8'h96) | field_put("LX_DLYCMD_WRITE", 1) | field_put(
                "LX_DLYCMD_GO", 1));
      begin
        @(posedge clk iff (dly.req && dly.we));
        @(negedge clk);
        seq.load_point = 2'd1;
        seq.load_req   = 1'b1;
        @(negedge clk);
        seq.load_req = 1'b0;
      end
    join

    waited = 0;
    while (load_dones == earlier && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(load_dones == earlier + 1, "no load done behind DLYCMD");
    expected.push_back("2 96");
    push_load_order(expected, t);
    if (dly_log != expected) begin
      fail("delay codes of a load behind DLYCMD");
      $display("  expected %p", expected);
      $display("  seen     %p", dly_log);
    end else begin
      passed++;
    end
  endtask

  task automatic check_errors();
    int unsigned bad     [$];
    int unsigned word;
    int unsigned earlier;
    int unsigned later;
    bit          error;
    bad = '{32'h080, 32'h100, 32'h3fc, 32'h4d4, 32'h4dc, 32'h5dc, 32'h800, 32'hffc, 32'h011};
    read_reg(hv("LX_REG_QUEUE"), earlier);
    foreach (bad[i]) begin
      write_reg(hv("LX_REG_IRQ_STATUS"), 32'hffff_ffff);
      apb(1'b0, bad[i], 0, 4'h0, word, error);
      check(error && word == 0, $sformatf("read of 0x%03h not refused", bad[i]));
      apb(1'b1, bad[i], 32'hffff_ffff, 4'hf, word, error);
      check(error, $sformatf("write of 0x%03h not refused", bad[i]));
      read_reg(hv("LX_REG_IRQ_STATUS"), word);
      check(word == hv("LX_IRQ_APB_ERR"), "APB_ERR not set");
    end
    read_reg(hv("LX_REG_QUEUE"), later);
    check(later == earlier, "refused write had an effect");

    // The target table of a change is write-protected
    seq.chg_busy   = 1'b1;
    seq.chg_target = 2'd2;
    read_reg(hv("LX_TAB(2)") + hv("LX_TAB_CLK_SEL"), earlier);
    apb(1'b1, hv("LX_TAB(2)") + hv("LX_TAB_CLK_SEL"), ~earlier, 4'hf, word, error);
    check(error, "write of the target table not refused");
    read_reg(hv("LX_TAB(2)") + hv("LX_TAB_CLK_SEL"), later);
    check(later == earlier, "target table changed");
    write_reg(hv("LX_TAB(1)") + hv("LX_TAB_CLK_SEL"), 8'h5e);
    read_reg(hv("LX_TAB(1)") + hv("LX_TAB_CLK_SEL"), later);
    check(later == 8'h5e, "other table not written during a change");
    seq.chg_busy = 1'b0;
    write_reg(hv("LX_TAB(2)") + hv("LX_TAB_CLK_SEL"), 8'h33);
    read_reg(hv("LX_TAB(2)") + hv("LX_TAB_CLK_SEL"), later);
    check(later == 8'h33, "table not writable later the change");

    // Byte strobes
    write_reg(hv("LX_REG_QUEUE"), 32'h0000_0000);
    apb(1'b1, hv("LX_REG_QUEUE"), 32'hffff_ffff, 4'b0010, word, error);
    read_reg(hv("LX_REG_QUEUE"), word);
    check(word == (32'h0000_ff00 & hv("LX_QUEUE_WM_LOW_MASK")), $sformatf("PSTRB write 0x%08h", word
          ));
    write_reg(hv("LX_REG_IRQ_STATUS"), 32'hffff_ffff);
  endtask

  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Training engine hooks
  // ---------------------------------------------------------------------------
  // Code of point p and index i as read over APB
  task automatic read_code(input int point, input int index, output int unsigned code);
    read_reg(hv($sformatf("LX_TAB(%0d)", point)) + hv($sformatf("LX_TAB_DLY(%0d)", index)), code);
  endtask

  task automatic engine_write(input int index, input logic [7:0] code);
    @(negedge clk);
    trn_tab_valid = 1'b1;
    trn_tab_idx   = 3'(index);
    trn_tab_code  = code;
    @(negedge clk);
    trn_tab_valid = 1'b0;
  endtask

  // An APB write of a code and an engine write of the same code, the engine's
  // offset cycles after the APB access cycle. The APB write completes one
  // cycle after its access, and the later of the two holds, the engine's
  // in a tie.
  task automatic write_race(input string what, input int offset, input int index);
    int unsigned       word;
    logic        [7:0] apb_code;
    logic        [7:0] trn_code;
    apb_code = 8'($urandom);
    trn_code = ~apb_code;
    fork
      write_reg(hv("LX_TAB(1)") + hv($sformatf("LX_TAB_DLY(%0d)", index)), apb_code);
      begin
        @(posedge clk iff (psel && !penable));
        repeat (offset) @(posedge clk);
        engine_write(index, trn_code);
      end
    join
    cycles(2);
    read_code(1, index, word);
    check(word == ((offset >= 1) ? trn_code : apb_code), $sformatf(
          "%s: code %02h, APB wrote %02h, engine %02h", what, word, apb_code, trn_code));
  endtask

  task automatic check_training();
    int unsigned word;
    int unsigned back;
    int unsigned saved      [NUM_DLY];
    lx_point_t   t;
    string       expected   [      $];
    int          earlier;
    int          ca_earlier;

    // Constants and reset values
    check(hv("LX_REG_TRNCTL") == REG_TRNCTL && hv("LX_REG_TRN_LONGEST") == REG_TRN_LONGEST && hv(
          "LX_REG_TRN_RELEASE") == REG_TRN_RELEASE, "window register addresses");
    check(hv("LX_IRQ_TRN_TIMEOUT") == (1 << ST_TRN_TIMEOUT), "TRN_TIMEOUT bit");
    check(mask_of("LX_TRN_LONGEST") == 32'h0000_ffff && mask_of("LX_TRN_RELEASE") == 32'h0000_ffff,
          "window register widths");
    read_reg(hv("LX_REG_TRNCTL"), word);
    check(word == 0 && !cfg.gcfg.trn_win_en && !cfg.gcfg.trn_post_en, "TRNCTL reset");
    read_reg(hv("LX_REG_TRN_LONGEST"), word);
    check(field_get("LX_TRN_LONGEST", word) == hv("LX_TRN_LONGEST_RESET"
          ) && cfg.gcfg.trn_longest == 16'(hv("LX_TRN_LONGEST_RESET")), "TRN_LONGEST reset");
    read_reg(hv("LX_REG_TRN_RELEASE"), word);
    check(field_get("LX_TRN_RELEASE", word) == hv("LX_TRN_RELEASE_RESET"
          ) && cfg.gcfg.trn_release == 16'(hv("LX_TRN_RELEASE_RESET")), "TRN_RELEASE reset");

    // Fields, read back and configuration
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      word = (round == 0) ? 32'hffff_ffff : $urandom;
      write_reg(hv("LX_REG_TRNCTL"), word);
      read_reg(hv("LX_REG_TRNCTL"), back);
      check(back == (word & (mask_of("LX_TRNCTL_WIN_EN") | mask_of("LX_TRNCTL_POST_EN"
            ))) && cfg.gcfg.trn_win_en == field_get("LX_TRNCTL_WIN_EN", word
            ) && cfg.gcfg.trn_post_en == field_get("LX_TRNCTL_POST_EN", word), $sformatf(
            "TRNCTL 0x%08h read 0x%08h", word, back));
      write_reg(hv("LX_REG_TRN_LONGEST"), word);
      read_reg(hv("LX_REG_TRN_LONGEST"), back);
      check(back == (word & mask_of("LX_TRN_LONGEST")) && cfg.gcfg.trn_longest == 16'(field_get(
            "LX_TRN_LONGEST", word)), "TRN_LONGEST field");
      write_reg(hv("LX_REG_TRN_RELEASE"), ~word);
      read_reg(hv("LX_REG_TRN_RELEASE"), back);
      check(back == (~word & mask_of("LX_TRN_RELEASE")) && cfg.gcfg.trn_release == 16'(field_get(
            "LX_TRN_RELEASE", ~word)), "TRN_RELEASE field");
    end
    write_reg(hv("LX_REG_TRNCTL"), 0);

    // Grant status and the timeout bit with its interrupt
    for (int round = 0; round < 4; round++) begin
      seq.trn_grant = 1'(round);
      read_reg(hv("LX_REG_STATE"), word);
      check(field_get("LX_STATE_TRN_GRANT", word) == seq.trn_grant, "STATE.TRN_GRANT");
    end
    seq.trn_grant = 1'b0;
    write_reg(hv("LX_REG_IRQ_STATUS"), 32'hffff_ffff);
    write_reg(hv("LX_REG_IRQ_ERROR_MASK"), hv("LX_IRQ_TRN_TIMEOUT"));
    @(negedge clk);
    evt.trn_timeout = 1'b1;
    @(negedge clk);
    evt = '0;
    read_reg(hv("LX_REG_IRQ_STATUS"), word);
    check(word == hv("LX_IRQ_TRN_TIMEOUT") && irq_error && !irq_event, "TRN_TIMEOUT status");
    write_reg(hv("LX_REG_IRQ_STATUS"), word);
    read_reg(hv("LX_REG_IRQ_STATUS"), word);
    check(word == 0 && !irq_error, "TRN_TIMEOUT not cleared");
    write_reg(hv("LX_REG_IRQ_ERROR_MASK"), 0);

    // Table writes only while granted, into the active point's table
    seq.cur_point = 2'd1;
    for (int i = 0; i < NUM_DLY; i++) read_code(1, i, saved[i]);
    engine_write(3, 8'h5a);
    check(!trn_tab_ready, "table write ready with no grant");
    read_code(1, 3, word);
    check(word == saved[3], "engine code written with no grant");
    seq.trn_grant = 1'b1;
    #1;
    check(trn_tab_ready, "table write ready not high in a window");
    for (int i = 0; i < NUM_DLY; i++) begin
      engine_write(i, 8'(8'h30 + i));
      read_code(1, i, word);
      check(word == 8'h30 + i, $sformatf("engine code %0d not in the active table", i));
    end
    read_code(0, 3, word);
    read_code(2, 3, back);
    check(word != 8'h33 && back != 8'h33, "engine code written into another table");

    // An APB write meeting an engine write of the same code
    write_race("engine write in the APB access cycle", 0, 2);
    write_race("engine write as the APB write completes", 1, 5);
    write_race("engine write after the APB write", 2, 6);
    fork
      write_reg(hv("LX_TAB(1)") + hv("LX_TAB_DLY(0)"), 8'hc1);
      begin
        @(posedge clk iff (psel && !penable));
        engine_write(7, 8'h7e);
      end
    join
    read_code(1, 0, word);
    read_code(1, 7, back);
    check(word == 8'hc1 && back == 8'h7e, "APB and engine writes of two codes in one cycle");
    seq.trn_grant = 1'b0;

    // Reload: the CA pair, then the other six, from the active point with the
    // timing set left as it is
    write_reg(hv("LX_TAB(1)") + hv("LX_TAB_T_RCD"), 12'h5ab);
    seq.tab_point = 2'd1;
    #1;
    t = seq.tab;
    dly_log.delete();
    earlier     = load_dones;
    ca_earlier  = ca_dones;
    codes_at_ca = -1;
    push_load_order(expected, t);
    seq.load_point = 2'd1;
    @(negedge clk);
    seq.dly_reload_ca = 1'b1;
    @(negedge clk);
    seq.dly_reload_ca = 1'b0;
    cycles(12);
    check(ca_dones == ca_earlier + 1 && load_dones == earlier && dly_log.size() == 2, $sformatf(
          "CA reload: %0d CA done, %0d done, %0d codes",
          ca_dones - ca_earlier,
          load_dones - earlier,
          dly_log.size()
          ));
    @(negedge clk);
    seq.dly_reload_rest = 1'b1;
    @(negedge clk);
    seq.dly_reload_rest = 1'b0;
    cycles(20);
    check(load_dones == earlier + 1 && ca_dones == ca_earlier + 1, "rest reload done");
    if (dly_log != expected) begin
      fail("delay codes of a reload");
      $display("  expected %p", expected);
      $display("  seen     %p", dly_log);
    end else begin
      passed++;
    end
    check(cfg.timing.t_rcd != 12'h5ab, "timing set loaded by a reload");

    // A firmware code access waits while held
    seq.dly_hold = 1'b1;
    dly_log.delete();
    write_reg(hv("LX_REG_DLYCMD"), field_put("LX_DLYCMD_INDEX", 4) | field_put(
              "LX_DLYCMD_VALUE", 8'h69) | field_put("LX_DLYCMD_WRITE", 1) | field_put(
              "LX_DLYCMD_GO", 1));
    cycles(20);
    check(dly_log.size() == 0 && seq.dly_busy, "DLYCMD not held");
    seq.dly_hold = 1'b0;
    cycles(8);
    check(dly_log.size() == 1 && dly_log[0] == "4 69" && !seq.dly_busy, "DLYCMD after the hold");
  endtask


  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    errors  = 0;
    passed  = 0;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    role    = ROLE_STANDALONE;
    evt     = '0;
    dly_ack = 1'b0;
    for (int i = 0; i < NUM_DLY; i++) phy_codes[i] = '0;
    {seq.load_req, seq.load_point, seq.tab_point, seq.init_busy, seq.init_done}    = '0;
    {seq.fw_mr_busy, seq.fw_mrr_data, seq.chg_busy, seq.chg_target, seq.cur_point} = '0;
    {seq.fsp_op, seq.fsp_wr, seq.fatal, seq.last_target}                           = '0;
    seq.last_result                                                                = DVFS_NONE;
    seq.last_cause                                                                 = CAUSE_NONE;
    seq.pwr_state                                                                  = PWR_ACTIVE;
    {seq.trn_grant, seq.dly_reload_ca, seq.dly_reload_rest, seq.dly_hold}          = '0;
    {trn_tab_valid, trn_tab_idx, trn_tab_code}                                     = '0;

    // A transfer in reset is not answered
    cycles(2);
    @(negedge clk);
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      check(!pready, "PREADY in reset");
    end
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;

    compare_constants();
    check_reset_values();
    check_config_fields();
    check_commands();
    check_state();
    check_status();
    check_tables();
    check_load_behind_dlycmd();
    check_errors();
    $display("%0d checks passed before the training hooks", passed);
    check_training();

    // Every header value was compared with the package or used on the bus
    foreach (header[name]) begin
      check(used.exists(name), $sformatf("header value %s is not checked", name));
    end

    $display("%0d header values", header.size());
    finish_test();
  end

endmodule
