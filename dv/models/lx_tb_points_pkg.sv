// =============================================================================
// lx_tb_points_pkg.sv : operating point tables of the testbench
// =============================================================================

package lx_tb_points_pkg;

  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  localparam int DATA_RATE[NUM_POINTS] = '{3200, 1600, 800, 400};
  localparam int CLK_MHZ[NUM_POINTS] = '{400, 200, 100, 50};
  localparam int TCK_PS[NUM_POINTS] = '{625, 1250, 2500, 5000};
  localparam int CLK_PERIOD_PS[NUM_POINTS] = '{2500, 5000, 10000, 20000};

  // Measured periods within this fraction of a point's period match it
  localparam real PERIOD_TOLERANCE = 0.01;

  // ---------------------------------------------------------------------------
  // Timings
  // ---------------------------------------------------------------------------
  // Rows follow the TIX_* order of lx_pkg, columns are points 0 to 3. A value
  // in CK is max(ceil(ns / tCK), nCK). PHY_RL is in controller cycles and
  // T_REFI converts to controller cycles, rounded down.
  localparam real TIM_NS[NUM_TIM_REGS][NUM_POINTS] = '{
      '{18.0, 18.0, 18.0, 18.0},  // tRCD
      '{18.0, 18.0, 18.0, 18.0},  // tRPpb
      '{21.0, 21.0, 21.0, 21.0},  // tRPab
      '{42.0, 42.0, 42.0, 42.0},  // tRAS
      '{10.0, 10.0, 10.0, 10.0},  // tRRD
      '{40.0, 40.0, 40.0, 40.0},  // tFAW
      '{0.0, 0.0, 0.0, 0.0},  // tPPD
      '{0.0, 0.0, 0.0, 0.0},  // tCCD
      '{0.0, 0.0, 0.0, 0.0},  // tCCDMW
      '{10.0, 10.0, 10.0, 10.0},  // tWTR
      '{0.0, 0.0, 0.0, 0.0},  // tRTW
      '{7.5, 7.5, 7.5, 7.5},  // tRTP
      '{18.0, 18.0, 18.0, 18.0},  // tWR
      '{140.0, 140.0, 140.0, 140.0},  // tRFCpb
      '{280.0, 280.0, 280.0, 280.0},  // tRFCab
      '{90.0, 90.0, 90.0, 90.0},  // tPBR2PBR
      '{10.0, 10.0, 10.0, 10.0},  // tMRW
      '{0.0, 0.0, 0.0, 0.0},  // tMRR
      '{7.5, 7.5, 7.5, 7.5},  // tXP
      '{7.5, 7.5, 7.5, 7.5},  // tCKE
      '{15.0, 15.0, 15.0, 15.0},  // tSR
      '{287.5, 287.5, 287.5, 287.5},  // tXSR
      '{250.0, 250.0, 250.0, 250.0},  // tFC
      '{0.0, 0.0, 0.0, 0.0},  // RL
      '{0.0, 0.0, 0.0, 0.0},  // WL
      '{0.0, 0.0, 0.0, 0.0},  // PHY_RL
      '{3904.0, 3904.0, 3904.0, 3904.0}  // tREFI
  };

  localparam int TIM_NCK[NUM_TIM_REGS][NUM_POINTS] = '{
      '{4, 4, 4, 4},  // tRCD
      '{4, 4, 4, 4},  // tRPpb
      '{4, 4, 4, 4},  // tRPab
      '{3, 3, 3, 3},  // tRAS
      '{4, 4, 4, 4},  // tRRD
      '{0, 0, 0, 0},  // tFAW
      '{4, 4, 4, 4},  // tPPD
      '{8, 8, 8, 8},  // tCCD
      '{32, 32, 32, 32},  // tCCDMW
      '{8, 8, 8, 8},  // tWTR
      '{2, 2, 2, 2},  // tRTW
      '{8, 8, 8, 8},  // tRTP
      '{6, 6, 6, 6},  // tWR
      '{0, 0, 0, 0},  // tRFCpb
      '{0, 0, 0, 0},  // tRFCab
      '{0, 0, 0, 0},  // tPBR2PBR
      '{10, 10, 10, 10},  // tMRW
      '{8, 8, 8, 8},  // tMRR
      '{5, 5, 5, 5},  // tXP
      '{4, 4, 4, 4},  // tCKE
      '{3, 3, 3, 3},  // tSR
      '{2, 2, 2, 2},  // tXSR
      '{0, 0, 0, 0},  // tFC
      '{28, 14, 10, 6},  // RL
      '{14, 8, 6, 4},  // WL
      '{3, 3, 2, 2},  // PHY_RL
      '{0, 0, 0, 0}  // tREFI
  };

  localparam string TIM_NAME[NUM_TIM_REGS] = '{
      "tRCD",
      "tRPpb",
      "tRPab",
      "tRAS",
      "tRRD",
      "tFAW",
      "tPPD",
      "tCCD",
      "tCCDMW",
      "tWTR",
      "tRTW",
      "tRTP",
      "tWR",
      "tRFCpb",
      "tRFCab",
      "tPBR2PBR",
      "tMRW",
      "tMRR",
      "tXP",
      "tCKE",
      "tSR",
      "tXSR",
      "tFC",
      "RL",
      "WL",
      "PHY_RL",
      "tREFI"
  };

  // ---------------------------------------------------------------------------
  // Timing overrides
  // ---------------------------------------------------------------------------
  // A test may replace one timing field of one point, in CK (cycles for
  // PHY_RL and T_REFI). The firmware's table writes and the channel model's
  // checks both take the new value. The channel model reloads its table when
  // the edit count moves.
  bit timing_forced[NUM_TIM_REGS][NUM_POINTS];
  int timing_value [NUM_TIM_REGS][NUM_POINTS];
  int timing_edits = 0;

  function automatic void set_timing(int point, int idx, int value);
    timing_forced[idx][point] = 1'b1;
    timing_value[idx][point]  = value;
    timing_edits++;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock-change settling
  // ---------------------------------------------------------------------------
  // tCKELCK runs from CKE low to a clock change, tCKCKEH from a stable clock to
  // CKE high. Register values follow the same max(ceil(ns / tCK), nCK) rule.
  localparam real CKELCK_NS[NUM_POINTS] = '{5.0, 5.0, 5.0, 5.0};
  localparam int CKELCK_NCK[NUM_POINTS] = '{5, 5, 5, 5};
  localparam real CKCKEH_NS[NUM_POINTS] = '{1.75, 1.75, 1.75, 1.75};
  localparam int CKCKEH_NCK[NUM_POINTS] = '{3, 3, 3, 3};

  // The channel model's PHY takes a command PHY_CMD_LEAD cycles ahead of its
  // write data, so CKE reaches the DRAM that much after the pins. Firmware
  // adds this delay to T_CKELCK.
  localparam int PHY_CMD_DELAY_CK = PHY_CMD_LEAD * NUM_PHASES;

  // ---------------------------------------------------------------------------
  // Voltage and clock codes
  // ---------------------------------------------------------------------------
  // PMIC codes count 10 mV steps (0x4B is 750 mV)
  localparam logic [7:0] PMIC_CODE[NUM_POINTS] = '{8'h4b, 8'h46, 8'h41, 8'h3c};
  localparam logic [7:0] CLK_SEL[NUM_POINTS] = '{8'ha0, 8'ha1, 8'ha2, 8'ha3};

  // ---------------------------------------------------------------------------
  // Mode registers
  // ---------------------------------------------------------------------------
  localparam logic [MR_W-1:0] SP_ADDR = 8'd13;
  localparam int SP_WR_BIT = 6;
  localparam int SP_OP_BIT = 7;

  localparam int PRE_COUNT = 6;
  localparam int SW_COUNT = 2;

  localparam logic [MR_W-1:0] PRE_ADDR[PRE_COUNT] = '{8'd1, 8'd2, 8'd3, 8'd11, 8'd12, 8'd14};
  localparam logic [MR_W-1:0] SW_ADDR[SW_COUNT] = '{8'd22, 8'd23};

  // Every value differs between points, so a set point shows which point wrote it
  localparam logic [MR_W-1:0] PRE_VALUE[NUM_POINTS][PRE_COUNT] = '{
      '{8'h56, 8'h2d, 8'h31, 8'h44, 8'h4d, 8'h5a},
      '{8'h46, 8'h1b, 8'h32, 8'h33, 8'h4e, 8'h5b},
      '{8'h36, 8'h12, 8'h33, 8'h22, 8'h4f, 8'h5c},
      '{8'h26, 8'h09, 8'h34, 8'h11, 8'h50, 8'h5d}
  };

  localparam logic [MR_W-1:0] SW_VALUE[NUM_POINTS][SW_COUNT] = '{
      '{8'h06, 8'h80},
      '{8'h05, 8'h40},
      '{8'h04, 8'h20},
      '{8'h03, 8'h10}
  };

  // ---------------------------------------------------------------------------
  // Delay codes
  // ---------------------------------------------------------------------------
  localparam logic [CODE_W-1:0] DLY_CODE[NUM_POINTS][NUM_DLY] = '{
      '{8'h18, 8'h1d, 8'h22, 8'h27, 8'h2c, 8'h31, 8'h36, 8'h3b},
      '{8'h58, 8'h5d, 8'h62, 8'h67, 8'h6c, 8'h71, 8'h76, 8'h7b},
      '{8'h98, 8'h9d, 8'ha2, 8'ha7, 8'hac, 8'hb1, 8'hb6, 8'hbb},
      '{8'hd8, 8'hdd, 8'he2, 8'he7, 8'hec, 8'hf1, 8'hf6, 8'hfb}
  };

  // ---------------------------------------------------------------------------
  // Conversions
  // ---------------------------------------------------------------------------
  function automatic int ns_to_ck(real ns, int nck, real tck_ps);
    int ck;
    ck = 0;
    if (ns > 0.0 && tck_ps > 0.0) ck = int'($ceil(ns * 1000.0 / tck_ps - 1.0e-6));
    return (ck > nck) ? ck : nck;
  endfunction

  // Register value in CK (cycles for PHY_RL and T_REFI) of a timing
  function automatic int tim_reg(int point, int idx);
    if (timing_forced[idx][point]) return timing_value[idx][point];
    case (idx)
      TIX_PHY_RL: return TIM_NCK[idx][point];
      TIX_REFI:   return int'($floor(TIM_NS[idx][point] * 1000.0 / CLK_PERIOD_PS[point]));
      default:    return ns_to_ck(TIM_NS[idx][point], TIM_NCK[idx][point], real'(TCK_PS[point]));
    endcase
  endfunction

  // CK that a timing needs at a measured tCK
  function automatic int timing_ck(int point, int idx, real tck_ps);
    if (timing_forced[idx][point]) return timing_value[idx][point];
    return ns_to_ck(TIM_NS[idx][point], TIM_NCK[idx][point], tck_ps);
  endfunction

  // tCKELCK and tCKCKEH in CK of a point's clock
  function automatic int ckelck_ck(int point);
    return ns_to_ck(CKELCK_NS[point], CKELCK_NCK[point], real'(TCK_PS[point]));
  endfunction

  function automatic int ckckeh_ck(int point);
    return ns_to_ck(CKCKEH_NS[point], CKCKEH_NCK[point], real'(TCK_PS[point]));
  endfunction

  // Register values of T_CKELCK and T_CKCKEH
  function automatic int ckelck_reg(int point);
    return ckelck_ck(point) + PHY_CMD_DELAY_CK;
  endfunction

  function automatic int ckckeh_reg(int point);
    return ckckeh_ck(point);
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh levels
  // ---------------------------------------------------------------------------
  // Refresh interval in controller cycles for a REFCTL.RATE code
  function automatic int refresh_interval(int point, int rate);
    int shift;
    shift = (rate >= int'(RATE_FOUR)) ? 5 : rate + 1;
    return tim_reg(point, TIX_REFI) >> shift;
  endfunction

  // Debt after a refresh of cost units. It pays its cost, but earns no credit
  // below the pull-in limit.
  function automatic int debt_after_refresh(int debt, int cost, int pullin);
    int floor_debt;
    floor_debt = (debt < -pullin) ? debt : -pullin;
    return (debt - cost > floor_debt) ? debt - cost : floor_debt;
  endfunction

  // Urgency margin M in units, from the longest command sequence that can
  // stand before an urgent refresh
  function automatic int refresh_margin(int point, int rate);
    int refresh_ck;
    int sequence_ck;
    int lead;
    int power;
    refresh_ck = tim_reg(point, TIX_RFC_AB);
    if (tim_reg(point, TIX_RFC_PB) > refresh_ck) refresh_ck = tim_reg(point, TIX_RFC_PB);
    if (tim_reg(point, TIX_PBR2PBR) > refresh_ck) refresh_ck = tim_reg(point, TIX_PBR2PBR);
    sequence_ck = refresh_ck + tim_reg(point, TIX_RAS) + tim_reg(point, TIX_RP_AB) +
        tim_reg(point, TIX_WL) + tim_reg(point, TIX_WR) + tim_reg(point, TIX_CKE) +
        tim_reg(point, TIX_XP) + tim_reg(point, TIX_XSR) + tim_reg(point, TIX_FC) +
        tim_reg(point, TIX_MRW) + tim_reg(point, TIX_MRR);
    lead  = (sequence_ck + 67) / 4;
    power = 1;
    while (power * 2 <= refresh_interval(point, rate)) power *= 2;
    return (lead / power + 2 > 127) ? 127 : lead / power + 2;
  endfunction

  // Debt at which refresh turns urgent, where cost is one refresh in units
  // (1 per-bank, 8 all-bank)
  function automatic int urgent_level(int point, int rate, int postpone, int pullin, int cost = 1);
    int level;
    level = postpone - refresh_margin(point, rate);
    return (level > cost - pullin) ? level : cost - pullin;
  endfunction

  // Debt at which a refresh is due in power-down, per-bank mode
  function automatic int due_level(int point, int rate, int postpone, int pullin);
    int level;
    level = postpone - refresh_margin(point, rate) - 1;
    return (level > 1 - pullin) ? level : 1 - pullin;
  endfunction

  function automatic lx_timing_t point_timing(int point);
    lx_timing_t t;
    t.t_rcd     = TIM_W'(tim_reg(point, TIX_RCD));
    t.t_rp_pb   = TIM_W'(tim_reg(point, TIX_RP_PB));
    t.t_rp_ab   = TIM_W'(tim_reg(point, TIX_RP_AB));
    t.t_ras     = TIM_W'(tim_reg(point, TIX_RAS));
    t.t_rrd     = TIM_W'(tim_reg(point, TIX_RRD));
    t.t_faw     = TIM_W'(tim_reg(point, TIX_FAW));
    t.t_ppd     = TIM_W'(tim_reg(point, TIX_PPD));
    t.t_ccd     = TIM_W'(tim_reg(point, TIX_CCD));
    t.t_ccdmw   = TIM_W'(tim_reg(point, TIX_CCDMW));
    t.t_wtr     = TIM_W'(tim_reg(point, TIX_WTR));
    t.t_rtw     = TIM_W'(tim_reg(point, TIX_RTW));
    t.t_rtp     = TIM_W'(tim_reg(point, TIX_RTP));
    t.t_wr      = TIM_W'(tim_reg(point, TIX_WR));
    t.t_rfc_pb  = TIM_W'(tim_reg(point, TIX_RFC_PB));
    t.t_rfc_ab  = TIM_W'(tim_reg(point, TIX_RFC_AB));
    t.t_pbr2pbr = TIM_W'(tim_reg(point, TIX_PBR2PBR));
    t.t_mrw     = TIM_W'(tim_reg(point, TIX_MRW));
    t.t_mrr     = TIM_W'(tim_reg(point, TIX_MRR));
    t.t_xp      = TIM_W'(tim_reg(point, TIX_XP));
    t.t_cke     = TIM_W'(tim_reg(point, TIX_CKE));
    t.t_sr      = TIM_W'(tim_reg(point, TIX_SR));
    t.t_xsr     = TIM_W'(tim_reg(point, TIX_XSR));
    t.t_fc      = TIM_W'(tim_reg(point, TIX_FC));
    t.rl        = TIM_W'(tim_reg(point, TIX_RL));
    t.wl        = TIM_W'(tim_reg(point, TIX_WL));
    t.phy_rl    = PHYRL_W'(tim_reg(point, TIX_PHY_RL));
    t.t_refi    = REFI_W'(tim_reg(point, TIX_REFI));
    return t;
  endfunction

  function automatic lx_point_t point_table(int point);
    lx_point_t table_value;
    table_value           = '0;
    table_value.timing    = point_timing(point);
    table_value.tck_ps    = TCK_PS_W'(TCK_PS[point]);
    table_value.pmic_code = PMIC_CODE[point];
    table_value.clk_sel   = CLK_SEL[point];
    table_value.t_ckelck  = TIM_W'(ckelck_reg(point));
    table_value.t_ckckeh  = TIM_W'(ckckeh_reg(point));
    table_value.pre_count = PRE_CNT_W'(PRE_COUNT);
    table_value.sw_count  = SW_CNT_W'(SW_COUNT);
    for (int i = 0; i < PRE_COUNT; i++) begin
      table_value.pre_mr[i].addr = PRE_ADDR[i];
      table_value.pre_mr[i].data = PRE_VALUE[point][i];
    end
    for (int i = 0; i < SW_COUNT; i++) begin
      table_value.sw_mr[i].addr = SW_ADDR[i];
      table_value.sw_mr[i].data = SW_VALUE[point][i];
    end
    for (int i = 0; i < NUM_DLY; i++) table_value.dly[i] = DLY_CODE[point][i];
    return table_value;
  endfunction

  localparam int OFS_TCK = int'(TAB_TCK_PS);
  localparam int OFS_PMIC = int'(TAB_PMIC_CODE);
  localparam int OFS_CLK = int'(TAB_CLK_SEL);
  localparam int OFS_COUNT = int'(TAB_MR_COUNT);
  localparam int OFS_CKELCK = int'(TAB_T_CKELCK);
  localparam int OFS_CKCKEH = int'(TAB_T_CKCKEH);
  localparam int OFS_PRE = int'(TAB_PRE_MR);
  localparam int OFS_SW = int'(TAB_SW_MR);
  localparam int OFS_DLY = int'(TAB_DLY);

  // True for every register offset of a point table
  function automatic bit table_offset_valid(int offset);
    if (offset[1:0] != 2'b00) return 0;
    if (offset <= OFS_COUNT) return 1;
    if (offset == OFS_CKELCK || offset == OFS_CKCKEH) return 1;
    if (offset >= OFS_PRE && offset < OFS_PRE + 4 * PRE_MR_MAX) return 1;
    if (offset >= OFS_SW && offset < OFS_SW + 4 * SW_MR_MAX) return 1;
    if (offset >= OFS_DLY && offset < OFS_DLY + 4 * NUM_DLY) return 1;
    return 0;
  endfunction

  // Register word at a byte offset of a point table, as firmware writes it
  function automatic logic [31:0] table_word(int point, int offset);
    int index;
    if (offset < OFS_TCK) return 32'(tim_reg(point, offset / 4));
    case (offset)
      OFS_TCK:    return 32'(TCK_PS[point]);
      OFS_PMIC:   return 32'(PMIC_CODE[point]);
      OFS_CLK:    return 32'(CLK_SEL[point]);
      OFS_COUNT:  return 32'(PRE_COUNT) | (32'(SW_COUNT) << 8);
      OFS_CKELCK: return 32'(ckelck_reg(point));
      OFS_CKCKEH: return 32'(ckckeh_reg(point));
      default:    ;
    endcase
    if (offset >= OFS_PRE && offset < OFS_PRE + 4 * PRE_MR_MAX) begin
      index = (offset - OFS_PRE) / 4;
      if (index < PRE_COUNT) return {16'h0, PRE_VALUE[point][index], PRE_ADDR[index]};
      return 32'h0;
    end
    if (offset >= OFS_SW && offset < OFS_SW + 4 * SW_MR_MAX) begin
      index = (offset - OFS_SW) / 4;
      if (index < SW_COUNT) return {16'h0, SW_VALUE[point][index], SW_ADDR[index]};
      return 32'h0;
    end
    if (offset >= OFS_DLY && offset < OFS_DLY + 4 * NUM_DLY)
      return 32'(DLY_CODE[point][(offset-OFS_DLY)/4]);
    return 32'h0;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  function automatic int point_of_period(real period_ps);
    for (int p = 0; p < NUM_POINTS; p++) begin
      if (period_ps > CLK_PERIOD_PS[p] * (1.0 - PERIOD_TOLERANCE) &&
          period_ps < CLK_PERIOD_PS[p] * (1.0 + PERIOD_TOLERANCE))
        return p;
    end
    return -1;
  endfunction

  function automatic int point_of_sel(logic [7:0] sel);
    for (int p = 0; p < NUM_POINTS; p++) if (CLK_SEL[p] == sel) return p;
    return -1;
  endfunction

  function automatic int point_of_code(logic [7:0] code);
    for (int p = 0; p < NUM_POINTS; p++) if (PMIC_CODE[p] == code) return p;
    return -1;
  endfunction

  // Fastest clock a voltage code allows, 0 below every point's code
  function automatic int max_mhz_of_code(logic [7:0] code);
    int mhz;
    mhz = 0;
    for (int p = 0; p < NUM_POINTS; p++)
    if (code >= PMIC_CODE[p] && CLK_MHZ[p] > mhz) mhz = CLK_MHZ[p];
    return mhz;
  endfunction

  // ---------------------------------------------------------------------------
  // Handshake models
  // ---------------------------------------------------------------------------
  typedef enum int {
    ANSWER_ACK,
    ANSWER_NACK,
    ANSWER_NONE
  } lx_tb_answer_e;

  // One planned answer of the PMIC or clock-controller model. With late set,
  // the answer is given at its delay even when the request has been withdrawn.
  typedef struct {
    lx_tb_answer_e kind;
    real           delay_ns;
    bit            late;
  } lx_tb_plan_t;

  // One served request, times in ps, answer_ps negative when never answered
  typedef struct {
    real           request_ps;
    real           answer_ps;
    lx_tb_answer_e kind;
    logic [7:0]    code;
  } lx_tb_served_t;

endpackage
