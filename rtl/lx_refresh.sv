// =============================================================================
// lx_refresh.sv : refresh debt, idle power-down and self-refresh
// =============================================================================

module lx_refresh
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_cfg_if.dst     cfg,
    lx_seq_if.refresh seq,
    lx_ref_if.refresh refr,

    output logic refresh_issued_o
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int LEVEL_W = DEBT_W + 2;
  localparam int SUM_W = 16;
  localparam int LOG_W = 4;
  localparam int IDLE_W = 24;
  localparam int HIST_W = 3;

  // Ack latency allowed beyond the summed DRAM timings, in CK
  localparam int SLACK_CK = 64;
  localparam int MARGIN_EXTRA = 2;
  localparam int MARGIN_MAX = 2 ** LIMIT_W - 1;

  localparam int REFAB_UNITS = NUM_BANKS;
  localparam int REFPB_UNITS = 1;
  localparam int CATCHUP_GAP = 8;

  typedef logic signed [LEVEL_W-1:0] level_t;

  localparam level_t DEBT_MAX = level_t'(2 ** (DEBT_W - 1) - 1);
  localparam level_t DEBT_MIN = level_t'(-(2 ** (DEBT_W - 1)));
  localparam level_t UNIT = level_t'(1);
  localparam level_t REFAB_COST = level_t'(REFAB_UNITS);
  localparam level_t REFPB_COST = level_t'(REFPB_UNITS);
  localparam level_t CATCHUP_LEVEL = level_t'(CATCHUP_GAP);

  localparam logic [SUM_W-1:0] LATENCY_SLACK = SUM_W'(unsigned'(SLACK_CK + 3));
  localparam logic [SUM_W-1:0] MARGIN_ADD = SUM_W'(unsigned'(MARGIN_EXTRA));
  localparam logic [SUM_W-1:0] MARGIN_LIMIT = SUM_W'(unsigned'(MARGIN_MAX));

  function automatic level_t level_max(level_t a, level_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic level_t level_min(level_t a, level_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [TIM_W-1:0] tim_max(logic [TIM_W-1:0] a, logic [TIM_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [LOG_W-1:0] floor_log2(logic [REFI_W-1:0] value);
    logic [LOG_W-1:0] result;
    result = '0;
    for (int i = 0; i < REFI_W; i++) begin
      if (value[i]) result = i[LOG_W-1:0];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Interval and urgency margin
  // ---------------------------------------------------------------------------
  // The margin is the worst refresh ack latency in debt units, rounded up by
  // dividing with the largest power of two not above the interval. It only
  // moves when the timing set is reloaded, so it is built over several
  // register stages.
  logic [        2:0] refi_shift;
  logic [ REFI_W-1:0] interval_q;
  logic [ REFI_W-1:0] interval_last_q;
  logic [  TIM_W-1:0] rfc_max_q;
  logic [  TIM_W-1:0] pbr_q;
  logic [  SUM_W-1:0] close_ck_q;
  logic [  SUM_W-1:0] write_ck_q;
  logic [  SUM_W-1:0] power_ck_q;
  logic [  SUM_W-1:0] exit_ck_q;
  logic [  SUM_W-1:0] mode_ck_q;
  logic [  SUM_W-1:0] refresh_ck_q;
  logic [  TIM_W-1:0] refresh_max_q;
  logic [  SUM_W-1:0] busy_ck_q;
  logic [  SUM_W-1:0] wake_ck_q;
  logic [  SUM_W-1:0] active_ck_q;
  logic [  SUM_W-1:0] idle_ck_q;
  logic [  SUM_W-1:0] latency_cyc_q;
  logic [  LOG_W-1:0] interval_log_q;
  logic [  SUM_W-1:0] margin_raw;
  logic [LIMIT_W-1:0] margin_q;

  always_comb begin
    case (cfg.gcfg.ref_rate)
      RATE_QUARTER: refi_shift = 3'd1;
      RATE_HALF:    refi_shift = 3'd2;
      RATE_ONE:     refi_shift = 3'd3;
      RATE_TWO:     refi_shift = 3'd4;
      default:      refi_shift = 3'd5;
    endcase
  end

  assign margin_raw = (latency_cyc_q >> interval_log_q) + MARGIN_ADD;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_q      <= '0;
      interval_last_q <= '0;
      rfc_max_q       <= '0;
      pbr_q           <= '0;
      close_ck_q      <= '0;
      write_ck_q      <= '0;
      power_ck_q      <= '0;
      exit_ck_q       <= '0;
      mode_ck_q       <= '0;
      refresh_ck_q    <= '0;
      refresh_max_q   <= '0;
      busy_ck_q       <= '0;
      wake_ck_q       <= '0;
      active_ck_q     <= '0;
      idle_ck_q       <= '0;
      latency_cyc_q   <= '0;
      interval_log_q  <= '0;
      margin_q        <= MARGIN_LIMIT[LIMIT_W-1:0];
    end else begin
      // Pairs of timings
      interval_q <= cfg.timing.t_refi >> refi_shift;
      rfc_max_q <= tim_max(cfg.timing.t_rfc_ab, cfg.timing.t_rfc_pb);
      pbr_q <= cfg.timing.t_pbr2pbr;
      close_ck_q <= SUM_W'(cfg.timing.t_ras) + SUM_W'(cfg.timing.t_rp_ab);
      write_ck_q <= SUM_W'(cfg.timing.wl) + SUM_W'(cfg.timing.t_wr);
      power_ck_q <= SUM_W'(cfg.timing.t_cke) + SUM_W'(cfg.timing.t_xp);
      exit_ck_q <= SUM_W'(cfg.timing.t_xsr) + SUM_W'(cfg.timing.t_fc);
      mode_ck_q <= SUM_W'(cfg.timing.t_mrw) + SUM_W'(cfg.timing.t_mrr);

      // Sums
      refresh_max_q <= tim_max(rfc_max_q, pbr_q);
      busy_ck_q <= write_ck_q + power_ck_q;
      wake_ck_q <= exit_ck_q + mode_ck_q;
      refresh_ck_q <= SUM_W'(refresh_max_q) + close_ck_q;
      active_ck_q <= refresh_ck_q + busy_ck_q;
      idle_ck_q <= wake_ck_q + LATENCY_SLACK;
      latency_cyc_q <= (active_ck_q + idle_ck_q) >> 2;

      // Margin
      interval_last_q <= (interval_q == '0) ? '0 : interval_q - 1'b1;
      interval_log_q <= floor_log2(interval_q);
      margin_q <= (margin_raw > MARGIN_LIMIT) ? MARGIN_LIMIT[LIMIT_W-1:0] : margin_raw[LIMIT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Debt thresholds
  // ---------------------------------------------------------------------------
  level_t postpone;
  level_t pullin;
  level_t margin;
  level_t headroom_q;
  level_t headroom_less_q;
  level_t catchup_cap_q;
  level_t floor_cu_q;
  level_t floor_pb_q;
  level_t floor_ab_q;
  level_t limit_low_q;
  level_t urgent_pb_q;
  level_t urgent_ab_q;
  level_t due_pb_q;
  level_t due_ab_q;
  level_t target_q;

  assign postpone = level_t'(cfg.gcfg.ref_postpone);
  assign pullin   = level_t'(cfg.gcfg.ref_pullin);
  assign margin   = level_t'(margin_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headroom_q      <= '0;
      headroom_less_q <= '0;
      catchup_cap_q   <= '0;
      floor_cu_q      <= '0;
      floor_pb_q      <= '0;
      floor_ab_q      <= '0;
      limit_low_q     <= '0;
      urgent_pb_q     <= '0;
      urgent_ab_q     <= '0;
      due_pb_q        <= '0;
      due_ab_q        <= '0;
      target_q        <= '0;
    end else begin
      headroom_q      <= postpone - margin;
      headroom_less_q <= postpone - margin - UNIT;
      catchup_cap_q   <= postpone - CATCHUP_LEVEL;
      floor_cu_q      <= REFAB_COST - UNIT - pullin;
      floor_pb_q      <= REFPB_COST - pullin;
      floor_ab_q      <= REFAB_COST - pullin;
      limit_low_q     <= -pullin;

      urgent_pb_q     <= level_max(headroom_q, floor_pb_q);
      urgent_ab_q     <= level_max(headroom_q, floor_ab_q);
      due_pb_q        <= level_max(headroom_less_q, floor_pb_q);
      due_ab_q        <= level_max(headroom_less_q, floor_ab_q);
      target_q        <= level_max(level_min(catchup_cap_q, headroom_less_q), floor_cu_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Interval timer and debt
  // ---------------------------------------------------------------------------
  logic signed [DEBT_W-1:0] debt_q;
  logic        [REFI_W-1:0] timer_q;
  logic                     in_sr;
  logic                     in_pd;
  logic                     accrue;
  logic                     tick;
  logic                     paid;
  level_t                   debt;
  level_t                   debt_next;

  logic                     req_q;
  logic                     all_q;
  logic        [BANK_W-1:0] bank_q;
  logic                     urgent_q;

  assign in_sr  = (seq.pwr_state == PWR_SR) || (seq.pwr_state == PWR_SRPD);
  assign in_pd  = seq.pwr_state == PWR_PD;
  assign accrue = seq.ref_enable && !in_sr;
  assign tick   = accrue && !seq.ref_restart && (timer_q == '0);
  assign paid   = refr.ref_ack;
  assign debt   = level_t'(debt_q);

  // The refresh that the SRX-to-SRE rule needs can be issued at the pull-in
  // limit, and a refresh pulled in past the limit earns no credit.
  always_comb begin
    debt_next = debt;
    if (tick) debt_next = debt_next + UNIT;
    if (paid) begin
      debt_next = level_max(debt_next - (all_q ? REFAB_COST : REFPB_COST),
                            level_min(debt_next, limit_low_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
      debt_q  <= '0;
    end else begin
      // Cycles left in the interval
      if (!accrue || seq.ref_restart || tick) timer_q <= interval_last_q;
      else timer_q <= timer_q - 1'b1;

      // Saturate so that a stuck bank side can never wrap the debt
      if (debt_next > DEBT_MAX) debt_q <= DEBT_MAX[DEBT_W-1:0];
      else if (debt_next < DEBT_MIN) debt_q <= DEBT_MIN[DEBT_W-1:0];
      else debt_q <= debt_next[DEBT_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-bank round and refresh since self-refresh exit
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] round_q;
  logic [NUM_BANKS-1:0] round_next;
  logic [NUM_BANKS-1:0] round_free;
  logic [NUM_BANKS-1:0] round_closed;
  logic [NUM_BANKS-1:0] round_pool;
  logic [   BANK_W-1:0] pick;
  logic                 refab_seen_q;
  logic [NUM_BANKS-1:0] pb_seen_q;
  logic                 was_sr_q;
  logic                 sr_exit;
  logic                 rule_met;

  // Idle closed banks first, then idle open ones, then any left in the round
  assign round_free = ~round_q & ~refr.bank_pending;
  assign round_closed = round_free & ~refr.bank_open;
  assign round_pool   = (round_closed != '0) ? round_closed :
      (round_free != '0) ? round_free : ~round_q;
  assign sr_exit = was_sr_q && !in_sr;
  assign rule_met = refab_seen_q || (&pb_seen_q);

  always_comb begin
    pick = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (round_pool[b]) pick = b[BANK_W-1:0];
    end
  end

  always_comb begin
    round_next = round_q;
    if (paid) begin
      if (all_q) round_next = '0;
      else round_next[bank_q] = 1'b1;
    end
    if (&round_next) round_next = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_q      <= '0;

      // Start with the rule met, because reset also resets and initializes
      // the DRAM and leaves no SRX that a refresh must follow
      refab_seen_q <= 1'b1;
      pb_seen_q    <= '0;
      was_sr_q     <= 1'b0;
    end else begin
      round_q  <= round_next;
      was_sr_q <= in_sr;
      if (sr_exit) begin
        refab_seen_q <= 1'b0;
        pb_seen_q    <= '0;
      end else if (paid) begin
        if (all_q) refab_seen_q <= 1'b1;
        else pb_seen_q[bank_q] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle detection
  // ---------------------------------------------------------------------------
  logic              idle_now;
  logic [IDLE_W-1:0] idle_count_q;
  logic              pd_hit_q;
  logic              sr_hit_q;

  assign idle_now = seq.sched_empty && !(|seq.port_busy) && !(|seq.port_req) && !seq.phy_busy
      && !seq.cmd_req && !seq.pm_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count_q <= '0;
      pd_hit_q     <= 1'b0;
      sr_hit_q     <= 1'b0;
    end else begin
      if (!idle_now) idle_count_q <= '0;
      else if (idle_count_q != '1) idle_count_q <= idle_count_q + 1'b1;

      pd_hit_q <= idle_now && (cfg.gcfg.pd_idle != '0)
          && (idle_count_q >= IDLE_W'(cfg.gcfg.pd_idle));
      sr_hit_q <= idle_now && cfg.gcfg.sr_enable && (idle_count_q >= cfg.gcfg.sr_idle);
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh request
  // ---------------------------------------------------------------------------
  logic use_all;
  logic rule_refresh;
  logic floor_ok;
  logic urgent_now;
  logic due_now;
  logic catchup_need;
  logic catchup_ready;
  logic spare_refresh;
  logic entry_due;
  logic rule_need;
  logic want;
  logic new_req;
  logic withdraw;

  // Refresh is all-bank while the sequencer blocks. At four times the rate
  // the urgent REFPB comes every tREFI/32, which is shorter than tRFCpb, and
  // the REFPB stream would then hold off every all-bank command of a change.
  assign use_all = seq.ref_catchup || seq.pm_block || cfg.gcfg.ref_all_bank;
  assign rule_refresh = !rule_met && (seq.ref_catchup || sr_hit_q);
  assign floor_ok = rule_refresh || (use_all ? (debt >= floor_ab_q) : (debt >= floor_pb_q));
  assign urgent_now = use_all ? (debt >= urgent_ab_q) : (debt >= urgent_pb_q);
  assign due_now = use_all ? (debt >= due_ab_q) : (debt >= due_pb_q);
  assign catchup_need = (debt > target_q) || !rule_met;
  assign catchup_ready = !req_q && (debt <= target_q) && rule_met;
  assign entry_due = pd_hit_q || sr_hit_q;
  assign rule_need = sr_hit_q && !rule_met;

  // Refresh that does not get in the way of queued traffic
  assign spare_refresh = cfg.gcfg.ref_all_bank ?
      (debt >= REFAB_COST) && seq.sched_empty && (refr.bank_pending == '0) :
      (debt >= REFPB_COST) && (round_free != '0);

  // Only urgent refresh is raised while the sequencer blocks, so that none
  // lands inside tFC or between the commands of a change. Catch-up and the
  // debt limit still get their refresh. Once an idle entry is due, pull-in
  // stops so that it cannot hold the entry off, and only due refresh and the
  // refresh that self-refresh entry needs are raised, as in power-down.
  always_comb begin
    if (in_sr) want = 1'b0;
    else if (seq.ref_catchup) want = urgent_now || catchup_need;
    else if (seq.pm_block) want = urgent_now;
    else if (in_pd || entry_due) want = due_now || rule_need;
    else want = urgent_now || idle_now || spare_refresh;
  end

  // A pending idle entry holds back pull-in, so that the entry is not
  // withdrawn and raced by a new request every interval. A due refresh still
  // goes first.
  assign new_req = seq.ref_enable && !req_q && want && floor_ok
      && (due_now || !(refr.pd_req || refr.sr_req));

  // A request still waiting when the sequencer starts to block is dropped in
  // that same cycle unless it is urgent or a catch-up REFAB. The bank side
  // issues a refresh only while its request stands, so a pull-in REFPB cannot
  // slip in after the PREA of a change and hold the catch-up back by tRFCpb.
  assign withdraw = req_q && seq.pm_block && !urgent_q && !(seq.ref_catchup && all_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q    <= 1'b0;
      all_q    <= 1'b0;
      bank_q   <= '0;
      urgent_q <= 1'b0;
    end else begin
      if (!seq.ref_enable || paid || withdraw) begin
        req_q    <= 1'b0;
        urgent_q <= 1'b0;
      end else if (new_req) begin
        req_q    <= 1'b1;
        all_q    <= use_all;
        bank_q   <= pick;
        urgent_q <= urgent_now;
      end else if (req_q) begin
        urgent_q <= urgent_q || (all_q ? (debt >= urgent_ab_q) : (debt >= urgent_pb_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle power states
  // ---------------------------------------------------------------------------
  logic              pd_q;
  logic              sr_q;
  logic              wake_q;
  logic              race_q;
  logic              owned_q;
  logic              owned_next;
  logic              wake_event;
  logic              pwr_active;
  logic              pd_allowed;
  logic              sr_allowed;
  logic [HIST_W-1:0] asked_q;

  assign pwr_active = seq.pwr_state == PWR_ACTIVE;
  assign pd_allowed = idle_now && pwr_active && !req_q && !new_req;
  assign sr_allowed = idle_now && (pwr_active || in_pd) && !req_q && !new_req;

  // A low-power state counts as ours only if one of our requests was seen
  // shortly before it was reached. The sequencer parks the channel in
  // self-refresh on its own during a change, and that state must not be woken
  // here.
  assign owned_next = !pwr_active && (owned_q || (|asked_q));
  assign wake_event = !idle_now || seq.pm_wake || (in_pd && (due_now || req_q)) || race_q;

  // The entry requests are registered to keep the port request flags off the
  // slot arbiter path. An entry can therefore still issue in the cycle that
  // work or a refresh arrives, and race_q then wakes the state at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pd_q    <= 1'b0;
      sr_q    <= 1'b0;
      wake_q  <= 1'b0;
      race_q  <= 1'b0;
      owned_q <= 1'b0;
      asked_q <= '0;
    end else begin
      pd_q    <= seq.ref_enable && pd_allowed && pd_hit_q && !(sr_hit_q && rule_met) && !wake_q;
      sr_q    <= seq.ref_enable && sr_allowed && sr_hit_q && rule_met && !wake_q;
      race_q  <= (refr.pd_req || refr.sr_req) && (!idle_now || new_req);
      owned_q <= owned_next;
      wake_q  <= owned_next && (wake_q || wake_event);
      asked_q <= {asked_q[HIST_W-2:0], refr.pd_req || refr.sr_req};
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign refr.ref_req         = req_q && !withdraw;
  assign refr.ref_all         = all_q;
  assign refr.ref_bank        = bank_q;
  assign refr.ref_urgent      = urgent_q;
  assign refr.pd_req          = pd_q && pwr_active && !req_q;
  assign refr.sr_req          = sr_q && (pwr_active || in_pd) && !req_q;
  assign refr.wake_req        = wake_q && !pwr_active;
  assign seq.ref_catchup_done = seq.ref_catchup && catchup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) refresh_issued_o <= 1'b0;
    else refresh_issued_o <= paid;
  end

endmodule
