// =============================================================================
// tb_bank.sv : unit testbench for the bank machines and slot arbiter
// =============================================================================

module tb_bank;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int SEED = 1234;
  localparam int AGE_CAP = 256;
  localparam int ENTRY_TIMEOUT = 8000;
  localparam int REQ_TIMEOUT = 6000;
  localparam int MIN_RANDOM_UTIL = 70;
  localparam int MAX_ERRORS = 10;
  localparam int QOS_MASK = 3;
  localparam int SWITCH_SLACK = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and the unit
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic rst_drive_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_cand_if cand ();
  lx_ref_if refr ();
  lx_cmd_if cmd ();

  lx_bank u_dut (
      .clk     (clk),
      .rst_in_n(rst_drive_n),
      .cfg     (cfg),
      .seq     (seq),
      .cand    (cand),
      .refr    (refr),
      .cmd     (cmd)
  );

  // ---------------------------------------------------------------------------
  // Timing sets
  // ---------------------------------------------------------------------------
  // Sets A and B hold distinct values, so a rule timed with the wrong
  // parameter shows. Set A has gaps short enough for same-cycle pairs.
  function automatic lx_timing_t timing_a();
    lx_timing_t t;
    t           = '0;
    t.t_rcd     = 7;
    t.t_rp_pb   = 5;
    t.t_rp_ab   = 6;
    t.t_ras     = 19;
    t.t_rrd     = 3;
    t.t_faw     = 22;
    t.t_ppd     = 2;
    t.t_ccd     = 8;
    t.t_ccdmw   = 33;
    t.t_wtr     = 9;
    t.t_rtw     = 4;
    t.t_rtp     = 10;
    t.t_wr      = 11;
    t.t_rfc_pb  = 29;
    t.t_rfc_ab  = 47;
    t.t_pbr2pbr = 13;
    t.t_mrw     = 12;
    t.t_mrr     = 15;
    t.t_xp      = 14;
    t.t_cke     = 16;
    t.t_sr      = 18;
    t.t_xsr     = 53;
    t.t_fc      = 20;
    t.rl        = 24;
    t.wl        = 17;
    return t;
  endfunction

  function automatic lx_timing_t timing_b();
    lx_timing_t t;
    t           = '0;
    t.t_rcd     = 9;
    t.t_rp_pb   = 6;
    t.t_rp_ab   = 10;
    t.t_ras     = 25;
    t.t_rrd     = 4;
    t.t_faw     = 27;
    t.t_ppd     = 3;
    t.t_ccd     = 8;
    t.t_ccdmw   = 36;
    t.t_wtr     = 11;
    t.t_rtw     = 5;
    t.t_rtp     = 12;
    t.t_wr      = 13;
    t.t_rfc_pb  = 31;
    t.t_rfc_ab  = 57;
    t.t_pbr2pbr = 17;
    t.t_mrw     = 14;
    t.t_mrr     = 19;
    t.t_xp      = 15;
    t.t_cke     = 16;
    t.t_sr      = 21;
    t.t_xsr     = 61;
    t.t_fc      = 22;
    t.rl        = 28;
    t.wl        = 20;
    return t;
  endfunction

  // Short read-to-precharge and read-to-write terms, so the gap sums
  // fall to zero and tCCD sets the read-to-write turn
  function automatic lx_timing_t timing_short();
    lx_timing_t t;
    t       = timing_a();
    t.t_rtp = 0;
    t.t_rtw = 0;
    t.rl    = 8;
    t.wl    = 12;
    return t;
  endfunction

  // 3200 MT/s, tCK 625 ps
  function automatic lx_timing_t timing_3200();
    lx_timing_t t;
    t           = '0;
    t.t_rcd     = 29;
    t.t_rp_pb   = 29;
    t.t_rp_ab   = 34;
    t.t_ras     = 68;
    t.t_rrd     = 16;
    t.t_faw     = 64;
    t.t_ppd     = 4;
    t.t_ccd     = 8;
    t.t_ccdmw   = 32;
    t.t_wtr     = 16;
    t.t_rtw     = 6;
    t.t_rtp     = 12;
    t.t_wr      = 29;
    t.t_rfc_pb  = 224;
    t.t_rfc_ab  = 448;
    t.t_pbr2pbr = 144;
    t.t_mrw     = 16;
    t.t_mrr     = 8;
    t.t_xp      = 12;
    t.t_cke     = 12;
    t.t_sr      = 24;
    t.t_xsr     = 461;
    t.t_fc      = 400;
    t.rl        = 28;
    t.wl        = 14;
    t.phy_rl    = 4;
    t.t_refi    = 1560;
    return t;
  endfunction

  // Set A with a given tFC
  function automatic lx_timing_t timing_switch(input int t_fc);
    lx_timing_t t;
    t      = timing_a();
    t.t_fc = TIM_W'(t_fc);
    return t;
  endfunction

  // Sets for a clear in self-refresh power-down. The base set has long tCKE
  // and tSR, the slower point short ones and the faster point longer ones.
  function automatic lx_timing_t timing_park_base();
    lx_timing_t t;
    t       = timing_a();
    t.t_cke = 36;
    t.t_sr  = 72;
    return t;
  endfunction

  function automatic lx_timing_t timing_park_slow();
    lx_timing_t t;
    t       = timing_a();
    t.t_cke = 4;
    t.t_sr  = 6;
    t.t_xp  = 5;
    return t;
  endfunction

  function automatic lx_timing_t timing_park_fast();
    lx_timing_t t;
    t       = timing_b();
    t.t_cke = 56;
    t.t_sr  = 120;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Test controls, set by the phase sequencer
  // ---------------------------------------------------------------------------
  lx_timing_t        cur_timing;
  int                arrival_pct;
  int                read_pct;
  int                bl32_pct;
  int                masked_pct;
  int                row_span;
  int                shuffle_pct;
  int                urgent_pct;
  int                bank_span;
  bit                sequential;
  bit                traffic_on;
  bit                refresh_on;
  int                refresh_gap;
  int                refresh_all_pct;
  int                refresh_urgent_pct;
  bit                mr_on;
  bit                episodes_on;
  logic       [15:0] page_idle;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int                errors;
  int                passed;
  longint            cycle;

  function automatic void finish_test();
    $display("bank: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "bank failed");
    end
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) finish_test();
  endtask

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  // Statistics
  longint n_cmd             [16];
  longint n_issued_entries;
  longint n_seq_acks;
  longint n_ref_acks;
  longint n_pairs;
  longint n_refpb_act_pairs;
  longint n_close_pre_pairs;
  longint n_switch_cases;
  longint last_pre_time;

  // Measurement window
  bit     measure;
  longint meas_cycles;
  longint meas_rd32;
  longint meas_act;
  longint meas_max_col_gap;
  longint meas_col_gaps;
  longint last_col_time;

  // ---------------------------------------------------------------------------
  // Candidate source
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                 valid;
    bit [BANK_W-1:0]    bank;
    bit [ROW_MAX_W-1:0] row;
    bit                 write;
    bit [CCOL_W-1:0]    ccol;
    bit                 bl32;
    bit                 masked;
    bit [PORT_W-1:0]    port;
    bit [SLOT_W-1:0]    slot;
    bit                 urgent;
    bit [QOS_W-1:0]     qos;
    longint             born;
  } entry_t;

  entry_t                   entry      [   QDEPTH];

  // Rank stage output, one cycle ahead of the candidate registers
  bit                       stage_valid[NUM_BANKS];
  lx_cand_t                 stage_best [NUM_BANKS];
  bit                       next_valid [NUM_BANKS];
  lx_cand_t                 next_best  [NUM_BANKS];

  // Sequential streams, per bank
  bit       [ROW_MAX_W-1:0] seq_row    [NUM_BANKS];
  bit       [   CCOL_W-1:0] seq_ccol   [NUM_BANKS];

  // Candidates withdrawn for a cycle. Only the valid bit drops, so the fields
  // still name the entry the bank unit may have chosen.
  bit       [NUM_BANKS-1:0] cand_drop;

  function automatic int count_entries();
    int n;
    n = 0;
    for (int i = 0; i < QDEPTH; i++) if (entry[i].valid) n++;
    return n;
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic add_entry();
    int     slot_index;
    entry_t e;
    slot_index = -1;
    for (int i = 0; i < QDEPTH; i++) begin
      if (!entry[i].valid && slot_index < 0) slot_index = i;
    end
    if (slot_index < 0) return;

    e.valid  = 1'b1;
    e.bank   = BANK_W'($urandom_range(bank_span - 1));
    e.urgent = chance(urgent_pct);
    e.qos    = QOS_W'($urandom_range(QOS_MASK));
    e.port   = PORT_W'($urandom_range(NUM_PORTS - 1));
    e.slot   = SLOT_W'($urandom_range(NUM_SLOTS - 1));
    e.born   = cycle;
    if (sequential) begin
      e.write          = 1'b0;
      e.bl32           = 1'b1;
      e.masked         = 1'b0;
      e.row            = seq_row[e.bank];
      e.ccol           = seq_ccol[e.bank];
      seq_ccol[e.bank] = seq_ccol[e.bank] + CCOL_W'(2);
    end else begin
      e.write  = !chance(read_pct);
      e.masked = e.write && chance(masked_pct);
      e.bl32   = !e.masked && chance(bl32_pct);
      e.row    = ROW_MAX_W'($urandom_range(row_span - 1));
      e.ccol   = CCOL_W'($urandom_range((1 << CCOL_W) - 1));
      if (e.bl32) e.ccol[0] = 1'b0;
    end
    entry[slot_index] = e;
  endtask

  // Rank stage: the best entry of each bank by urgency, age, row hit, QoS
  // and age, with some random picks standing in for reordering.
  task automatic rank_stage();
    for (int b = 0; b < NUM_BANKS; b++) begin
      int     pick;
      int     count;
      longint best_key;
      pick     = -1;
      count    = 0;
      best_key = -1;
      for (int i = 0; i < QDEPTH; i++) begin
        if (entry[i].valid && entry[i].bank == BANK_W'(b)) count++;
      end
      if (count > 0 && chance(shuffle_pct)) begin
        int n;
        n = $urandom_range(count - 1);
        for (int i = 0; i < QDEPTH; i++) begin
          if (entry[i].valid && entry[i].bank == BANK_W'(b)) begin
            if (n == 0) pick = i;
            n--;
          end
        end
      end else begin
        for (int i = 0; i < QDEPTH; i++) begin
          longint key;
          if (!entry[i].valid || entry[i].bank != BANK_W'(b)) continue;
          key = (longint'(rank_of(i)) << 32) + (longint'(1) << 31) -
              (entry[i].born & 32'h7fff_ffff);
          if (key > best_key) begin
            best_key = key;
            pick     = i;
          end
        end
      end

      next_valid[b] = pick >= 0;
      next_best[b]  = '0;
      if (pick >= 0) begin
        next_best[b].qidx   = QIDX_W'(pick);
        next_best[b].rank   = rank_of(pick);
        next_best[b].write  = entry[pick].write;
        next_best[b].row    = entry[pick].row;
        next_best[b].ccol   = entry[pick].ccol;
        next_best[b].bl32   = entry[pick].bl32;
        next_best[b].masked = entry[pick].masked;
        next_best[b].port   = entry[pick].port;
        next_best[b].slot   = entry[pick].slot;
      end
    end
  endtask

  function automatic logic [RANK_W-1:0] rank_of(input int i);
    logic hit;
    logic aged;
    hit  = cand.open_valid[entry[i].bank] && cand.open_row[entry[i].bank] == entry[i].row;
    aged = cycle - entry[i].born > AGE_CAP;
    return {entry[i].urgent, aged, hit, entry[i].qos};
  endfunction

  task automatic drive_candidates();
    logic [NUM_BANKS-1:0] hit_pending;
    logic [NUM_BANKS-1:0] pending;
    hit_pending = '0;
    pending     = '0;
    for (int i = 0; i < QDEPTH; i++) begin
      if (entry[i].valid) begin
        pending[entry[i].bank] = 1'b1;
        if (cand.open_valid[entry[i].bank] && cand.open_row[entry[i].bank] == entry[i].row) begin
          hit_pending[entry[i].bank] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand.cand_valid[b] <= stage_valid[b] && !cand_drop[b];
      cand.best[b]       <= stage_best[b];
      stage_valid[b] = next_valid[b];
      stage_best[b]  = next_best[b];
    end
    cand.row_hit_pending <= hit_pending;
    cand.bank_pending    <= pending;
  endtask

  // ---------------------------------------------------------------------------
  // Command model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint  t;
    lx_cmd_e cmd;
    int      bank;
    bit      bl32;
    bit      masked;
    bit      switch_op;
  } past_t;

  past_t                   history         [        $];
  bit                      m_open          [NUM_BANKS];
  bit      [ROW_MAX_W-1:0] m_row           [NUM_BANKS];
  bit      [NUM_BANKS-1:0] m_refreshed;
  lx_pwr_e                 m_pwr;
  longint                  m_ca_free;
  longint                  m_srx_due;
  longint                  m_pdx_due;
  longint                  m_pde_cycle;
  longint                  m_clear_cycle;
  longint                  m_pdx_time;
  longint                  m_srx_time;
  longint                  m_switch_time;
  longint                  m_after_switch;
  longint                  history_span;

  // Expectations from the last cycle's acknowledges
  bit                      expect_col;
  entry_t                  expect_entry;
  bit                      expect_seq;
  lx_cmd_e                 expect_seq_cmd;
  bit      [     MR_W-1:0] expect_mr_addr;
  bit      [     MR_W-1:0] expect_mr_data;
  bit                      expect_switch;
  bit                      expect_ref;
  bit                      expect_ref_all;
  bit      [   BANK_W-1:0] expect_ref_bank;
  bit                      last_pd_req;
  bit                      last_sr_req;
  bit                      last_wake_req;

  function automatic longint tv(input logic [TIM_W-1:0] value);
    return longint'(value);
  endfunction

  function automatic bit is_long(input lx_cmd_e c);
    return c inside {CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR};
  endfunction

  function automatic bit is_all_bank(input lx_cmd_e c);
    return c inside {CMD_PREA, CMD_REFAB, CMD_SRE, CMD_MRW, CMD_MRR};
  endfunction

  function automatic bit to_bank(input lx_cmd_e c, input int cb, input int b);
    return is_all_bank(c) || (c inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB} && cb == b);
  endfunction

  // Smallest gap in CK from an earlier command to a later one, -1 for none
  function automatic longint min_gap(input past_t p, input lx_cmd_e c, input int b, input bit bl32,
                                     input bit masked);
    longint g;
    longint half;
    g    = -1;
    half = p.bl32 ? 16 : 8;

    if (p.cmd == CMD_REFAB) g = gap_max(g, tv(cur_timing.t_rfc_ab));
    if (p.cmd == CMD_MRW) g = gap_max(g, tv(cur_timing.t_mrw));
    if (p.cmd == CMD_MRR) g = gap_max(g, tv(cur_timing.t_mrr));
    if (p.cmd == CMD_PDX) g = gap_max(g, tv(cur_timing.t_xp));
    if (p.switch_op) g = gap_max(g, tv(cur_timing.t_fc));
    if (p.cmd == CMD_SRX && c != CMD_PDE) g = gap_max(g, tv(cur_timing.t_xsr));

    case (p.cmd)
      CMD_ACT: begin
        if (c inside {CMD_RD, CMD_WR} && b == p.bank) g = gap_max(g, tv(cur_timing.t_rcd));
        if ((c == CMD_PRE && b == p.bank) || c == CMD_PREA) g = gap_max(g, tv(cur_timing.t_ras));
        if (c inside {CMD_ACT, CMD_REFPB} && b != p.bank) g = gap_max(g, tv(cur_timing.t_rrd));
      end
      CMD_PRE: begin
        if (c inside {CMD_ACT, CMD_REFPB} && b == p.bank) g = gap_max(g, tv(cur_timing.t_rp_pb));
        if (c inside {CMD_PRE, CMD_PREA}) g = gap_max(g, tv(cur_timing.t_ppd));
      end
      CMD_PREA: begin
        if (c inside {CMD_ACT, CMD_REFAB, CMD_REFPB, CMD_SRE, CMD_MRW, CMD_MRR}) begin
          g = gap_max(g, tv(cur_timing.t_rp_ab));
        end
        if (c inside {CMD_PRE, CMD_PREA}) g = gap_max(g, tv(cur_timing.t_ppd));
      end
      CMD_RD: begin
        if (c inside {CMD_RD, CMD_WR}) g = gap_max(g, tv(cur_timing.t_ccd) * half / 8);
        if (c == CMD_WR)
          g = gap_max(g, tv(cur_timing.rl) + half + tv(cur_timing.t_rtw) - tv(cur_timing.wl));
        if ((c == CMD_PRE && b == p.bank) || c == CMD_PREA)
          g = gap_max(g, half + tv(cur_timing.t_rtp) - 8);
      end
      CMD_WR: begin
        if (c == CMD_WR) g = gap_max(g, tv(cur_timing.t_ccd) * half / 8);
        if (c == CMD_WR && masked && p.masked) g = gap_max(g, tv(cur_timing.t_ccdmw));
        if (c == CMD_RD) g = gap_max(g, tv(cur_timing.wl) + half + tv(cur_timing.t_wtr));
        if ((c == CMD_PRE && b == p.bank) || c == CMD_PREA) begin
          g = gap_max(g, tv(cur_timing.wl) + half + tv(cur_timing.t_wr));
        end
      end
      CMD_REFPB: begin
        if (to_bank(c, b, p.bank)) g = gap_max(g, tv(cur_timing.t_rfc_pb));
        if (c == CMD_ACT && b != p.bank) g = gap_max(g, tv(cur_timing.t_rrd));
        if (c == CMD_REFPB) g = gap_max(g, tv(cur_timing.t_pbr2pbr));
      end
      default: ;
    endcase
    return g;
  endfunction

  // ACTs in the tFAW window that ends at CK t
  function automatic int acts_in_faw(input longint t);
    int acts;
    acts = 0;
    foreach (history[i])
    if (history[i].cmd == CMD_ACT && history[i].t > t - tv(cur_timing.t_faw)) acts++;
    return acts;
  endfunction

  function automatic longint gap_max(input longint a, input longint b);
    return (a > b) ? a : b;
  endfunction

  task automatic model_command(input lx_cmd_t c, input longint t, input bit switch_op);
    int b;
    bit all_closed;
    b          = int'(c.bank);
    all_closed = 1'b1;
    for (int k = 0; k < NUM_BANKS; k++) if (m_open[k]) all_closed = 1'b0;
    n_cmd[c.cmd]++;

    // CA bus
    `FAIL_IF(t < m_ca_free, $sformatf("%s at CK %0d overlaps the CA bus up to %0d", c.cmd.name(),
                                      t, m_ca_free))
    m_ca_free = t + (is_long(c.cmd) ? 4 : 2);

    // Power state
    case (m_pwr)
      PWR_PD, PWR_SRPD: begin
        `FAIL_IF(c.cmd != CMD_PDX, $sformatf("%s in %s", c.cmd.name(), m_pwr.name()))
      end
      PWR_SR: begin
        `FAIL_IF(!(c.cmd inside {CMD_PDE, CMD_SRX}), $sformatf("%s in self-refresh", c.cmd.name()))
      end
      default: begin
        `FAIL_IF(c.cmd inside {CMD_PDX, CMD_SRX}, $sformatf("%s while active", c.cmd.name()))
      end
    endcase

    // Bank state
    case (c.cmd)
      CMD_ACT, CMD_REFPB: `FAIL_IF(m_open[b], $sformatf("%s to open bank %0d", c.cmd.name(), b))
      CMD_RD, CMD_WR, CMD_PRE:
      `FAIL_IF(!m_open[b], $sformatf("%s to closed bank %0d", c.cmd.name(), b))
      CMD_REFAB, CMD_MRW, CMD_MRR, CMD_SRE:
      `FAIL_IF(!all_closed, $sformatf("%s with a bank open", c.cmd.name()))
      default: ;
    endcase
    `FAIL_IF(c.cmd == CMD_SRE && m_refreshed != '1, "SRE without a refresh of every bank since SRX")

    // Power-state exits, which a counter clear may push out
    `FAIL_IF(c.cmd == CMD_SRX && t < m_srx_due,
             $sformatf("SRX at CK %0d, tSR allows it from CK %0d", t, m_srx_due))
    `FAIL_IF(c.cmd == CMD_PDX && t < m_pdx_due,
             $sformatf("PDX at CK %0d, tCKE allows it from CK %0d", t, m_pdx_due))

    // Every earlier command still in reach
    foreach (history[i]) begin
      longint g;
      g = min_gap(history[i], c.cmd, b, c.bl32, c.masked);
      `FAIL_IF(g >= 0 && t < history[i].t + g, $sformatf(
               "%s bank %0d at CK %0d is %0d CK after %s bank %0d, needs %0d",
               c.cmd.name(),
               b,
               t,
               t - history[i].t,
               history[i].cmd.name(),
               history[i].bank,
               g
               ))
    end

    // Four-activate window
    if (c.cmd == CMD_ACT)
      `FAIL_IF(acts_in_faw(t) >= 4, $sformatf("fifth ACT inside tFAW at CK %0d", t))

    // Pair statistics
    if (c.cmd inside {CMD_PRE, CMD_PREA}) begin
      if (t - last_pre_time < 4) n_close_pre_pairs++;
      last_pre_time = t;
    end

    // State update
    case (c.cmd)
      CMD_ACT: begin
        m_open[b] = 1'b1;
        m_row[b]  = c.addr;
      end
      CMD_PRE:   m_open[b] = 1'b0;
      CMD_PREA:  for (int k = 0; k < NUM_BANKS; k++) m_open[k] = 1'b0;
      CMD_REFPB: m_refreshed[b] = 1'b1;
      CMD_REFAB: m_refreshed = '1;
      CMD_SRE: begin
        m_pwr     = PWR_SR;
        m_srx_due = t + tv(cur_timing.t_sr);
      end
      CMD_SRX: begin
        m_pwr       = PWR_ACTIVE;
        m_refreshed = '0;
        m_srx_time  = t;
      end
      CMD_PDE: begin
        m_pwr       = (m_pwr == PWR_SR) ? PWR_SRPD : PWR_PD;
        m_pdx_due   = t + tv(cur_timing.t_cke);
        m_pde_cycle = cycle;
      end
      CMD_PDX: begin
        m_pwr      = (m_pwr == PWR_SRPD) ? PWR_SR : PWR_ACTIVE;
        m_pdx_time = t;
      end
      default:   ;
    endcase

    // First command after a set-point switch
    if (m_switch_time >= 0 && m_after_switch < 0 && t > m_switch_time) m_after_switch = t;
    if (switch_op) begin
      m_switch_time  = t;
      m_after_switch = -1;
    end

    history.push_back('{t, c.cmd, b, c.bl32, c.masked, switch_op});
  endtask

  // A counter clear forgets every earlier command, but tSR and tCKE count
  // again in full with the new set from the end of the clear cycle, and the
  // count from the entry with the old set still holds
  task automatic model_clear();
    history.delete();
    m_srx_due     = gap_max(m_srx_due, 4 * (cycle + 1) + tv(cur_timing.t_sr));
    m_pdx_due     = gap_max(m_pdx_due, 4 * (cycle + 1) + tv(cur_timing.t_cke));
    m_clear_cycle = cycle;
  endtask

  // Commands presented in this cycle, in CK order
  task automatic check_slots();
    int      n_long;
    int      n_short;
    bit      seen_col;
    bit      seen_seq;
    bit      seen_ref;
    bit      has_refpb;
    bit      has_act;
    bit      switch_op;
    lx_cmd_t c;
    longint  t;

    n_long    = 0;
    n_short   = 0;
    seen_col  = 0;
    seen_seq  = 0;
    seen_ref  = 0;
    has_refpb = 0;
    has_act   = 0;

    while (history.size() > 0 && history[0].t < 4 * cycle - history_span)
      void'(history.pop_front());

    for (int p = 0; p < NUM_PHASES; p++) begin
      c = cmd.slot[p];
      if (c.cmd == CMD_NOP) continue;
      t         = 4 * cycle + p;
      switch_op = 0;
      if (is_long(c.cmd)) n_long++;
      else n_short++;
      if (c.cmd == CMD_REFPB) has_refpb = 1;
      if (c.cmd == CMD_ACT) has_act = 1;

      // Column commands carry the entry acknowledged last cycle
      if (c.cmd inside {CMD_RD, CMD_WR}) begin
        if (!expect_col || seen_col) fail("column command without an issued entry");
        else begin
          `FAIL_IF(
              c.cmd != (expect_entry.write ? CMD_WR : CMD_RD) || c.bank != expect_entry.bank
              || c.addr != ROW_MAX_W'({expect_entry.ccol, 4'b0000}) || c.bl32 != expect_entry.bl32
              || c.masked != expect_entry.masked || c.port != expect_entry.port
              || c.slot != expect_entry.slot,
              $sformatf("column command fields differ from entry (bank %0d)", expect_entry.bank))
          `FAIL_IF(m_open[c.bank] && m_row[c.bank] != expect_entry.row, $sformatf(
                   "column to bank %0d row %0h while entry wants row %0h",
                   c.bank,
                   m_row[c.bank],
                   expect_entry.row
                   ))
        end
        seen_col = 1;
        if (measure) begin
          if (c.bl32 && c.cmd == CMD_RD) meas_rd32++;
          if (last_col_time >= 0) begin
            meas_col_gaps++;
            if (t - last_col_time > meas_max_col_gap) meas_max_col_gap = t - last_col_time;
          end
          last_col_time = t;
        end
      end
      if (measure && c.cmd == CMD_ACT) meas_act++;

      // Sequence, refresh and power commands
      if (expect_seq && !seen_seq && c.cmd == expect_seq_cmd
          && (!(c.cmd inside {CMD_MRW, CMD_MRR}) || (c.mr_addr == expect_mr_addr
                                                     && (c.cmd == CMD_MRR || c.mr_data == expect_mr_data)))) begin
        seen_seq  = 1;
        switch_op = expect_switch;
      end else if (expect_ref && !seen_ref
                   && ((expect_ref_all && c.cmd == CMD_REFAB)
                       || (!expect_ref_all && c.cmd == CMD_REFPB && c.bank == expect_ref_bank))) begin
        seen_ref = 1;
      end else begin
        case (c.cmd)
          CMD_MRW, CMD_MRR, CMD_REFAB, CMD_REFPB:
          fail($sformatf("%s without a request", c.cmd.name()));
          CMD_PDE: `FAIL_IF(!last_pd_req && !last_sr_req, "PDE without a request")
          CMD_SRE: `FAIL_IF(!last_sr_req, "SRE without a request")
          CMD_PDX: `FAIL_IF(!last_wake_req && !last_sr_req, "PDX without a request")
          CMD_SRX: `FAIL_IF(!last_wake_req, "SRX without a request")
          default: ;
        endcase
      end

      model_command(c, t, switch_op);
    end

    `FAIL_IF(n_long > 1 || n_short > 1, "more than one command of a CA length in one cycle")
    if (n_long == 1 && n_short == 1) n_pairs++;
    if (has_refpb && has_act) n_refpb_act_pairs++;
    `FAIL_IF(expect_col && !seen_col, "issued entry did not appear as a column command")
    `FAIL_IF(expect_seq && !seen_seq, $sformatf("acknowledged %s did not appear",
                                                expect_seq_cmd.name()))
    `FAIL_IF(expect_ref && !seen_ref, "acknowledged refresh did not appear")
    if (measure) meas_cycles++;
  endtask

  task automatic check_state_outputs();
    `FAIL_IF(seq.pwr_state != m_pwr, $sformatf("pwr_state %s, commands say %s",
                                               seq.pwr_state.name(), m_pwr.name()))
    for (int b = 0; b < NUM_BANKS; b++) begin
      `FAIL_IF(cand.open_valid[b] != m_open[b], $sformatf("open_valid[%0d] differs from commands", b
               ))
      `FAIL_IF(m_open[b] && cand.open_row[b] != m_row[b], $sformatf(
               "open_row[%0d] differs from commands", b))
    end
    `FAIL_IF(refr.bank_open != cand.open_valid, "bank_open differs from open_valid")
    `FAIL_IF(refr.bank_pending != cand.bank_pending, "bank_pending is not a copy")
  endtask

  // ---------------------------------------------------------------------------
  // Acknowledges of this cycle
  // ---------------------------------------------------------------------------
  int seq_wait;
  int ref_wait;

  task automatic take_acks();
    expect_col = 0;
    expect_seq = 0;
    expect_ref = 0;

    if (cand.issue_valid) begin
      int q;
      q = int'(cand.issue_qidx);
      `FAIL_IF(!entry[q].valid, $sformatf("entry %0d issued while free (issued twice?)", q))
      if (entry[q].valid) begin
        `FAIL_IF(!cand.cand_valid[entry[q].bank] || cand.best[entry[q].bank].qidx != QIDX_W'(q),
                 $sformatf("entry %0d issued while not the candidate of bank %0d", q,
                           entry[q].bank))
        expect_col     = 1;
        expect_entry   = entry[q];
        entry[q].valid = 1'b0;
        n_issued_entries++;
      end
    end

    if (seq.cmd_ack) begin
      `FAIL_IF(!seq.cmd_req, "cmd_ack without cmd_req")
      expect_seq     = 1;
      expect_seq_cmd = seq.cmd;
      expect_mr_addr = seq.cmd_mr_addr;
      expect_mr_data = seq.cmd_mr_data;
      expect_switch  = seq.cmd_switch;
      n_seq_acks++;
    end

    if (refr.ref_ack) begin
      `FAIL_IF(!refr.ref_req, "ref_ack without ref_req")
      expect_ref      = 1;
      expect_ref_all  = refr.ref_all;
      expect_ref_bank = refr.ref_bank;
      n_ref_acks++;
    end

    last_pd_req   = refr.pd_req;
    last_sr_req   = refr.sr_req;
    last_wake_req = refr.wake_req;
  endtask

  // ---------------------------------------------------------------------------
  // Refresh requester
  // ---------------------------------------------------------------------------
  int              ref_idle;
  int              ref_age;
  bit              ref_manual;
  bit              ref_all_wanted;
  bit              ref_bank_wanted;
  bit [BANK_W-1:0] ref_wanted_bank;
  bit              ref_wanted_urgent;
  bit              ref_withdraw;

  // The refresh unit withdraws a non-urgent request when a change starts
  task automatic run_refresh(input bit acked);
    if (!seq.ref_enable || ref_withdraw) begin
      refr.ref_req    <= 1'b0;
      refr.ref_urgent <= 1'b0;
      ref_age      = 0;
      ref_withdraw = 0;
      return;
    end
    if (refr.ref_req && !acked) begin
      ref_age++;
      `FAIL_IF(ref_age > REQ_TIMEOUT, "refresh request never acknowledged")
      if (!refr.ref_urgent && ref_age > 200 && chance(5)) refr.ref_urgent <= 1'b1;
      return;
    end
    refr.ref_req    <= 1'b0;
    refr.ref_urgent <= 1'b0;
    ref_age = 0;
    if (ref_manual) begin
      if (ref_all_wanted) begin
        refr.ref_req    <= 1'b1;
        refr.ref_all    <= 1'b1;
        refr.ref_urgent <= 1'b0;
        ref_all_wanted = 0;
      end else if (ref_bank_wanted) begin
        refr.ref_req    <= 1'b1;
        refr.ref_all    <= 1'b0;
        refr.ref_bank   <= ref_wanted_bank;
        refr.ref_urgent <= ref_wanted_urgent;
        ref_bank_wanted = 0;
      end
      return;
    end
    if (ref_idle > 0) begin
      ref_idle--;
      return;
    end
    if (refresh_on && m_pwr == PWR_ACTIVE && !refr.pd_req && !refr.sr_req && !refr.wake_req) begin
      refr.ref_req    <= 1'b1;
      refr.ref_all    <= chance(refresh_all_pct);
      refr.ref_bank   <= BANK_W'($urandom_range(NUM_BANKS - 1));
      refr.ref_urgent <= chance(refresh_urgent_pct);
      ref_idle = $urandom_range(refresh_gap);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence commands
  // ---------------------------------------------------------------------------
  typedef struct {
    lx_cmd_e       cmd;
    bit [MR_W-1:0] addr;
    bit [MR_W-1:0] data;
    bit            switch_op;
  } seq_item_t;

  seq_item_t seq_list         [$];
  int        seq_gap;
  bit        seq_back_to_back;
  int        seq_withdrawn;
  bit        seq_withdraw;

  task automatic push_seq(input lx_cmd_e c);
    seq_list.push_back('{c, MR_W'($urandom_range(255)), MR_W'($urandom_range(255)), 1'b0});
  endtask

  // The MRW that changes the operating set point
  task automatic push_switch();
    seq_list.push_back('{CMD_MRW, MR_W'($urandom_range(255)), MR_W'($urandom_range(255)), 1'b1});
  endtask

  task automatic run_seq(input bit acked);
    if (seq_withdraw) begin
      seq.cmd_req    <= 1'b0;
      seq.cmd_switch <= 1'b0;
      seq_withdraw = 0;
      seq_wait     = 0;
      return;
    end
    if (seq_withdrawn > 0) begin
      seq_withdrawn--;
      if (seq_withdrawn == 0) seq.cmd_req <= 1'b1;
      return;
    end
    if (seq.cmd_req && !acked) begin
      seq_wait++;
      `FAIL_IF(seq_wait > REQ_TIMEOUT, $sformatf("sequence command %s never acknowledged",
                                                 seq.cmd.name()))
      // SRE is withdrawn now and then, as the drain status gates it
      if (seq.cmd == CMD_SRE && chance(30)) begin
        seq.cmd_req <= 1'b0;
        seq_withdrawn = 1 + $urandom_range(2);
      end
      return;
    end
    seq.cmd_req    <= 1'b0;
    seq.cmd_switch <= 1'b0;
    seq_wait = 0;
    if (seq_gap > 0) begin
      seq_gap--;
      return;
    end
    if (seq_list.size() > 0) begin
      seq.cmd_req     <= 1'b1;
      seq.cmd         <= seq_list[0].cmd;
      seq.cmd_mr_addr <= seq_list[0].addr;
      seq.cmd_mr_data <= seq_list[0].data;
      seq.cmd_switch  <= seq_list[0].switch_op;
      void'(seq_list.pop_front());
      seq_gap = $urandom_range(3);
      if (seq_back_to_back) seq_gap = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Entry age and progress
  // ---------------------------------------------------------------------------
  task automatic check_entry_age();
    for (int i = 0; i < QDEPTH; i++) begin
      if (entry[i].valid && cycle - entry[i].born > ENTRY_TIMEOUT) begin
        fail($sformatf(
             "entry %0d (bank %0d) not issued after %0d cycles", i, entry[i].bank, ENTRY_TIMEOUT));
        entry[i].born = cycle;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Models, one step per cycle
  // ---------------------------------------------------------------------------
  task automatic reset_models();
    for (int i = 0; i < QDEPTH; i++) entry[i].valid = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      stage_valid[b] = 1'b0;
      stage_best[b]  = '0;
      next_valid[b]  = 1'b0;
      next_best[b]   = '0;
      m_open[b]      = 1'b0;
      m_row[b]       = '0;
    end
    history.delete();
    seq_list.delete();
    m_pwr           = PWR_PD;
    m_refreshed     = '1;
    m_ca_free       = -1000;
    m_srx_due       = -1000;
    m_pdx_due       = -1000;
    m_pde_cycle     = -1;
    m_clear_cycle   = -1;
    m_pdx_time      = -1;
    m_srx_time      = -1;
    m_switch_time   = -1;
    m_after_switch  = -1;
    expect_col      = 0;
    expect_seq      = 0;
    expect_ref      = 0;
    last_pd_req     = 0;
    last_sr_req     = 0;
    last_wake_req   = 0;
    seq_wait        = 0;
    ref_age         = 0;
    ref_idle        = 0;
    ref_all_wanted  = 0;
    ref_bank_wanted = 0;
    ref_withdraw    = 0;
    seq_gap         = 0;
    seq_withdrawn   = 0;
    seq_withdraw    = 0;
    cand_drop       = '0;
    last_pre_time   = -1000;

    cand.cand_valid      <= '0;
    cand.best            <= '0;
    cand.row_hit_pending <= '0;
    cand.bank_pending    <= '0;
    seq.cmd_req          <= 1'b0;
    seq.cmd              <= CMD_NOP;
    seq.cmd_mr_addr      <= '0;
    seq.cmd_mr_data      <= '0;
    seq.cmd_switch       <= 1'b0;
    refr.ref_req         <= 1'b0;
    refr.ref_all         <= 1'b0;
    refr.ref_bank        <= '0;
    refr.ref_urgent      <= 1'b0;
  endtask

  // The unit registers its reset, so the models run on the same registered
  // copy and stay in step with the unit
  always @(posedge clk) rst_n <= rst_drive_n;

  always @(posedge clk) begin
    bit seq_acked;
    bit ref_acked;
    if (!rst_n) begin
      reset_models();
    end else begin
      seq_acked = seq.cmd_ack;
      ref_acked = refr.ref_ack;
      check_slots();
      if (seq.counters_clear) model_clear();
      check_state_outputs();
      rank_stage();
      take_acks();
      if (traffic_on && chance(arrival_pct)) add_entry();
      drive_candidates();
      run_refresh(ref_acked);
      run_seq(seq_acked);
      check_entry_age();
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Slow inputs, driven between clock edges
  // ---------------------------------------------------------------------------
  task automatic apply_timing(input lx_timing_t t);
    cur_timing = t;
    cfg.timing = t;
    history_span = 4 *
        (tv(t.t_xsr) + tv(t.t_rfc_ab) + tv(t.wl) + tv(t.t_wr) + tv(t.rl) + tv(t.t_fc) + 64);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic do_reset(input lx_timing_t t);
    @(negedge clk);
    rst_drive_n = 1'b0;

    // The unit's own reset follows one edge later, on entry and on release,
    // so every step below is one cycle later than the driven reset
    @(negedge clk);
    apply_timing(t);
    seq.counters_clear = 1'b0;
    refr.pd_req        = 1'b0;
    refr.sr_req        = 1'b0;
    refr.wake_req      = 1'b0;
    wait_cycles(2 + $urandom_range(3));
    rst_drive_n = 1'b1;
    wait_cycles(3);
    // Power-down exit first, as initialization does
    push_seq(CMD_PDX);
    wait_until_idle_seq();
  endtask

  task automatic wait_until_idle_seq();
    int n;
    n = 0;
    while ((seq_list.size() > 0 || seq.cmd_req || seq_withdrawn > 0) && n < 2 * REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
  endtask

  task automatic drain();
    int n;
    traffic_on = 0;
    n          = 0;
    while (count_entries() > 0 && n < ENTRY_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(count_entries() > 0, "queue did not drain")
  endtask

  task automatic wait_power(input lx_pwr_e state);
    int n;
    n = 0;
    while (seq.pwr_state != state && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(seq.pwr_state != state, $sformatf("power state %s not reached", state.name()))
  endtask

  task automatic wait_refresh_done();
    int n;
    n = 0;
    while (refr.ref_req && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
  endtask

  // Idle power-down and self-refresh, as the refresh unit asks for them.
  // Self-refresh may also be asked for from power-down.
  task automatic power_episode(input bit self_refresh, input bit then_power_down,
                               input bit from_power_down);
    bit was_on;
    was_on = traffic_on;
    drain();
    refresh_on = 0;
    wait_refresh_done();
    if (self_refresh) begin
      ref_manual     = 1;
      ref_all_wanted = 1;
      wait_cycles(2);
      wait_refresh_done();
      ref_manual = 0;
      if (from_power_down) begin
        refr.pd_req = 1'b1;
        wait_power(PWR_PD);
        refr.pd_req = 1'b0;
        wait_cycles($urandom_range(20));
      end
      refr.sr_req = 1'b1;
      wait_power(PWR_SR);
      refr.sr_req = 1'b0;
      if (then_power_down) begin
        refr.pd_req = 1'b1;
        wait_power(PWR_SRPD);
        refr.pd_req = 1'b0;
      end
    end else begin
      refr.pd_req = 1'b1;
      wait_power(PWR_PD);
      refr.pd_req = 1'b0;
    end
    wait_cycles(5 + $urandom_range(40));
    refr.wake_req = 1'b1;
    wait_power(PWR_ACTIVE);
    refr.wake_req = 1'b0;
    traffic_on    = was_on;
  endtask

  // A frequency change as the sequencer runs it, loading the other set
  task automatic change_episode(input lx_timing_t next);
    bit was_on;
    bit was_refresh;
    was_on      = traffic_on;
    was_refresh = refresh_on;
    drain();
    refresh_on = 0;
    wait_refresh_done();
    push_seq(CMD_PREA);
    push_seq(CMD_REFAB);
    push_seq(CMD_MRW);
    push_seq(CMD_MRW);
    push_seq(CMD_MRR);
    push_seq(CMD_SRE);
    push_seq(CMD_PDE);
    wait_until_idle_seq();
    wait_power(PWR_SRPD);
    wait_cycles(3);
    seq.counters_clear = 1'b1;
    apply_timing(next);
    wait_cycles(1);
    seq.counters_clear = 1'b0;
    wait_cycles(8);
    push_seq(CMD_PDX);
    push_seq(CMD_SRX);
    push_seq(CMD_MRW);
    push_switch();
    wait_until_idle_seq();
    refresh_on = was_refresh;
    traffic_on = was_on;
  endtask

  // Power requests that drop again after a cycle or two, as the refresh unit
  // drives them from its idle status. A state entered anyway is left again.
  task automatic power_blips(input int count);
    bit was_on;
    was_on = traffic_on;
    drain();
    refresh_on = 0;
    wait_refresh_done();
    for (int n = 0; n < count; n++) begin
      case ($urandom_range(
          2
      ))
        0: refr.pd_req = 1'b1;
        1: refr.sr_req = 1'b1;
        default: begin
          refr.pd_req = 1'b1;
          wait_power(PWR_PD);
          refr.pd_req   = 1'b0;
          refr.wake_req = 1'b1;
        end
      endcase
      wait_cycles(1 + $urandom_range(2));
      refr.pd_req   = 1'b0;
      refr.sr_req   = 1'b0;
      refr.wake_req = 1'b0;
      wait_cycles(4 + $urandom_range(20));
      if (seq.pwr_state != PWR_ACTIVE) begin
        refr.wake_req = 1'b1;
        wait_power(PWR_ACTIVE);
        refr.wake_req = 1'b0;
      end
    end
    refresh_on = 1;
    traffic_on = was_on;
  endtask

  // Self-refresh asked for straight after an SRX must wait for a refresh
  task automatic sre_needs_refresh();
    bit was_on;
    was_on = traffic_on;
    drain();
    refresh_on = 0;
    wait_refresh_done();
    refr.sr_req = 1'b1;
    wait_cycles(300);
    `FAIL_IF(seq.pwr_state != PWR_ACTIVE, "self-refresh entered with no refresh since SRX")
    ref_manual     = 1;
    ref_all_wanted = 1;
    wait_power(PWR_SR);
    ref_manual  = 0;
    refr.sr_req = 1'b0;
    wait_cycles(30);
    refr.wake_req = 1'b1;
    wait_power(PWR_ACTIVE);
    refr.wake_req = 1'b0;
    refresh_on    = 1;
    traffic_on    = was_on;
  endtask

  // A change to the current point loads the set right after PDE, with no
  // handshake in between. PDX is already waiting at the clear, and SRX
  // follows it with no gap.
  task automatic clear_in_park(input lx_timing_t next, input string name);
    int n;
    drain();
    refresh_on = 0;
    wait_refresh_done();
    seq_back_to_back = 1;
    push_seq(CMD_PREA);
    push_seq(CMD_REFAB);
    push_seq(CMD_SRE);
    push_seq(CMD_PDE);
    push_seq(CMD_PDX);
    push_seq(CMD_SRX);

    n = 0;
    while (m_pwr != PWR_SRPD && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    `FAIL_IF(m_pwr != PWR_SRPD, "self-refresh power-down not reached")
    seq.counters_clear = 1'b1;
    apply_timing(next);
    wait_cycles(1);
    seq.counters_clear = 1'b0;
    `FAIL_IF(m_clear_cycle != m_pde_cycle + 1, "clear did not come one cycle after PDE")

    wait_until_idle_seq();
    n = 0;
    while (m_pwr != PWR_ACTIVE && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    seq_back_to_back = 0;
    $display("  %s set: PDE cycle %0d, clear cycle %0d, PDX CK %0d (due %0d), SRX CK %0d (due %0d)",
             name, m_pde_cycle, m_clear_cycle, m_pdx_time, m_pdx_due, m_srx_time, m_srx_due);
    `FAIL_IF(m_pdx_time < 4 * m_clear_cycle || m_srx_time < m_pdx_time,
             "PDX and SRX did not follow the clear")
  endtask

  // One kind of request is raised as soon as the switching MRW is seen. It
  // must wait out tFC, and with a window long enough for the request to reach
  // the arbiter it must issue within a few CK of the window's end.
  typedef enum int {
    HELD_URGENT_REFRESH,
    HELD_ACT,
    HELD_PDE,
    HELD_SEQUENCE,
    NUM_HELD
  } held_e;

  task automatic switch_case(input held_e kind);
    int     n;
    longint earliest;
    m_switch_time = -1;
    push_switch();
    n = 0;
    while (m_switch_time < 0 && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    if (m_switch_time < 0) begin
      fail("switching MRW did not issue");
      return;
    end

    case (kind)
      HELD_URGENT_REFRESH: begin
        ref_wanted_bank   = BANK_W'($urandom_range(NUM_BANKS - 1));
        ref_wanted_urgent = 1;
        ref_bank_wanted   = 1;
      end
      HELD_ACT: traffic_on = 1;
      HELD_PDE: refr.pd_req = 1'b1;
      default: begin
        seq_back_to_back = 1;
        push_seq(CMD_PREA);
        push_seq(CMD_MRR);
      end
    endcase

    n = 0;
    while (m_after_switch < 0 && n < REQ_TIMEOUT) begin
      @(negedge clk);
      n++;
    end
    earliest = m_switch_time + gap_max(tv(cur_timing.t_fc), tv(cur_timing.t_mrw));
    $display("  %s, tFC %0d: switch at CK %0d, next command at CK %0d", kind.name(),
             cur_timing.t_fc, m_switch_time, m_after_switch);
    if (m_after_switch < 0) fail($sformatf("no command after the switch in %s", kind.name()));
    else
      `FAIL_IF(
          cur_timing.t_fc >= 32 && m_after_switch > earliest + SWITCH_SLACK, $sformatf(
          "%s: first command at CK %0d, tFC allows CK %0d", kind.name(), m_after_switch, earliest))
    n_switch_cases++;

    case (kind)
      HELD_URGENT_REFRESH: wait_refresh_done();
      HELD_ACT:            drain();
      HELD_PDE: begin
        wait_power(PWR_PD);
        refr.pd_req   = 1'b0;
        refr.wake_req = 1'b1;
        wait_power(PWR_ACTIVE);
        refr.wake_req = 1'b0;
      end
      default: begin
        wait_until_idle_seq();
        seq_back_to_back = 0;
      end
    endcase
    wait_cycles(20);
  endtask

  task automatic measure_window(input int warmup, input int length);
    wait_cycles(warmup);
    meas_cycles      = 0;
    meas_rd32        = 0;
    meas_act         = 0;
    meas_col_gaps    = 0;
    meas_max_col_gap = 0;
    last_col_time    = -1;
    measure          = 1;
    wait_cycles(length);
    measure = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic set_mixed();
    arrival_pct        = 60;
    read_pct           = 60;
    bl32_pct           = 50;
    masked_pct         = 20;
    row_span           = 4;
    shuffle_pct        = 20;
    urgent_pct         = 3;
    bank_span          = NUM_BANKS;
    sequential         = 0;
    refresh_gap        = 120;
    refresh_all_pct    = 25;
    refresh_urgent_pct = 20;
  endtask

  task automatic phase_mixed();
    $display("phase: mixed traffic, refresh, sequence and power commands, reset");
    set_mixed();
    page_idle          = 16'd24;
    cfg.gcfg.page_idle = page_idle;
    do_reset(timing_a());
    traffic_on = 1;
    refresh_on = 1;
    for (int round = 0; round < 24; round++) begin
      wait_cycles(800 + $urandom_range(800));
      case (round % 6)
        0: begin
          // Mode-register commands with traffic running
          for (int n = 0; n < 6; n++) push_seq(chance(60) ? CMD_MRW : CMD_MRR);
        end
        1: begin
          power_episode(0, 0, 0);
          power_blips(12);
        end
        2: begin
          push_seq(CMD_PREA);
          push_seq(CMD_REFAB);
          push_seq(CMD_MRW);
          push_seq(CMD_MRR);
        end
        3: power_episode(1, round % 12 > 6, round % 12 < 6);
        4: begin
          change_episode((round % 12 > 6) ? timing_a() : timing_b());
          sre_needs_refresh();
        end
        default: begin
          page_idle          = (page_idle == 0) ? 16'd5 : ((page_idle == 16'd5) ? 16'd60 : 16'd0);
          cfg.gcfg.page_idle = page_idle;
          // Refresh switched off and on again with requests pending
          for (int dip = 0; dip < 20; dip++) begin
            wait_cycles(20 + $urandom_range(30));
            seq.ref_enable = 1'b0;
            wait_cycles(1 + $urandom_range(3));
            seq.ref_enable = 1'b1;
          end
        end
      endcase
      if (round == 8 || round == 19) begin
        // Reset in mid-traffic
        wait_cycles($urandom_range(50));
        do_reset(timing_b());
        traffic_on = 1;
        refresh_on = 1;
      end
    end
    wait_cycles(500);
    drain();
    refresh_on = 0;
    wait_refresh_done();
    wait_until_idle_seq();
  endtask

  task automatic phase_stress();
    $display("phase: random BL32 reads with dense refresh");
    set_mixed();
    read_pct           = 100;
    bl32_pct           = 100;
    row_span           = 1 << 16;
    arrival_pct        = 100;
    refresh_gap        = 6;
    refresh_all_pct    = 5;
    refresh_urgent_pct = 50;
    shuffle_pct        = 10;
    cfg.gcfg.page_idle = 16'd8;
    do_reset(timing_a());
    n_pairs           = 0;
    n_refpb_act_pairs = 0;
    n_close_pre_pairs = 0;
    traffic_on        = 1;
    refresh_on        = 1;
    wait_cycles(15000);
    drain();
    refresh_on = 0;
    wait_refresh_done();
    $display("  same-cycle pairs %0d, REFPB with ACT %0d, PRE pairs under 4 CK apart %0d", n_pairs,
             n_refpb_act_pairs, n_close_pre_pairs);
    `FAIL_IF(n_refpb_act_pairs < 20, "stress made too few REFPB and ACT pairs in one cycle")
    `FAIL_IF(n_close_pre_pairs < 100, "stress made too few close PRE pairs")
  endtask

  task automatic phase_random_reads();
    real util;
    real act_gap;
    $display("phase: random BL32 reads at 3200 MT/s");
    set_mixed();
    read_pct           = 100;
    bl32_pct           = 100;
    row_span           = 1 << 16;
    arrival_pct        = 100;
    shuffle_pct        = 0;
    urgent_pct         = 0;
    refresh_gap        = 390;
    refresh_all_pct    = 0;
    refresh_urgent_pct = 0;
    cfg.gcfg.page_idle = 16'd64;
    do_reset(timing_3200());
    traffic_on = 1;
    refresh_on = 1;
    measure_window(1000, 20000);
    util    = 100.0 * real'(meas_rd32 * 16) / real'(meas_cycles * 4);
    act_gap = real'(meas_cycles * 4) / real'(meas_act);
    $display("  data-bus utilization %0.1f %%, mean ACT gap %0.1f CK", util, act_gap);
    `FAIL_IF(util < MIN_RANDOM_UTIL, $sformatf("random-read utilization %0.1f %% below %0d %%",
                                               util, MIN_RANDOM_UTIL))
    drain();
    refresh_on = 0;
    wait_refresh_done();
  endtask

  task automatic phase_sequential(input int banks);
    $display("phase: sequential BL32 row hits on %0d bank(s) at 3200 MT/s", banks);
    set_mixed();
    sequential  = 1;
    bank_span   = banks;
    arrival_pct = 100;
    shuffle_pct = 0;
    urgent_pct  = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      seq_row[b]  = ROW_MAX_W'($urandom_range(65535));
      seq_ccol[b] = '0;
    end
    cfg.gcfg.page_idle = 16'd0;
    do_reset(timing_3200());
    traffic_on = 1;
    refresh_on = 0;

    // The window opens once the first entries have passed the age cap. They
    // arrive together and cross it together, and a candidate that moves in
    // the cycle before a due column command delays it by two cycles.
    measure_window(2 * AGE_CAP, 4000);
    $display("  %0d column commands, largest gap %0d CK", meas_col_gaps + 1, meas_max_col_gap);
    `FAIL_IF(meas_max_col_gap != 16, $sformatf("row-hit column gap reached %0d CK, not 16",
                                               meas_max_col_gap))
    drain();
  endtask

  task automatic phase_long_open_row();
    int acts;
    int closes;
    $display("phase: one row left open for 66,000 idle cycles with IDLE_CLOSE 0");
    set_mixed();
    sequential         = 1;
    bank_span          = 1;
    arrival_pct        = 100;
    shuffle_pct        = 0;
    urgent_pct         = 0;
    seq_row[0]         = ROW_MAX_W'($urandom_range(65535));
    seq_ccol[0]        = '0;
    cfg.gcfg.page_idle = 16'd0;
    do_reset(timing_3200());
    refresh_on = 0;
    traffic_on = 1;
    wait_cycles(50);
    drain();

    // The page-idle counter saturates and must not close the row
    acts   = n_cmd[CMD_ACT];
    closes = n_cmd[CMD_PRE] + n_cmd[CMD_PREA];
    wait_cycles(66000);
    traffic_on = 1;
    wait_cycles(200);
    drain();
    `FAIL_IF(n_cmd[CMD_ACT] != acts || n_cmd[CMD_PRE] + n_cmd[CMD_PREA] != closes,
             "row closed or opened again after a long idle time with IDLE_CLOSE 0")
  endtask

  task automatic phase_short_timing();
    $display("phase: mixed traffic with zero tRTP and tRTW and RL below WL");
    set_mixed();
    refresh_on         = 0;
    cfg.gcfg.page_idle = 16'd24;
    do_reset(timing_short());
    traffic_on = 1;
    refresh_on = 1;
    wait_cycles(6000);
    drain();
    refresh_on = 0;
    wait_refresh_done();
  endtask

  task automatic phase_clear_in_park();
    $display("phase: counter clear one cycle after PDE, then PDX and SRX at once");
    set_mixed();
    cfg.gcfg.page_idle = 16'd24;
    for (int k = 0; k < 2; k++) begin
      do_reset(timing_park_base());
      traffic_on = 1;
      refresh_on = 1;
      wait_cycles(400);
      if (k == 0) clear_in_park(timing_park_slow(), "slower");
      else clear_in_park(timing_park_fast(), "faster");
      traffic_on = 1;
      refresh_on = 1;
      wait_cycles(400);
      drain();
      refresh_on = 0;
      wait_refresh_done();
    end
  endtask

  task automatic phase_switch_window();
    $display("phase: requests raised inside tFC of a set-point switch");
    set_mixed();
    cfg.gcfg.page_idle = 16'd8;
    for (int k = 0; k < 3; k++) begin
      do_reset(timing_switch((k == 0) ? 161 : ((k == 1) ? 45 : 6)));
      ref_manual = 1;
      for (int kind = 0; kind < NUM_HELD; kind++) switch_case(held_e'(kind));
      ref_manual = 0;
    end
  endtask

  // A non-urgent REFPB stands for a lead of 1 to L + 1 cycles and is then
  // withdrawn, where the ack comes in its L-th cycle when it is left alone. A
  // lead of L - 1 drops it in the cycle its slot would have been taken. A
  // REFPB acknowledged before the withdrawal must appear, and none may appear
  // after it.
  task automatic refresh_withdrawn_case(input int lead, output int ack_after);
    longint refpb_before;
    int     n;

    wait_cycles(80);
    refpb_before      = n_cmd[CMD_REFPB];
    ref_wanted_bank   = BANK_W'($urandom_range(NUM_BANKS - 1));
    ref_wanted_urgent = 0;
    ref_bank_wanted   = 1;
    ack_after         = -1;

    // The request stands from the next cycle on
    n                 = 0;
    while (ack_after < 0 && n < ((lead > 0) ? lead : REQ_TIMEOUT)) begin
      wait_cycles(1);
      n++;
      if (refr.ref_ack) ack_after = n;
    end
    if (ack_after < 0) ref_withdraw = 1;
    wait_cycles(40);
    `FAIL_IF(refr.ref_req, "refresh request still standing")
    `FAIL_IF(n_cmd[CMD_REFPB] != refpb_before + (ack_after > 0 ? 1 : 0),
             $sformatf("lead %0d, ack after %0d cycles: %0d REFPB issued", lead, ack_after,
                       n_cmd[CMD_REFPB] - refpb_before))
  endtask

  task automatic phase_refresh_withdrawn();
    int latency;
    int ack_after;
    int withdrawn;
    int acked;
    $display("phase: non-urgent REFPB withdrawn before its ack");
    set_mixed();
    cfg.gcfg.page_idle = 16'd8;
    do_reset(timing_a());
    traffic_on = 0;
    refresh_on = 0;
    ref_manual = 1;
    withdrawn  = 0;
    acked      = 0;
    refresh_withdrawn_case(0, latency);
    `FAIL_IF(latency < 2, $sformatf("REFPB acknowledged %0d cycles after its request", latency))
    for (int round = 0; round < 4; round++) begin
      for (int lead = 1; lead <= latency + 1; lead++) begin
        refresh_withdrawn_case(lead, ack_after);
        if (ack_after > 0) acked++;
        else withdrawn++;
      end
    end
    ref_manual = 0;
    $display("  ack after %0d cycles when left alone, %0d withdrawn, %0d acknowledged first",
             latency, withdrawn, acked);
    `FAIL_IF(withdrawn == 0 || acked == 0, "withdrawal cases did not fall on both sides of the ack")
  endtask

  `include "bank_passturn.svh"
  `include "bank_withdrawn.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    errors      = 0;
    passed      = 0;
    cycle       = 0;
    measure     = 0;
    traffic_on  = 0;
    refresh_on  = 0;
    ref_manual  = 0;
    mr_on       = 0;
    episodes_on = 0;
    foreach (n_cmd[i]) n_cmd[i] = 0;
    n_issued_entries   = 0;
    n_seq_acks         = 0;
    n_ref_acks         = 0;
    n_switch_cases     = 0;
    rst_n              = 1'b0;
    rst_drive_n        = 1'b0;
    cfg.gcfg           = '0;
    cfg.timing         = timing_a();
    seq.ref_enable     = 1'b1;
    seq.counters_clear = 1'b0;
    refr.pd_req        = 1'b0;
    refr.sr_req        = 1'b0;
    refr.wake_req      = 1'b0;
    seq_back_to_back   = 0;
    set_mixed();

    phase_mixed();
    phase_stress();
    phase_random_reads();
    phase_sequential(1);
    phase_sequential(NUM_BANKS);
    phase_long_open_row();
    phase_short_timing();
    phase_clear_in_park();
    phase_switch_window();
    phase_refresh_withdrawn();
    phase_pass_turn();
    phase_withdrawn();

    $display("commands: ACT %0d RD %0d WR %0d PRE %0d PREA %0d REFPB %0d REFAB %0d MRW %0d MRR %0d",
             n_cmd[CMD_ACT], n_cmd[CMD_RD], n_cmd[CMD_WR], n_cmd[CMD_PRE], n_cmd[CMD_PREA],
             n_cmd[CMD_REFPB], n_cmd[CMD_REFAB], n_cmd[CMD_MRW], n_cmd[CMD_MRR]);
    $display("          SRE %0d SRX %0d PDE %0d PDX %0d", n_cmd[CMD_SRE], n_cmd[CMD_SRX],
             n_cmd[CMD_PDE], n_cmd[CMD_PDX]);
    $display("entries issued %0d, sequence acks %0d, refresh acks %0d", n_issued_entries,
             n_seq_acks, n_ref_acks);
    `FAIL_IF(n_issued_entries == 0 || n_seq_acks == 0 || n_ref_acks == 0 || n_switch_cases == 0,
             "a check never ran")
    finish_test();
  end

endmodule
