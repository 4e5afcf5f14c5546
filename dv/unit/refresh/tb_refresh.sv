// =============================================================================
// tb_refresh.sv : unit testbench of the refresh and idle power unit
// =============================================================================

module tb_refresh;
  import lx_pkg::*;

  localparam int SEED = 7;
  localparam int NUM_CONFIGS = 42;
  localparam int CONFIG_CYCLES = 60000;
  localparam int EAGER_DELAY = 16;
  localparam int LAZY_DELAY = 400;
  localparam int WAKE_LIMIT = 4;
  localparam int CATCHUP_LIMIT = 20000;
  localparam int PULLIN_SETTLE_MAX = 10000;
  localparam int LEADS[4] = '{-1, 0, 1, 3};
  localparam int SLOW_TARGET = 8000;
  localparam int RULE_IDLE = 16;
  localparam int RULE_GAP = 2;
  localparam int RULE_ENTRY_GAP = 3;

  logic clk;
  logic rst_n;
  logic refresh_issued;
  int   errors;
  int   passed;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_ref_if refr ();

  lx_refresh dut (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .refr            (refr),
      .refresh_issued_o(refresh_issued)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;


  function automatic void finish_test();
    $display("refresh: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "refresh failed");
    end
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) finish_test();
  endtask

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int unsigned rate;
  bit          all_bank;
  int          postpone;
  int          pullin;
  int unsigned t_refi;
  int unsigned pd_idle;
  bit          sr_enable;
  int unsigned sr_idle;
  bit          lazy;
  int unsigned tck_ps;
  int unsigned urgent_budget;
  int unsigned pbr_cycles;
  int unsigned rfc_cycles;
  int unsigned interval;
  int          margin;
  bit          slow_interval;

  function automatic int unsigned ck(input int unsigned ps);
    return (ps + tck_ps - 1) / tck_ps;
  endfunction

  // Refresh interval from the multiplier in quarters, with a plain divide
  function automatic int unsigned model_interval(input int unsigned refi, input int unsigned code);
    int unsigned quarters;
    case (code)
      0:       quarters = 1;
      1:       quarters = 2;
      2:       quarters = 4;
      3:       quarters = 8;
      default: quarters = 16;
    endcase
    return (refi * 4) / (8 * quarters);
  endfunction

  task automatic pick_config(input int index);
    int unsigned point;
    int unsigned target;
    int unsigned wl;
    int unsigned sum_ck;
    int unsigned rfc;

    rate                 = index % 7;
    all_bank             = (index / 7) % 2 == 1;
    point                = $urandom_range(3);
    tck_ps               = 625 << point;
    wl                   = (point == 0) ? 14 : (point == 1) ? 8 : 4;

    cfg.timing           = '0;
    cfg.timing.t_rfc_ab  = TIM_W'(ck(280000));
    cfg.timing.t_rfc_pb  = TIM_W'(ck(140000));
    cfg.timing.t_pbr2pbr = TIM_W'(ck(90000));
    cfg.timing.t_ras     = TIM_W'(ck(42000));
    cfg.timing.t_rp_ab   = TIM_W'(ck(21000));
    cfg.timing.t_wr      = TIM_W'(ck(18000));
    cfg.timing.t_cke     = TIM_W'(ck(7500) < 4 ? 4 : ck(7500));
    cfg.timing.t_xp      = TIM_W'(ck(7500) < 4 ? 4 : ck(7500));
    cfg.timing.t_xsr     = TIM_W'(ck(287500));
    cfg.timing.t_fc      = TIM_W'(ck(250000));
    cfg.timing.t_mrw     = TIM_W'(ck(10000) < 10 ? 10 : ck(10000));
    cfg.timing.t_mrr     = 12'd8;
    cfg.timing.wl        = TIM_W'(wl);

    // The interval is that of a 3.9 us tREFI at x4 or up to twice as long,
    // whatever the code, so that the debt moves quickly in a short run
    target               = slow_interval ? SLOW_TARGET : $urandom_range(96 >> point, 48 >> point);
    t_refi               = (target << ((rate >= 4) ? 5 : rate + 1)) + $urandom_range(3);
    cfg.timing.t_refi    = REFI_W'(t_refi);
    interval             = model_interval(t_refi, rate);
    if (interval == 0) interval = 1;

    rfc = cfg.timing.t_rfc_ab;
    if (cfg.timing.t_rfc_pb > rfc) rfc = cfg.timing.t_rfc_pb;
    if (cfg.timing.t_pbr2pbr > rfc) rfc = cfg.timing.t_pbr2pbr;
    sum_ck = rfc + cfg.timing.t_ras + cfg.timing.t_rp_ab + wl + cfg.timing.t_wr
        + cfg.timing.t_cke + cfg.timing.t_xp + cfg.timing.t_xsr + cfg.timing.t_fc
        + cfg.timing.t_mrw + cfg.timing.t_mrr;
    urgent_budget = sum_ck / 4;
    margin = spec_margin(sum_ck, interval);
    pbr_cycles = (cfg.timing.t_pbr2pbr + 3) / 4;
    rfc_cycles = (cfg.timing.t_rfc_ab + 3) / 4;

    postpone = $urandom_range(127, 40);
    pullin = $urandom_range(127, 8);
    if (index == 0) begin
      postpone = 64;
      pullin   = 64;
    end
    // Pull-in alone, power-down alone, or power-down and self-refresh
    case (index / 14)
      0: begin
        pd_idle   = 0;
        sr_enable = 1'b0;
        lazy      = 1'b0;
      end
      1: begin
        pd_idle   = $urandom_range(400, 1);
        sr_enable = 1'b0;
        lazy      = $urandom_range(1) == 0;
        postpone  = $urandom_range(64, 32);
        pullin    = $urandom_range(32, 8);
      end
      default: begin
        pd_idle   = ($urandom_range(3) == 0) ? 0 : $urandom_range(400, 1);
        sr_enable = 1'b1;
        lazy      = $urandom_range(1) == 0;
      end
    endcase
    sr_idle = ($urandom_range(1) == 0) ? $urandom_range(40, 0) : $urandom_range(3000, 0);

    cfg.gcfg = '0;
    cfg.gcfg.ref_all_bank = all_bank;
    cfg.gcfg.ref_rate = RATE_W'(index % 7);
    cfg.gcfg.ref_postpone = LIMIT_W'(postpone);
    cfg.gcfg.ref_pullin = LIMIT_W'(pullin);
    cfg.gcfg.pd_idle = 16'(pd_idle);
    cfg.gcfg.sr_enable = sr_enable;
    cfg.gcfg.sr_idle = 24'(sr_idle);

    $display(
        "config %0d: rate %0d %s P %0d L %0d interval %0d margin %0d budget %0d/%0d pd %0d sr %0d/%0d %s",
        index, index % 7, all_bank ? "all-bank" : "per-bank", postpone, pullin, interval, margin,
        urgent_budget, pbr_cycles, pd_idle, sr_enable, sr_idle, lazy ? "lazy" : "eager");
  endtask

  // ---------------------------------------------------------------------------
  // Sequencer and traffic
  // ---------------------------------------------------------------------------
  typedef enum int {
    TR_IDLE,
    TR_WAKE,
    TR_BUSY
  } traffic_e;

  typedef enum int {
    SQ_NONE,
    SQ_FW_WAKE,
    SQ_FW_CMD,
    SQ_CHG_WAKE,
    SQ_CHG_DRAIN,
    SQ_CHG_CATCHUP,
    SQ_CHG_PRESTAGE,
    SQ_CHG_PARK,
    SQ_CHG_RESUME
  } seq_e;

  traffic_e    traffic;
  seq_e        sequence_state;
  int unsigned traffic_left;
  int unsigned seq_left;
  int unsigned catchup_wait;
  bit          use_cmd_wake;
  bit          hold_catchup;
  bit          seq_owns_sr;
  lx_pwr_e     pwr;

  // Directed cases start their own change or firmware command on an idle channel
  bit          directed;
  bit          start_change;
  bit          start_command;

  always @(posedge clk) begin
    if (!rst_n) begin
      traffic           <= TR_IDLE;
      traffic_left      <= 200;
      sequence_state    <= SQ_NONE;
      seq_left          <= 0;
      catchup_wait      <= 0;
      seq_owns_sr       <= 1'b0;
      seq.sched_empty   <= 1'b1;
      seq.port_busy     <= '0;
      seq.port_req      <= '0;
      seq.phy_busy      <= 1'b0;
      seq.cmd_req       <= 1'b0;
      seq.pm_block      <= 1'b0;
      seq.pm_wake       <= 1'b0;
      seq.ref_catchup   <= 1'b0;
      seq.ref_restart   <= 1'b0;
      refr.bank_pending <= '0;
      refr.bank_open    <= '0;
    end else begin
      seq.ref_restart <= 1'b0;

      // Traffic bursts and idle stretches
      case (traffic)
        TR_IDLE: begin
          seq.sched_empty   <= 1'b1;
          seq.port_busy     <= '0;
          seq.phy_busy      <= 1'b0;
          refr.bank_pending <= '0;
          if (traffic_left > 0) traffic_left <= traffic_left - 1;
          else if (sequence_state == SQ_NONE && !directed) begin
            traffic      <= TR_WAKE;
            seq.port_req <= 3'($urandom_range(7, 1));
          end
        end
        TR_WAKE: begin
          if (pwr == PWR_ACTIVE && sequence_state == SQ_NONE) begin
            traffic <= TR_BUSY;
            traffic_left <= ($urandom_range(
                2
            ) == 0) ? $urandom_range(
                40, 5
            ) : $urandom_range(
                2000, 10
            );
            seq.port_req <= '0;
          end
        end
        default: begin
          seq.sched_empty <= $urandom_range(7) == 0;
          seq.port_busy   <= 3'($urandom_range(7, 1));
          seq.phy_busy    <= $urandom_range(1) == 0;
          if ($urandom_range(15) == 0) refr.bank_pending <= NUM_BANKS'($urandom);
          if ($urandom_range(15) == 0) refr.bank_open <= NUM_BANKS'($urandom);
          if (traffic_left > 0) traffic_left <= traffic_left - 1;
          else begin
            traffic <= TR_IDLE;
            traffic_left <= ($urandom_range(
                3
            ) == 0) ? $urandom_range(
                12000, 3000
            ) : $urandom_range(
                2500, 10
            );
          end
        end
      endcase

      // Firmware commands and frequency changes
      case (sequence_state)
        SQ_NONE: begin
          // A stray restart checks that the partial interval is dropped
          if ($urandom_range(3000) == 0 && !directed) seq.ref_restart <= 1'b1;
          if (start_change) begin
            sequence_state <= SQ_CHG_WAKE;
            seq.pm_block   <= 1'b1;
            seq.pm_wake    <= 1'b1;
          end else if (start_command) begin
            sequence_state <= SQ_FW_WAKE;
            use_cmd_wake   <= 1'b0;
            seq.pm_block   <= 1'b1;
          end else if (!directed && $urandom_range(6000) == 0) begin
            sequence_state <= SQ_FW_WAKE;
            use_cmd_wake   <= $urandom_range(1) == 0;
            seq.pm_block   <= 1'b1;
          end else if (!directed && $urandom_range(9000) == 0) begin
            sequence_state <= SQ_CHG_WAKE;
            seq.pm_block   <= 1'b1;
            seq.pm_wake    <= 1'b1;
          end
        end
        SQ_FW_WAKE: begin
          seq.cmd_req <= use_cmd_wake;
          seq.pm_wake <= !use_cmd_wake;
          if (pwr == PWR_ACTIVE) begin
            sequence_state <= SQ_FW_CMD;
            seq.cmd_req    <= 1'b1;
            seq.pm_wake    <= 1'b0;
            seq_left       <= $urandom_range(12, 1);
          end
        end
        SQ_FW_CMD: begin
          if (seq_left > 0) seq_left <= seq_left - 1;
          else begin
            sequence_state <= SQ_NONE;
            seq.cmd_req    <= 1'b0;
            seq.pm_block   <= 1'b0;
          end
        end
        SQ_CHG_WAKE: begin
          if (pwr == PWR_ACTIVE) begin
            sequence_state <= SQ_CHG_DRAIN;
            seq.pm_wake    <= 1'b0;
          end
        end
        SQ_CHG_DRAIN: begin
          if (traffic != TR_BUSY) begin
            sequence_state  <= SQ_CHG_CATCHUP;
            seq.ref_catchup <= 1'b1;
            catchup_wait    <= 0;
            hold_catchup    <= $urandom_range(1) == 0;
          end
        end
        SQ_CHG_CATCHUP: begin
          catchup_wait <= catchup_wait + 1;
          if (catchup_wait > CATCHUP_LIMIT) begin
            fail("catch-up never finished");
            sequence_state <= SQ_CHG_PRESTAGE;
          end
          if (seq.ref_catchup_done) begin
            sequence_state <= SQ_CHG_PRESTAGE;
            seq_left       <= $urandom_range(60, 5);
            if (!hold_catchup) seq.ref_catchup <= 1'b0;
          end
        end
        SQ_CHG_PRESTAGE: begin
          // The bank side serves a pending refresh before it issues SRE
          if (seq_left > 0) seq_left <= seq_left - 1;
          else if (!refr.ref_req) begin
            sequence_state <= SQ_CHG_PARK;
            seq_owns_sr    <= 1'b1;
            seq_left       <= $urandom_range(300, 10);
          end
        end
        SQ_CHG_PARK: begin
          if (seq_left == 5) seq.ref_restart <= 1'b1;
          if (seq_left > 0) seq_left <= seq_left - 1;
          else begin
            sequence_state <= SQ_CHG_RESUME;
            seq_owns_sr    <= 1'b0;
            seq_left       <= $urandom_range(40, 10);
          end
        end
        default: begin
          if (seq_left > 0) seq_left <= seq_left - 1;
          else begin
            sequence_state  <= SQ_NONE;
            seq.pm_block    <= 1'b0;
            seq.ref_catchup <= 1'b0;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Bank side
  // ---------------------------------------------------------------------------
  bit          ack_urgent_seen;
  int unsigned pd_seen;
  int unsigned sr_seen;
  int unsigned wake_seen;
  bit          owned;
  int unsigned srpd_left;
  int unsigned entry_delay;
  longint      now;
  longint      last_urgent_ack;
  longint      last_ack;
  longint      ack_time;
  longint      spacing_end;
  bit          ack_pending;
  bit          long_gap;
  int unsigned urgent_bound;
  bit          ack_q;
  bit          hold_pullin;

  // The bank unit issues a refresh only while its request stands, so a
  // request withdrawn in the cycle of the ack is not acknowledged
  assign seq.pwr_state = pwr;
  assign refr.ref_ack  = ack_q && refr.ref_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      pwr             <= PWR_ACTIVE;
      ack_q           <= 1'b0;
      ack_urgent_seen <= 1'b0;
      pd_seen         <= 0;
      sr_seen         <= 0;
      wake_seen       <= 0;
      owned           <= 1'b0;
      srpd_left       <= 0;
      entry_delay     <= 1;
      now             <= 0;
      last_urgent_ack <= 0;
      last_ack        <= 0;
      ack_time        <= 0;
      ack_pending     <= 1'b0;
    end else begin
      ack_q <= 1'b0;

      // Refresh ack after a random delay, bounded once the request is urgent.
      // Only an urgent refresh long after the last one may take the whole
      // budget. Back-to-back urgent refreshes find the banks closed and are
      // spaced by tPBR2PBR or tRFCab alone.
      now   <= now + 1;
      if (refr.ref_ack && refr.ref_urgent) last_urgent_ack <= now;
      if (refr.ref_ack) last_ack <= now;
      long_gap     = (now - last_urgent_ack) > 4 * urgent_budget;
      urgent_bound = long_gap ? urgent_budget : 2;
      spacing_end  = last_ack + (refr.ref_all ? rfc_cycles : pbr_cycles);

      if (!refr.ref_req || refr.ref_ack) begin
        ack_pending     <= 1'b0;
        ack_urgent_seen <= 1'b0;
      end else if (!ack_pending) begin
        ack_pending <= 1'b1;
        ack_urgent_seen <= refr.ref_urgent;
        ack_time <= now + (refr.ref_urgent ? $urandom_range(
            urgent_bound, 1
        ) : $urandom_range(
            lazy ? LAZY_DELAY : EAGER_DELAY, 1
        ));
      end else if (refr.ref_urgent && !ack_urgent_seen) begin
        ack_urgent_seen <= 1'b1;
        if (ack_time > now + urgent_bound) ack_time <= now + $urandom_range(urgent_bound, 1);
      end else if (pwr == PWR_ACTIVE && now >= ack_time && now >= spacing_end
                   && !(hold_pullin && !seq.pm_block && !refr.ref_urgent)) begin
        ack_q <= 1'b1;
      end

      // Power-state commands
      if (!refr.pd_req && !refr.sr_req) entry_delay <= $urandom_range(6, 1);
      pd_seen   <= refr.pd_req ? pd_seen + 1 : 0;
      sr_seen   <= refr.sr_req ? sr_seen + 1 : 0;
      wake_seen <= refr.wake_req ? wake_seen + 1 : 0;
      if (sequence_state == SQ_CHG_PRESTAGE && seq_left == 0 && !refr.ref_req) begin
        pwr       <= PWR_SR;
        srpd_left <= 3;
      end else if (sequence_state == SQ_CHG_PARK) begin
        if (srpd_left > 0) srpd_left <= srpd_left - 1;
        else if (seq_left > 1) pwr <= PWR_SRPD;
        else pwr <= PWR_SR;
      end else if (sequence_state == SQ_CHG_RESUME && (pwr != PWR_ACTIVE) && !owned) begin
        pwr <= PWR_ACTIVE;
      end else if (pwr == PWR_ACTIVE && sr_seen > entry_delay && !refr.ref_ack) begin
        pwr   <= PWR_SR;
        owned <= 1'b1;
      end else if (pwr == PWR_ACTIVE && pd_seen > entry_delay && !refr.ref_ack) begin
        pwr   <= PWR_PD;
        owned <= 1'b1;
      end else if (pwr == PWR_PD && sr_seen > 1) begin
        pwr   <= PWR_ACTIVE;
        owned <= 1'b0;
      end else if (pwr == PWR_SR && owned && !refr.wake_req && $urandom_range(200) == 0) begin
        pwr <= PWR_SRPD;
      end else if (wake_seen > $urandom_range(WAKE_LIMIT - 1)) begin
        if (pwr == PWR_SRPD) pwr <= PWR_SR;
        else begin
          pwr   <= PWR_ACTIVE;
          owned <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference debt model and checks
  // ---------------------------------------------------------------------------
  int                debt;
  int unsigned       timer;
  int unsigned       idle_count;
  bit                idle;
  bit                idle_q;
  bit                in_sr;
  bit                was_sr;
  bit                refab_since_srx;
  bit          [7:0] banks_since_srx;
  bit          [7:0] round_banks;
  int unsigned       wake_pending;
  int unsigned       settle;
  int unsigned       count_pb;
  int unsigned       count_ab;
  int unsigned       count_rounds;
  int unsigned       count_pd;
  int unsigned       count_sr;
  int unsigned       count_wake_traffic;
  int unsigned       count_wake_refresh;
  int unsigned       count_catchup;
  int unsigned       count_catchup_rule;
  int unsigned       catchup_idle;
  bit                ref_req_q;
  logic        [7:0] pending_q;
  logic        [7:0] open_q;
  logic        [7:0] round_q;
  bit                catchup_q;
  bit                pm_block_q;
  bit                ref_ack_q;
  bit                ref_enable_q;
  int unsigned       count_withdrawn;
  int unsigned       count_blocked_acks;
  int unsigned       count_blocked;
  int unsigned       count_pullin;
  int unsigned       count_urgent;
  bit                pd_req_q;
  bit                sr_req_q;
  bit                wake_req_q;
  lx_pwr_e           prev_pwr;
  int unsigned       pullin_slack;
  int                debt_seen;
  int unsigned       entry_wait;
  int unsigned       rule_wait;
  int unsigned       count_level_checks;
  int unsigned       count_entry_checks;
  int unsigned       count_rule_checks;

  int unsigned       refresh_time;
  int unsigned       pullin_settle;

  // Idle time after which an eager bank side must have pulled in fully
  always_comb begin
    real net_rate;
    refresh_time = all_bank ? rfc_cycles : pbr_cycles;
    if (refresh_time < EAGER_DELAY + 3) refresh_time = EAGER_DELAY + 3;
    net_rate = (all_bank ? 8.0 : 1.0) / refresh_time - 1.0 / interval;
    if (net_rate <= 0.0) pullin_settle = 0;
    else pullin_settle = int'((postpone + pullin + 8) / net_rate);
    if (pullin_settle > PULLIN_SETTLE_MAX) pullin_settle = 0;
    pullin_slack = (refresh_time + 4) / interval + 1;
  end
  assign idle = seq.sched_empty && (seq.port_busy == '0) && (seq.port_req == '0)
      && !seq.phy_busy && !seq.cmd_req && !seq.pm_block;
  assign in_sr = (pwr == PWR_SR) || (pwr == PWR_SRPD);

  always @(posedge clk) begin
    if (!rst_n) begin
      debt            <= 0;
      timer           <= 0;
      idle_count      <= 0;
      was_sr          <= 1'b0;
      refab_since_srx <= 1'b1;
      banks_since_srx <= '0;
      round_banks     <= '0;
      wake_pending    <= 0;
      settle          <= 0;
      idle_q          <= 1'b0;
      debt_seen       <= 0;
      entry_wait      <= 0;
      rule_wait       <= 0;
      pd_req_q        <= 1'b0;
      sr_req_q        <= 1'b0;
      wake_req_q      <= 1'b0;
      catchup_idle    <= 0;
      ref_req_q       <= 1'b0;
      catchup_q       <= 1'b0;
      pm_block_q      <= 1'b0;
      ref_ack_q       <= 1'b0;
      ref_enable_q    <= 1'b0;
    end else begin : model
      int next_debt;
      next_debt = debt;

      // Accrual
      if (!seq.ref_enable || in_sr || seq.ref_restart) timer <= 0;
      else if (timer + 1 >= interval) begin
        timer <= 0;
        next_debt++;
      end else timer <= timer + 1;

      // Payment and round coverage. A refresh pulled in past the limit earns
      // no credit, so the debt stops at minus PULLIN.
      if (refr.ref_ack) begin
        int paid_debt;
        paid_debt = next_debt - (refr.ref_all ? 8 : 1);
        if (paid_debt < -pullin) paid_debt = (next_debt < -pullin) ? next_debt : -pullin;
        next_debt = paid_debt;
        if (refr.ref_all) begin
          count_ab++;
          refab_since_srx <= 1'b1;
          round_banks     <= '0;
        end else begin
          count_pb++;
          banks_since_srx[refr.ref_bank] <= 1'b1;
          `FAIL_IF(round_banks[refr.ref_bank], $sformatf(
                   "bank %0d refreshed twice in a round", refr.ref_bank))
          if ((round_banks | (8'd1 << refr.ref_bank)) == 8'hff) begin
            round_banks <= '0;
            count_rounds++;
          end else round_banks[refr.ref_bank] <= 1'b1;
        end
        if (refr.ref_urgent) count_urgent++;
      end
      debt   <= next_debt;

      was_sr <= in_sr;
      if (was_sr && !in_sr) begin
        refab_since_srx <= 1'b0;
        banks_since_srx <= '0;
      end

      // Debt limits and agreement with the design
      `FAIL_IF(next_debt > postpone, $sformatf("debt %0d above postpone %0d", next_debt, postpone))
      `FAIL_IF(next_debt < -pullin, $sformatf("debt %0d below pull-in %0d", next_debt, pullin))
      `FAIL_IF(int'(dut.debt_q) != debt, $sformatf("design debt %0d, model %0d", dut.debt_q, debt))

      // Pull-in reaches its floor on a long idle stretch with the bank eager
      if (idle && pwr == PWR_ACTIVE && !lazy && pd_idle == 0 && !sr_enable) begin
        settle <= settle + 1;
        if (pullin_settle != 0 && settle == pullin_settle) begin
          count_pullin++;
          `FAIL_IF(debt > (all_bank ? 8 : 1) - pullin + int'(pullin_slack),
                   $sformatf("pull-in stopped at debt %0d, limit %0d", debt, pullin))
        end
      end else settle <= 0;

      // Idle entry
      idle_count <= idle ? idle_count + 1 : 0;
      pd_req_q   <= refr.pd_req;
      sr_req_q   <= refr.sr_req;
      wake_req_q <= refr.wake_req;
      if (refr.pd_req && !pd_req_q) begin
        `FAIL_IF(pd_idle == 0 || idle_count < pd_idle,
                 $sformatf("power-down requested after %0d idle cycles", idle_count))
      end
      if (refr.sr_req && !sr_req_q) begin
        `FAIL_IF(!sr_enable || idle_count < sr_idle, "self-refresh requested too early")
        `FAIL_IF(!refab_since_srx && banks_since_srx != 8'hff,
                 "self-refresh requested with no refresh since exit")
      end
      prev_pwr <= pwr;
      if (pwr == PWR_PD && prev_pwr == PWR_ACTIVE) count_pd++;
      if (pwr == PWR_SR && prev_pwr == PWR_ACTIVE && owned) count_sr++;

      // Power-state requests only after an idle cycle, one at a time
      idle_q <= idle;
      `FAIL_IF((refr.pd_req || refr.sr_req) && (!idle_q || refr.ref_req),
               "power-state request while busy or refreshing")
      `FAIL_IF(refr.pd_req && (refr.sr_req || pwr != PWR_ACTIVE), "power-down request out of place")
      `FAIL_IF(refr.sr_req && pwr != PWR_ACTIVE && pwr != PWR_PD,
               "self-refresh request out of place")
      `FAIL_IF(refr.wake_req && pwr == PWR_ACTIVE, "wake request while active")

      // Wake within a few cycles of traffic or a firmware command
      if (owned && pwr != PWR_ACTIVE && !refr.wake_req
          && (seq.port_req != '0 || seq.cmd_req || seq.pm_wake))
        wake_pending <= wake_pending + 1;
      else wake_pending <= 0;
      `FAIL_IF(wake_pending > WAKE_LIMIT, "no wake on traffic")
      if (refr.wake_req && !wake_req_q) begin
        `FAIL_IF(!owned, "wake requested for a state the sequencer owns")
        if (owned && (seq.port_req != '0 || !idle)) count_wake_traffic++;
        else if (owned && pwr == PWR_PD) count_wake_refresh++;
      end

      // Urgency at the level of the specification
      debt_seen <= debt;
      if (seq.ref_enable && refr.ref_req && !ref_req_q) begin
        count_level_checks++;
        `FAIL_IF(refr.ref_urgent != (debt_seen >= urgent_level(refr.ref_all)),
                     $sformatf("refresh raised with urgent %0d at debt %0d, urgent level %0d",
                               refr.ref_urgent, debt_seen, urgent_level(refr.ref_all)))
      end
      if (seq.ref_enable && refr.ref_req && ref_req_q && debt_seen >= urgent_level(refr.ref_all))
        `FAIL_IF(!refr.ref_urgent, $sformatf("refresh not urgent at debt %0d", debt_seen))

      // Once an idle entry is due, only due refresh and the self-refresh rule
      // raise a request, and power-down follows at once
      begin
        bit pd_due;
        bit sr_due;
        bit sr_reached;
        bit rule_open;
        pd_due     = pd_idle != 0 && idle_count >= pd_idle + 3;
        sr_due     = sr_enable && idle_count >= sr_idle + 3;
        rule_open  = !refab_since_srx && banks_since_srx != 8'hff;

        // The refresh that self-refresh entry needs may come from SR_IDLE on
        sr_reached = sr_enable && idle_count >= sr_idle;
        if (seq.ref_enable && refr.ref_req && !ref_req_q && (pd_due || sr_due)
            && (pwr == PWR_ACTIVE || pwr == PWR_PD)) begin
          count_entry_checks++;
          `FAIL_IF(debt_seen < due_level(refr.ref_all) && !(sr_reached && rule_open),
                       $sformatf("refresh raised at debt %0d with an idle entry due, due level %0d",
                                 debt_seen, due_level(refr.ref_all)))
        end
        if (seq.ref_enable && pd_due && pwr == PWR_ACTIVE && !(sr_due && rule_open)
            && !refr.ref_req && !refr.pd_req && !refr.sr_req)
          entry_wait <= entry_wait + 1;
        else entry_wait <= 0;
        `FAIL_IF(entry_wait > 4, $sformatf("no idle entry after %0d idle cycles", idle_count))
        if (seq.ref_enable && sr_due && rule_open && pwr == PWR_PD && owned && !refr.wake_req)
          rule_wait <= rule_wait + 1;
        else rule_wait <= 0;
        if (seq.ref_enable && sr_due && rule_open && pwr == PWR_PD && owned) count_rule_checks++;
        `FAIL_IF(rule_wait > 4, "power-down not left for the refresh self-refresh entry needs")
      end

      // REFPB picks an idle closed bank of the round, then an idle open one
      pending_q <= refr.bank_pending;
      open_q    <= refr.bank_open;
      round_q   <= round_banks;
      if (refr.ref_req && !ref_req_q && !refr.ref_all) begin
        logic [7:0] idle_closed;
        logic [7:0] idle_any;
        idle_any    = ~round_q & ~pending_q;
        idle_closed = idle_any & ~open_q;
        if (idle_closed != '0 && !idle_closed[refr.ref_bank])
          fail($sformatf("REFPB to bank %0d while an idle closed bank was left", refr.ref_bank));
        else
          `FAIL_IF(idle_any != '0 && !idle_any[refr.ref_bank], $sformatf(
                   "REFPB to bank %0d while an idle bank was left", refr.ref_bank))
        `FAIL_IF(round_q[refr.ref_bank], "REFPB to a bank already refreshed in the round")
      end

      // Catch-up keeps a REFAB requested until it is done
      if (sequence_state == SQ_CHG_CATCHUP && !seq.ref_catchup_done && !refr.ref_req
          && (debt >= 8 - pullin || (!refab_since_srx && banks_since_srx != 8'hff)))
        catchup_idle <= catchup_idle + 1;
      else catchup_idle <= 0;
      `FAIL_IF(catchup_idle > 3, "catch-up not refreshing")
      ref_req_q <= refr.ref_req;
      catchup_q <= seq.ref_catchup;
      `FAIL_IF(catchup_q && refr.ref_req && !ref_req_q && !refr.ref_all,
               "catch-up refresh is not REFAB")

      // Only urgent refresh is raised while the sequencer blocks, catch-up aside
      pm_block_q <= seq.pm_block;
      if (refr.ref_req && !ref_req_q && pm_block_q && !catchup_q) begin
        `FAIL_IF(!refr.ref_urgent, "non-urgent refresh raised while the sequencer blocks")
        if (refr.ref_urgent) count_blocked++;
      end

      // A request falls without its ack only as the sequencer starts to block,
      // and only urgent refresh and the catch-up REFAB issue while it blocks
      ref_ack_q    <= refr.ref_ack;
      ref_enable_q <= seq.ref_enable;
      if (ref_enable_q && ref_req_q && !ref_ack_q && !refr.ref_req) begin
        count_withdrawn++;
        `FAIL_IF(!seq.pm_block || refr.ref_urgent || (seq.ref_catchup && refr.ref_all),
                 "refresh request withdrawn outside a block, or urgent or catch-up")
      end
      if (refr.ref_ack && seq.pm_block) begin
        count_blocked_acks++;
        `FAIL_IF(!refr.ref_urgent && !(seq.ref_catchup && refr.ref_all),
                 $sformatf("non-urgent %s issued while the sequencer blocks",
                           refr.ref_all ? "REFAB" : "REFPB"))
      end

      if (sequence_state == SQ_CHG_CATCHUP && catchup_wait == 0 && !refab_since_srx
          && banks_since_srx != 8'hff)
        count_catchup_rule++;

      // Catch-up result
      if (seq.ref_catchup_done && sequence_state == SQ_CHG_CATCHUP) begin
        count_catchup++;
        `FAIL_IF(debt > postpone - 8, $sformatf("catch-up done at debt %0d", debt))
        `FAIL_IF(!refab_since_srx && banks_since_srx != 8'hff,
                 "catch-up done with no refresh since exit")
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ref enable after reset
  // ---------------------------------------------------------------------------
  // Urgency margin in units, as the specification gives it
  function automatic int spec_margin(input int unsigned sum_ck, input int unsigned cycles);
    int unsigned latency;
    int unsigned power;
    latency = (sum_ck + 67) / 4;
    power   = 1;
    while (power * 2 <= cycles) power = power * 2;
    return (latency / power + 2 > 127) ? 127 : latency / power + 2;
  endfunction

  function automatic int urgent_level(input bit all);
    int floor_level;
    floor_level = (all ? 8 : 1) - pullin;
    return (postpone - margin > floor_level) ? postpone - margin : floor_level;
  endfunction

  function automatic int due_level(input bit all);
    int floor_level;
    floor_level = (all ? 8 : 1) - pullin;
    return (postpone - margin - 1 > floor_level) ? postpone - margin - 1 : floor_level;
  endfunction

  int unsigned enable_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq.ref_enable <= 1'b0;
      enable_left    <= 20;
    end else if (enable_left > 0) begin
      enable_left <= enable_left - 1;
    end else begin
      seq.ref_enable <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pull-in request raised just before a block
  // ---------------------------------------------------------------------------
  // The bank side keeps a non-urgent request waiting until the sequencer
  // blocks, then acknowledges it as soon as it can, as the bank unit does once
  // the PREA of a change has closed every bank. A lead of -1 raises the request
  // in the same cycle as the block, 0 in the cycle before.
  int unsigned count_directed;

  task automatic pullin_before_block(input int lead, input bit change);
    int unsigned n;
    bit          raised;

    repeat (2) @(negedge clk);
    pick_config(0);
    directed    = 1'b1;
    hold_pullin = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // First pull-in request. Its raise is seen inside the unit only for a
    // lead of -1, where the block starts as the request would appear.
    n      = 0;
    raised = 1'b0;
    @(negedge clk);
    while (n < 1000 && !raised) begin
      if (lead < 0) raised = dut.new_req && !dut.use_all && !dut.urgent_now;
      else raised = refr.ref_req && !refr.ref_all && !refr.ref_urgent;
      if (!raised) begin
        @(negedge clk);
        n++;
      end
    end
    repeat (lead < 0 ? 0 : lead) @(negedge clk);
    if (lead > 0) raised = refr.ref_req && !refr.ref_all && !refr.ref_urgent;

    // Block from the next edge
    start_change  = change;
    start_command = !change;
    @(negedge clk);
    start_change  = 1'b0;
    start_command = 1'b0;
    count_directed++;
    `FAIL_IF(!raised || !seq.pm_block,
             $sformatf("lead %0d: no pull-in REFPB waiting as the block starts", lead))
    `FAIL_IF(refr.ref_req, $sformatf("lead %0d: pull-in REFPB not withdrawn as the block starts",
                                     lead))

    // The block runs to its end with no non-urgent REFPB, then pull-in resumes
    n = 0;
    while (n < 2 * CATCHUP_LIMIT && (sequence_state != SQ_NONE || seq.pm_block)) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(n >= 2 * CATCHUP_LIMIT, $sformatf("lead %0d: %s never ended", lead,
                                               change ? "change" : "firmware command"))
    n = 0;
    while (n < 200 && !refr.ref_req) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(!refr.ref_req, $sformatf("lead %0d: no pull-in after the block", lead))

    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    directed    = 1'b0;
    hold_pullin = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Rule refresh at the pull-in limit
  // ---------------------------------------------------------------------------
  // Idle pull-in runs in per-bank mode, where it stops exactly at minus
  // PULLIN, and the interval is far longer than a case, so no tick moves the
  // debt. Self-refresh then carries the limit across an exit.
  int unsigned count_rule_cases;

  task automatic enter_sr_at_limit(input bit all, input int unsigned pd, output bit ready);
    int unsigned n;

    repeat (2) @(negedge clk);
    slow_interval = 1'b1;
    pick_config(0);
    slow_interval = 1'b0;
    directed      = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Pull-in to the limit
    n = 0;
    @(negedge clk);
    while (n < SLOW_TARGET / 2 && !(debt == -pullin && !refr.ref_req)) begin
      @(negedge clk);
      n++;
    end
    ready = (debt == -pullin) && !refr.ref_req;
    `FAIL_IF(!ready, $sformatf("debt %0d short of the pull-in limit %0d", debt, pullin))

    // Self-refresh, with the rule met from reset
    all_bank              = all;
    cfg.gcfg.ref_all_bank = all;
    sr_idle               = RULE_IDLE;
    cfg.gcfg.sr_idle      = 24'(RULE_IDLE);
    sr_enable             = 1'b1;
    cfg.gcfg.sr_enable    = 1'b1;
    n                     = 0;
    while (n < 200 && !in_sr) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(!in_sr, "no self-refresh entry at the pull-in limit")
    ready            = ready && in_sr;

    // Power-down for the entry after the exit
    pd_idle          = pd;
    cfg.gcfg.pd_idle = 16'(pd);
  endtask

  task automatic end_rule_case();
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    directed  = 1'b0;
    sr_enable = 1'b0;
    pd_idle   = 0;
    count_rule_cases++;
  endtask

  // The change wakes the unit from its self-refresh, and the catch-up then
  // finds the debt at the limit with no refresh since the exit
  task automatic rule_catchup();
    bit          ready;
    int unsigned n;
    int          request_at;
    int          ack_at;
    int          done_at;
    int unsigned refab;
    bit          moved;

    enter_sr_at_limit(1'b0, 0, ready);
    start_change = 1'b1;
    @(negedge clk);
    start_change = 1'b0;

    n            = 0;
    while (n < 200 && !seq.ref_catchup) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(!ready || !seq.ref_catchup || in_sr || refab_since_srx || banks_since_srx != '0,
             "catch-up did not start after an exit at the pull-in limit")

    // REFAB at once, then done
    n          = 0;
    request_at = -1;
    ack_at     = -1;
    done_at    = -1;
    refab      = 0;
    moved      = 1'b0;
    while (n < 1000 && done_at < 0) begin
      if (refr.ref_req && refr.ref_all && request_at < 0) request_at = n;
      if (refr.ref_ack && refr.ref_all) begin
        refab++;
        ack_at = n;
      end
      if (seq.ref_catchup_done) done_at = n;
      if (debt != -pullin) moved = 1'b1;
      @(negedge clk);
      n++;
    end
    $display(
        "rule catch-up at debt %0d: REFAB requested after %0d, acked after %0d, done after %0d",
        -pullin, request_at, ack_at, done_at);
    `FAIL_IF(request_at < 0 || request_at > RULE_GAP,
             $sformatf("catch-up REFAB at the pull-in limit requested after %0d cycles",
                       request_at))
    `FAIL_IF(done_at < 0 || ack_at < 0 || done_at > ack_at + 1,
             $sformatf("catch-up done after %0d cycles, its REFAB acked after %0d", done_at,
                       ack_at))
    `FAIL_IF(refab != 1, $sformatf("%0d REFAB in a catch-up at the pull-in limit", refab))
    `FAIL_IF(moved, "debt left the pull-in limit in the catch-up")
    end_rule_case();
  endtask

  // A firmware command wakes the unit, and once idle again the unit must
  // refresh every bank and enter self-refresh, with the debt held at the limit
  task automatic rule_entry(input bit all, input int unsigned pd);
    bit                ready;
    int unsigned       n;
    int unsigned       limit;
    int unsigned       refreshes;
    int unsigned       gap;
    int unsigned       worst_gap;
    int                last_ack_at;
    int unsigned       count;
    bit          [7:0] banks;
    bit                wrong;
    bit                moved;
    string             label;
    string             outcome;

    label = all ? "all-bank" : "per-bank";
    label = (pd != 0) ? {label, " rule entry from power-down"} : {label, " rule entry"};
    enter_sr_at_limit(all, pd, ready);
    start_command = 1'b1;
    @(negedge clk);
    start_command = 1'b0;

    n             = 0;
    while (n < 200 && !(idle && pwr == PWR_ACTIVE)) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(!ready || !idle || pwr != PWR_ACTIVE || refab_since_srx || banks_since_srx != '0,
             $sformatf("%s: no exit at the pull-in limit", label))

    // Each refresh follows the one before as soon as the bank side allows.
    // Eight REFPB cover every bank here because every pick in this case takes
    // the lowest idle closed bank, so the round is aligned with the exit.
    refreshes = all ? 1 : 8;
    limit = RULE_IDLE + RULE_GAP + RULE_ENTRY_GAP
        + refreshes * (EAGER_DELAY + (all ? rfc_cycles : pbr_cycles) + 4)
        + ((pd != 0) ? WAKE_LIMIT + 4 : 0);
    n = 0;
    gap = 0;
    worst_gap = 0;
    last_ack_at = -1;
    count = 0;
    banks = '0;
    wrong = 1'b0;
    moved = 1'b0;
    while (n < limit && !refr.sr_req) begin
      if (refr.ref_ack) begin
        count++;
        last_ack_at = n;
        if (refr.ref_all != all) wrong = 1'b1;
        if (!refr.ref_all) begin
          if (banks[refr.ref_bank]) wrong = 1'b1;
          banks[refr.ref_bank] = 1'b1;
        end
      end
      if (debt != -pullin) moved = 1'b1;
      if (idle_count > sr_idle && !refab_since_srx && banks_since_srx != 8'hff && !refr.ref_req
          && !refr.pd_req)
        gap++;
      else gap = 0;
      if (gap > worst_gap) worst_gap = gap;
      @(negedge clk);
      n++;
    end
    outcome = "requested";
    if (!refr.sr_req) outcome = "not requested";
    $display("%s at debt %0d: %0d refreshes, longest wait %0d, SRE %s after %0d cycles", label,
             -pullin, count, worst_gap, outcome, n);
    `FAIL_IF(worst_gap > RULE_GAP, $sformatf("%s: %0d cycles with no refresh requested", label,
                                             worst_gap))
    `FAIL_IF(!refr.sr_req, $sformatf("%s: no SRE request within %0d cycles", label, limit))
    `FAIL_IF(refr.sr_req && n > last_ack_at + RULE_ENTRY_GAP,
             $sformatf("%s: SRE requested %0d cycles after the last refresh", label,
                       n - last_ack_at))
    `FAIL_IF(wrong || count != refreshes || (!all && banks != 8'hff),
             $sformatf("%s: %0d refreshes to banks %b, expected %0d", label, count, banks,
                       refreshes))
    `FAIL_IF(moved, $sformatf("%s: debt left the pull-in limit", label))

    n = 0;
    while (n < 20 && !in_sr) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(!in_sr, $sformatf("%s: self-refresh not entered", label))
    end_rule_case();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned reset_at;
    int unsigned pb_before;
    int unsigned ab_before;

    void'($urandom(SEED));
    errors             = 0;
    passed             = 0;
    count_pb           = 0;
    count_ab           = 0;
    count_rounds       = 0;
    count_pd           = 0;
    count_sr           = 0;
    count_wake_traffic = 0;
    count_wake_refresh = 0;
    count_catchup      = 0;
    count_catchup_rule = 0;
    count_pullin       = 0;
    count_urgent       = 0;
    count_blocked      = 0;
    count_level_checks = 0;
    count_entry_checks = 0;
    count_rule_checks  = 0;
    count_withdrawn    = 0;
    count_blocked_acks = 0;
    count_directed     = 0;
    count_rule_cases   = 0;
    directed           = 1'b0;
    slow_interval      = 1'b0;
    hold_pullin        = 1'b0;
    start_change       = 1'b0;
    start_command      = 1'b0;
    cfg.timing         = '0;
    cfg.gcfg           = '0;
    rst_n              = 1'b0;

    // The unit registers its reset, so the configuration changes only once
    // the unit itself is in reset
    for (int index = 0; index < NUM_CONFIGS; index++) begin
      repeat (2) @(negedge clk);
      pick_config(index);
      pb_before = count_pb;
      ab_before = count_ab;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;

      // Reset lands at a random point of the run, usually in mid-traffic
      reset_at = $urandom_range(CONFIG_CYCLES, CONFIG_CYCLES / 2);
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;

      `FAIL_IF(all_bank && count_ab == ab_before, "no REFAB issued in all-bank mode")
      `FAIL_IF(!all_bank && count_pb == pb_before, "no REFPB issued in per-bank mode")
    end

    $display("random configurations: withdrawn requests %0d, refresh issued while blocked %0d",
             count_withdrawn, count_blocked_acks);
    foreach (LEADS[k]) pullin_before_block(LEADS[k], 1'b1);
    pullin_before_block(-1, 1'b0);
    pullin_before_block(0, 1'b0);
    $display("pull-in raised just before a block: %0d cases", count_directed);
    `FAIL_IF(count_directed != $size(LEADS) + 2, "a pull-in case before a block did not run")

    rule_catchup();
    rule_entry(1'b1, 0);
    rule_entry(1'b0, 0);
    rule_entry(1'b1, 4);
    rule_entry(1'b0, 4);
    `FAIL_IF(count_rule_cases != 5, "a rule refresh case did not run")

    $display("REFPB %0d, REFAB %0d, rounds %0d, urgent %0d, pull-in checks %0d", count_pb,
             count_ab, count_rounds, count_urgent, count_pullin);
    $display("power-down %0d, self-refresh %0d, traffic wakes %0d, refresh wakes %0d", count_pd,
             count_sr, count_wake_traffic, count_wake_refresh);
    $display("catch-ups %0d, of which %0d started with no refresh since exit", count_catchup,
             count_catchup_rule);
    $display("urgent refresh raised while the sequencer blocks %0d", count_blocked);
    $display(
        "urgency level checks %0d, refresh raised with an idle entry due %0d, rule waits in power-down %0d",
        count_level_checks, count_entry_checks, count_rule_checks);
    `FAIL_IF(
        count_rounds == 0 || count_pd == 0 || count_sr == 0 || count_wake_traffic == 0
        || count_wake_refresh == 0 || count_catchup == 0 || count_catchup_rule == 0
        || count_pullin == 0 || count_urgent == 0 || count_blocked == 0
        || count_level_checks == 0 || count_entry_checks == 0,
        "a scenario was never reached")

    finish_test();
  end

endmodule
