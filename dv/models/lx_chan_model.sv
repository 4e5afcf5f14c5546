// =============================================================================
// lx_chan_model.sv : PHY and LPDDR4X channel model
// =============================================================================

module lx_chan_model
  import lx_pkg::*;
  import lx_tb_points_pkg::*;
#(
    parameter string NAME  = "chan",
    parameter int    ROW_W = ROW_MAX_W
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [NUM_PHASES-1:0][             3:0] phy_cmd,
    input  logic        [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank,
    input  logic        [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr,
    input  logic        [NUM_PHASES-1:0]                   phy_cmd_bl32,
    input  logic        [NUM_PHASES-1:0]                   phy_cmd_masked,
    input  logic        [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr,
    input  logic        [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data,
    input  logic        [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    input  logic        [NUM_PHASES-1:0]                   phy_wrdata_en,
    input  logic        [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,
    output logic        [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    output logic        [NUM_PHASES-1:0]                   phy_rddata_valid,
    input  logic                                           phy_dram_reset_n,
    input  logic                                           clock_ack,
    input  logic                                           phy_dly_req,
    input  logic                                           phy_dly_we,
    input  logic        [ DLY_IDX_W-1:0]                   phy_dly_idx,
    input  logic        [    CODE_W-1:0]                   phy_dly_wdata,
    output logic                                           phy_dly_ack,
    output logic        [    CODE_W-1:0]                   phy_dly_rdata,
    output int unsigned                                    error_count,
    output int                                             refresh_debt,
    output int                                             running_point,
    output lx_pwr_e                                        power_state,
    output logic                                           fsp_op,
    output logic                                           fsp_wr
);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    int  ck;
    real ps;
  } stamp_t;

  typedef struct {
    real        ps;
    int         ck;
    lx_cmd_e    cmd;
    int         bank;
    int         addr;
    bit         bl32;
    bit         masked;
    logic [7:0] mr_addr;
    logic [7:0] mr_data;
    real        tck_ps;
    real        need_ns;
  } trace_t;

  typedef struct {
    int         snap_cycle;
    int         first_phase;
    int         phases;
    int         bank;
    int         row;
    int         col;
    bit         mrr;
    logic [7:0] mr_value;
  } read_t;

  typedef struct {
    int bank;
    int row;
    int col;
    bit masked;
  } write_phase_t;

  // Settling interval before or after a clock change, for the overhead figure
  typedef struct {
    real from_ps;
    real to_ps;
  } settle_t;

  localparam int DQ_READ = 1;
  localparam int DQ_WRITE = 2;
  localparam int CODE_COUNT = 16;
  localparam logic [PHASE_DATA_W-1:0] STRAY_DATA = 32'hdead_beef;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Settings take their defaults in the declarations, so a testbench may
  // change them at time zero without a race against this module.
  logic [  MR_W-1:0] sp_addr = SP_ADDR;
  int                sp_wr_bit = SP_WR_BIT;
  int                sp_op_bit = SP_OP_BIT;
  bit                mr_check = 1'b1;
  int                dly_delay_min = 1;
  int                dly_delay_max = 3;
  logic [RATE_W-1:0] ref_rate = RATE_ONE;
  int                ref_postpone = 64;
  int                ref_pullin = 64;
  int                ref_slack = 1;
  int                print_limit = 50;
  bit                verbose = 1'b0;

  // Position of the set-point bits, as programmed in SPDESC
  function automatic void set_spdesc(logic [MR_W-1:0] addr, int wr_bit, int op_bit);
    sp_addr   = addr;
    sp_wr_bit = wr_bit;
    sp_op_bit = op_bit;
  endfunction

  function automatic void set_mr_check(bit enable);
    mr_check = enable;
  endfunction

  // Cycles from a delay-code request to its acknowledge, drawn per request
  function automatic void set_dly_delay(int min_cycles, int max_cycles);
    dly_delay_min = (min_cycles < 1) ? 1 : min_cycles;
    dly_delay_max = (max_cycles < dly_delay_min) ? dly_delay_min : max_cycles;
  endfunction

  // REFCTL fields, with a slack in units for the phase of the model's own timer
  function automatic void set_refresh(logic [RATE_W-1:0] rate, int postpone, int pullin,
                                      int slack = 1);
    ref_rate     = rate;
    ref_postpone = postpone;
    ref_pullin   = pullin;
    ref_slack    = slack;
  endfunction

  function automatic void set_print_limit(int limit);
    print_limit = limit;
  endfunction

  function automatic void set_verbose(bit enable);
    verbose = enable;
  endfunction

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  // Violations are printed and counted rather than raised with $error. The
  // simulator stops at the first $error, and the error tests need every count.
  function automatic void report(string message);
    error_count++;
    if (error_count <= print_limit) $display("%%Error: %0t %s: %s", $realtime, NAME, message);
    else if (error_count == print_limit + 1)
      $display("%%Error: %0t %s: further errors are counted only", $realtime, NAME);
  endfunction

  function automatic string cmd_name(lx_cmd_e cmd);
    case (cmd)
      CMD_NOP:   return "NOP";
      CMD_ACT:   return "ACT";
      CMD_RD:    return "RD";
      CMD_WR:    return "WR";
      CMD_PRE:   return "PRE";
      CMD_PREA:  return "PREA";
      CMD_REFPB: return "REFPB";
      CMD_REFAB: return "REFAB";
      CMD_MRW:   return "MRW";
      CMD_MRR:   return "MRR";
      CMD_SRE:   return "SRE";
      CMD_SRX:   return "SRX";
      CMD_PDE:   return "PDE";
      CMD_PDX:   return "PDX";
      default:   return $sformatf("code %0d", int'(cmd));
    endcase
  endfunction

  function automatic real now_ps();
    return $realtime / 1ps;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock and timing table
  // ---------------------------------------------------------------------------
  int  cycle;
  real last_edge_ps;
  real cycle_start_ps;
  real tck_ps;
  int  point;
  bit  clock_known;
  int  clock_change_ck;
  int  need_ck         [NUM_TIM_REGS];
  int  need_ckelck;
  int  need_ckckeh;
  int  timing_seen;

  // A change seen at this edge, checked once the reset pin is known
  bit  clock_changed;
  real old_tck_ps;
  int  old_ckelck;

  // Table of the point at the measured clock, with the test's overrides
  function automatic void load_timing();
    for (int i = 0; i < NUM_TIM_REGS; i++) need_ck[i] = timing_ck(point, i, tck_ps);
    timing_seen = timing_edits;
  endfunction

  // The table point follows the clock, and keeps the last known point while
  // the clock matches none, so RL and WL stay defined.
  function automatic void measure_clock(real edge_ps);
    real period_ps;
    int  matched;
    if (last_edge_ps < 0.0) return;
    period_ps = edge_ps - last_edge_ps;
    if (tck_ps == period_ps / 4.0 && clock_known) begin
      if (timing_seen != timing_edits) load_timing();
      return;
    end
    if (clock_known) begin
      clock_changed = 1'b1;
      old_tck_ps    = tck_ps;
      old_ckelck    = need_ckelck;
    end
    tck_ps  = period_ps / 4.0;
    matched = point_of_period(period_ps);
    if (matched != running_point && verbose)
      $display("%0t %s: clock period %0.0f ps, point %0d", $realtime, NAME, period_ps, matched);
    running_point = matched;
    if (matched >= 0) point = matched;
    clock_known     = 1'b1;
    clock_change_ck = cycle * NUM_PHASES;
    load_timing();
    need_ckelck = ns_to_ck(CKELCK_NS[point], CKELCK_NCK[point], tck_ps);
    need_ckckeh = ns_to_ck(CKCKEH_NS[point], CKCKEH_NCK[point], tck_ps);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory, data bus and PHY queues
  // ---------------------------------------------------------------------------
  logic         [            15:0] memory            [int];
  write_phase_t                    write_phase       [int];
  read_t                           reads             [         $];
  logic         [PHASE_DATA_W-1:0] drive_data        [int];
  int                              dq_owner          [int];
  logic         [      CODE_W-1:0] dly_code          [   NUM_DLY];

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  bit                              powered;
  bit                              in_reset;
  bit                              first_after_reset;
  bit                              bank_open         [ NUM_BANKS];
  int                              open_row          [ NUM_BANKS];
  int                              ca_free_ck;
  bit                              sr_exited;
  bit                              refab_since_srx;
  logic         [   NUM_BANKS-1:0] refpb_since_srx;
  logic         [             7:0] mr_set            [         2] [256];
  logic         [             7:0] desc_value;
  int                              cmd_count         [CODE_COUNT];

  stamp_t                          act_stamp         [ NUM_BANKS];
  stamp_t                          act_history       [         $];
  stamp_t                          pre_stamp         [ NUM_BANKS];
  stamp_t                          prea_stamp;
  stamp_t                          ppd_stamp;
  stamp_t                          rd_stamp;
  bit                              rd_bl32;
  stamp_t                          wr_stamp;
  bit                              wr_bl32;
  stamp_t                          masked_stamp;
  stamp_t                          rd_bank_stamp     [ NUM_BANKS];
  bit                              rd_bank_bl32      [ NUM_BANKS];
  stamp_t                          wr_bank_stamp     [ NUM_BANKS];
  bit                              wr_bank_bl32      [ NUM_BANKS];
  stamp_t                          refpb_stamp       [ NUM_BANKS];
  stamp_t                          refpb_any_stamp;
  stamp_t                          refab_stamp;
  stamp_t                          mrw_stamp;
  stamp_t                          mrr_stamp;
  stamp_t                          sre_stamp;
  stamp_t                          srx_stamp;
  stamp_t                          pde_stamp;
  stamp_t                          pdx_stamp;
  stamp_t                          switch_stamp;
  stamp_t                          change_stamp;
  stamp_t                          ack_stamp;
  bit                              ack_high;
  bit                              change_open;

  function automatic stamp_t never();
    stamp_t stamp;
    stamp.ck = -1;
    stamp.ps = 0.0;
    return stamp;
  endfunction

  function automatic void clear_channel();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_open[b]     = 1'b0;
      open_row[b]      = 0;
      act_stamp[b]     = never();
      pre_stamp[b]     = never();
      rd_bank_stamp[b] = never();
      wr_bank_stamp[b] = never();
      refpb_stamp[b]   = never();
      rd_bank_bl32[b]  = 1'b0;
      wr_bank_bl32[b]  = 1'b0;
    end
    act_history.delete();
    prea_stamp      = never();
    ppd_stamp       = never();
    rd_stamp        = never();
    wr_stamp        = never();
    masked_stamp    = never();
    refpb_any_stamp = never();
    refab_stamp     = never();
    mrw_stamp       = never();
    mrr_stamp       = never();
    sre_stamp       = never();
    srx_stamp       = never();
    pde_stamp       = never();
    pdx_stamp       = never();
    switch_stamp    = never();
    change_stamp    = never();
    ack_stamp       = never();
    change_open     = 1'b0;
    rd_bl32         = 1'b0;
    wr_bl32         = 1'b0;
    ca_free_ck      = 0;
    sr_exited       = 1'b0;
    refab_since_srx = 1'b0;
    refpb_since_srx = '0;
    desc_value      = '0;
    fsp_op          = 1'b0;
    fsp_wr          = 1'b0;
    for (int s = 0; s < 2; s++) for (int a = 0; a < 256; a++) mr_set[s][a] = '0;
    reads.delete();
    write_phase.delete();
    drive_data.delete();
    dq_owner.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Backdoor and counters
  // ---------------------------------------------------------------------------
  function automatic int word_key(int bank, int row, int col);
    return (int'(bank) << 26) | (int'(row) << COL_W) | int'(col);
  endfunction

  // Backdoor access, words never written read as zero
  function automatic logic [15:0] peek_word(int bank, int row, int col);
    int key;
    key = word_key(bank, row, col);
    return memory.exists(key) ? memory[key] : 16'h0000;
  endfunction

  function automatic void poke_word(int bank, int row, int col, logic [15:0] value);
    memory[word_key(bank, row, col)] = value;
  endfunction

  function automatic logic [CODE_W-1:0] peek_dly(int index);
    return dly_code[index];
  endfunction

  function automatic logic [7:0] peek_mr(int set, int addr);
    return mr_set[set][addr];
  endfunction

  function automatic int command_count(lx_cmd_e cmd);
    return cmd_count[cmd];
  endfunction

  function automatic bit codes_match();
    if (running_point < 0) return 1'b0;
    for (int i = 0; i < NUM_DLY; i++) if (dly_code[i] !== DLY_CODE[running_point][i]) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Fault injection
  // ---------------------------------------------------------------------------
  int missing_pending = 0;
  int late_pending = 0;
  int late_cycles = RD_WINDOW + 2;
  int stray_pending = 0;

  // Data of the next read burst is never returned
  function automatic void inject_read_missing();
    missing_pending++;
  endfunction

  // Data of the next read burst is returned this many cycles late
  function automatic void inject_read_late(int cycles = RD_WINDOW + 2);
    late_pending++;
    late_cycles = cycles;
  endfunction

  // One valid phase is returned in the next cycle with no read pending
  function automatic void inject_read_stray();
    stray_pending++;
  endfunction

  // ---------------------------------------------------------------------------
  // Measurement window
  // ---------------------------------------------------------------------------
  bit  window_open = 1'b0;
  int  window_busy = 0;
  int  window_total = 0;
  int  act_first_ck;
  int  act_last_ck;
  real act_first_ps;
  real act_last_ps;
  int  act_seen = 0;

  function automatic void window_start();
    window_open  = 1'b1;
    window_busy  = 0;
    window_total = 0;
    act_seen     = 0;
  endfunction

  function automatic void window_stop();
    window_open = 1'b0;
  endfunction

  // Data-bus CK with a read or write phase at the pins
  function automatic int busy_ck();
    return window_busy;
  endfunction

  function automatic int window_ck();
    return window_total;
  endfunction

  function automatic real utilization();
    return (window_total == 0) ? 0.0 : real'(window_busy) / real'(window_total);
  endfunction

  function automatic int act_count();
    return act_seen;
  endfunction

  function automatic real mean_act_gap_ck();
    return (act_seen < 2) ? 0.0 : real'(act_last_ck - act_first_ck) / real'(act_seen - 1);
  endfunction

  function automatic real mean_act_gap_ns();
    return (act_seen < 2) ? 0.0 : (act_last_ps - act_first_ps) / 1000.0 / real'(act_seen - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Command trace
  // ---------------------------------------------------------------------------
  bit      trace_on = 1'b0;
  trace_t  trace           [$];
  settle_t settle_log      [$];
  stamp_t  last_cmd_stamp;

  function automatic void trace_enable(bit enable);
    trace_on = enable;
  endfunction

  function automatic void trace_clear();
    trace.delete();
    settle_log.delete();
  endfunction

  function automatic int settle_size();
    return settle_log.size();
  endfunction

  // Records the part of a settling wait that the rule requires
  function automatic void log_settle(real from_ps, real until_ps, real limit_ps);
    settle_t entry;
    if (!trace_on) return;
    entry.from_ps = from_ps;
    entry.to_ps   = (until_ps < from_ps + limit_ps) ? until_ps : from_ps + limit_ps;
    settle_log.push_back(entry);
  endfunction

  function automatic int trace_size();
    return trace.size();
  endfunction

  function automatic trace_t trace_entry(int index);
    return trace[index];
  endfunction

  // Sum of the table's minimum gaps between consecutive traced commands that
  // both start inside the window. A gap is the earliest legal start of a
  // command after the one before it, from every rule and the CA time.
  function automatic real mandated_gap_ns(real start_ns, real stop_ns);
    real total;
    total = 0.0;
    for (int i = 1; i < trace.size(); i++) begin
      if (trace[i-1].ps < start_ns * 1000.0 || trace[i].ps > stop_ns * 1000.0) continue;
      total += trace[i].need_ns;
    end
    return total;
  endfunction

  function automatic void trace_print(real start_ns = 0.0, real stop_ns = 1.0e18);
    foreach (trace[i]) begin
      if (trace[i].ps < start_ns * 1000.0 || trace[i].ps > stop_ns * 1000.0) continue;
      $display("%s trace %12.3f ns CK %0d %-5s bank %0d addr 0x%04h mr %0d/0x%02h need %0.3f ns",
               NAME, trace[i].ps / 1000.0, trace[i].ck, cmd_name(trace[i].cmd), trace[i].bank,
               trace[i].addr, trace[i].mr_addr, trace[i].mr_data, trace[i].need_ns);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rule checks
  // ---------------------------------------------------------------------------
  lx_cmd_e cur_cmd;
  int      cur_bank;
  int      cur_ck;
  real     cur_ps;
  int      earliest_ck;

  function automatic string cur_label();
    case (cur_cmd)
      CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB:
      return $sformatf("%s bank %0d at CK %0d", cmd_name(cur_cmd), cur_bank, cur_ck);
      default: return $sformatf("%s at CK %0d", cmd_name(cur_cmd), cur_ck);
    endcase
  endfunction

  // A gap across a clock change is accepted when it holds either in CK or in
  // time at the new tCK, because CK of two different clocks are counted.
  function automatic void need(string rule, string source, stamp_t from, int gap);
    int    seen;
    string message;
    if (from.ck < 0) return;
    if (from.ck + gap > earliest_ck) earliest_ck = from.ck + gap;
    seen = cur_ck - from.ck;
    if (seen >= gap) return;
    if (from.ck < clock_change_ck && cur_ps - from.ps >= gap * tck_ps - 1.0) return;
    message = $sformatf("%s after %s needs %0d CK, seen %0d", rule, source, gap, seen);
    report($sformatf("%s: %s", cur_label(), message));
  endfunction

  function automatic void need_state(bit ok, string rule);
    if (!ok) report($sformatf("%s: %s", cur_label(), rule));
  endfunction

  // PRE of any bank and REFPB of any bank hold every all-bank command
  function automatic void check_all_bank();
    for (int b = 0; b < NUM_BANKS; b++) begin
      need("tRPpb", $sformatf("PRE bank %0d", b), pre_stamp[b], need_ck[TIX_RP_PB]);
      need("tRFCpb", $sformatf("REFPB bank %0d", b), refpb_stamp[b], need_ck[TIX_RFC_PB]);
    end
  endfunction

  function automatic bit all_closed();
    for (int b = 0; b < NUM_BANKS; b++) if (bank_open[b]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int half_burst(bit bl32);
    return bl32 ? 16 : 8;
  endfunction

  // Rules whose source is any command
  function automatic void check_common();
    need("tRFCab", "REFAB", refab_stamp, need_ck[TIX_RFC_AB]);
    need("tMRW", "MRW", mrw_stamp, need_ck[TIX_MRW]);
    need("tMRR", "MRR", mrr_stamp, need_ck[TIX_MRR]);
    need("tXP", "PDX", pdx_stamp, need_ck[TIX_XP]);
    need("tFC", "set-point switch", switch_stamp, need_ck[TIX_FC]);
    if (cur_cmd != CMD_PDE) need("tXSR", "SRX", srx_stamp, need_ck[TIX_XSR]);
  endfunction

  function automatic void check_power();
    case (power_state)
      PWR_ACTIVE:
      need_state(cur_cmd != CMD_PDX && cur_cmd != CMD_SRX, "not in power-down or self-refresh");
      PWR_PD: need_state(cur_cmd == CMD_PDX, "only PDX is legal in power-down");
      PWR_SR:
      need_state(cur_cmd == CMD_PDE || cur_cmd == CMD_SRX,
                 "only PDE and SRX are legal in self-refresh");
      default: need_state(cur_cmd == CMD_PDX, "only PDX is legal in self-refresh power-down");
    endcase
  endfunction

  function automatic void check_column(int addr, bit bl32, bit masked);
    int rl;
    int wl;
    int gap;
    rl = need_ck[TIX_RL];
    wl = need_ck[TIX_WL];
    need_state(bank_open[cur_bank], "bank is closed");
    need_state(addr < (1 << COL_W), $sformatf("column 0x%04h out of range", addr));
    need_state((addr & (bl32 ? 31 : 15)) == 0, $sformatf(
               "column 0x%04h not aligned to BL%0d", addr, bl32 ? 32 : 16));
    need("tRCD", "ACT", act_stamp[cur_bank], need_ck[TIX_RCD]);
    need("tRFCpb", "REFPB", refpb_stamp[cur_bank], need_ck[TIX_RFC_PB]);
    need("tCCD", "RD", rd_stamp, need_ck[TIX_CCD] * (rd_bl32 ? 2 : 1));
    if (cur_cmd == CMD_RD) begin
      need("WL + BL/2 + tWTR", "WR", wr_stamp, wl + half_burst(wr_bl32) + need_ck[TIX_WTR]);
    end else begin
      need_state(!(masked && bl32), "masked write must be BL16");
      gap = rl + half_burst(rd_bl32) + need_ck[TIX_RTW] - wl;
      need("RL + BL/2 + tRTW - WL", "RD", rd_stamp, gap);
      need("tCCD", "WR", wr_stamp, need_ck[TIX_CCD] * (wr_bl32 ? 2 : 1));
      if (masked) need("tCCDMW", "masked WR", masked_stamp, need_ck[TIX_CCDMW]);
    end
  endfunction

  // Rules closing bank b, shared by PRE and PREA
  function automatic void check_close(int b);
    string suffix;
    int    read_gap;
    int    write_gap;
    suffix    = $sformatf(" bank %0d", b);
    read_gap  = half_burst(rd_bank_bl32[b]) + need_ck[TIX_RTP] - 8;
    write_gap = need_ck[TIX_WL] + half_burst(wr_bank_bl32[b]) + need_ck[TIX_WR];
    need("tRAS", {"ACT", suffix}, act_stamp[b], need_ck[TIX_RAS]);
    need("BL/2 + tRTP - 8", {"RD", suffix}, rd_bank_stamp[b], read_gap);
    need("WL + BL/2 + tWR", {"WR", suffix}, wr_bank_stamp[b], write_gap);
  endfunction

  // ---------------------------------------------------------------------------
  // Clock change
  // ---------------------------------------------------------------------------
  // The change instant is the first edge with the new period, which started
  // the cycle that has just closed. CKE must have been low for tCKELCK of the
  // old clock by then, and the acknowledge must not have been sampled before
  // that cycle. A DRAM in reset is not checked.
  function automatic void check_clock_change();
    int gap;
    clock_changed = 1'b0;
    change_stamp  = '{ck: cycle * NUM_PHASES, ps: cycle_start_ps};
    change_open   = 1'b0;
    if (!powered || in_reset) return;
    change_open = 1'b1;
    if (ack_high && ack_stamp.ck >= 0 && ack_stamp.ck < change_stamp.ck)
      report($sformatf(
             "clock change at CK %0d after its acknowledge, sampled from CK %0d",
             change_stamp.ck,
             ack_stamp.ck
             ));
    if (power_state != PWR_PD && power_state != PWR_SRPD) begin
      report($sformatf("clock change at CK %0d with CKE high", change_stamp.ck));
      return;
    end
    if (pde_stamp.ck < 0) return;
    gap = change_stamp.ck - pde_stamp.ck;
    if (gap < old_ckelck)
      report($sformatf(
             "clock change at CK %0d: tCKELCK after PDE needs %0d CK, seen %0d",
             change_stamp.ck,
             old_ckelck,
             gap
             ));
    log_settle(pde_stamp.ps, change_stamp.ps, old_ckelck * old_tck_ps);
  endfunction

  // A PDX needs tCKCKEH of the new clock from the start of the first cycle
  // in which the clock acknowledge is sampled high. The clock change itself
  // is the origin only if it came later, which is reported above.
  function automatic void check_clock_settled();
    int     seen;
    stamp_t origin;
    origin = (ack_stamp.ck > change_stamp.ck) ? ack_stamp : change_stamp;
    if (origin.ck < 0) return;
    seen = cur_ck - origin.ck;
    if (seen < need_ckckeh)
      report($sformatf(
             "%s: tCKCKEH after the clock acknowledge at CK %0d needs %0d CK, seen %0d",
             cur_label(),
             origin.ck,
             need_ckckeh,
             seen
             ));
    if (change_open) log_settle(origin.ps, cur_ps, need_ckckeh * tck_ps);
    change_open = 1'b0;
  endfunction

  function automatic void sample_clock_ack();
    if (clock_ack !== 1'b1) begin
      ack_high = 1'b0;
      return;
    end
    if (!ack_high && powered && !in_reset)
      ack_stamp = '{ck: cycle * NUM_PHASES, ps: cycle_start_ps};
    ack_high = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data bus
  // ---------------------------------------------------------------------------
  function automatic void claim_dq(int first_ck, int count, int owner);
    for (int ck = first_ck; ck < first_ck + count; ck++) begin
      if (dq_owner.exists(ck) && dq_owner[ck] != owner) begin
        report($sformatf(
               "%s: data bus driven by a read and a write at once at CK %0d", cur_label(), ck));
        return;
      end
      dq_owner[ck] = owner;
    end
  endfunction

  function automatic void schedule_read(int p, bit bl32, bit mrr, logic [7:0] mr_value);
    read_t entry;
    int    data_cycle;
    int    rl;
    rl                = need_ck[TIX_RL];
    data_cycle        = cycle + (p + rl) / NUM_PHASES;
    entry.snap_cycle  = data_cycle + 1;
    entry.first_phase = (data_cycle + need_ck[TIX_PHY_RL]) * NUM_PHASES + (p + rl) % NUM_PHASES;
    entry.phases      = half_burst(bl32);
    entry.bank        = cur_bank;
    entry.row         = open_row[cur_bank];
    entry.col         = mrr ? 0 : int'(phy_cmd_addr[p]);
    entry.mrr         = mrr;
    entry.mr_value    = mr_value;
    reads.push_back(entry);
    claim_dq(cur_ck + rl, half_burst(bl32), DQ_READ);
  endfunction

  function automatic void schedule_write(int p, bit bl32, bit masked);
    int           phase_index;
    write_phase_t entry;
    int           wl;
    wl          = need_ck[TIX_WL];
    phase_index = (cycle + PHY_CMD_LEAD) * NUM_PHASES + p + wl;
    for (int k = 0; k < half_burst(bl32); k++) begin
      entry.bank   = cur_bank;
      entry.row    = open_row[cur_bank];
      entry.col    = int'(phy_cmd_addr[p]) + 2 * k;
      entry.masked = masked;
      if (write_phase.exists(phase_index + k))
        report($sformatf("%s: write data phase %0d already taken", cur_label(), phase_index + k));
      write_phase[phase_index+k] = entry;
    end
    claim_dq(cur_ck + wl, half_burst(bl32), DQ_WRITE);
  endfunction

  // ---------------------------------------------------------------------------
  // Mode registers
  // ---------------------------------------------------------------------------
  function automatic int point_holding(logic [7:0] addr, logic [7:0] value);
    for (int q = 0; q < NUM_POINTS; q++) begin
      for (int i = 0; i < PRE_COUNT; i++)
      if (PRE_ADDR[i] == addr && PRE_VALUE[q][i] == value) return q;
      for (int i = 0; i < SW_COUNT; i++)
      if (SW_ADDR[i] == addr && SW_VALUE[q][i] == value) return q;
    end
    return -1;
  endfunction

  function automatic void check_set_point();
    logic [7:0] held;
    int         holder;
    if (!mr_check) return;
    if (running_point < 0) begin
      report($sformatf(
             "%s: clock period %0.0f ps matches no operating point", cur_label(), tck_ps * 4.0));
      return;
    end
    for (int i = 0; i < PRE_COUNT + SW_COUNT; i++) begin
      logic [7:0] addr;
      logic [7:0] value;
      addr  = (i < PRE_COUNT) ? PRE_ADDR[i] : SW_ADDR[i-PRE_COUNT];
      value = (i < PRE_COUNT) ? PRE_VALUE[running_point][i] : SW_VALUE[running_point][i-PRE_COUNT];
      held  = mr_set[fsp_op][addr];
      if (held !== value) begin
        holder = point_holding(addr, held);
        report($sformatf(
               "%s: set point %0d holds MR%0d = 0x%02h (point %0d), clock runs point %0d",
               cur_label(),
               fsp_op,
               addr,
               held,
               holder,
               running_point
               ));
        return;
      end
    end
  endfunction

  function automatic void write_mode_register(logic [7:0] addr, logic [7:0] value);
    logic op_next;
    if (addr == sp_addr) begin
      desc_value = value;
      op_next    = value[sp_op_bit];
      fsp_wr     = value[sp_wr_bit];
      if (op_next != fsp_op) switch_stamp = '{ck: cur_ck, ps: cur_ps};
      fsp_op = op_next;
    end else begin
      mr_set[fsp_wr][addr] = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Refresh debt
  // ---------------------------------------------------------------------------
  bit refresh_on = 1'b0;
  int refresh_timer = 0;
  bit debt_high = 1'b0;
  bit debt_low = 1'b0;

  // Called when INIT_DONE is seen, with the debt starting at zero
  function automatic void start_refresh();
    refresh_on    = 1'b1;
    refresh_debt  = 0;
    refresh_timer = 0;
  endfunction

  function automatic void stop_refresh();
    refresh_on = 1'b0;
  endfunction

  function automatic int refresh_interval();
    int shift;
    int interval;
    case (ref_rate)
      RATE_QUARTER: shift = 1;
      RATE_HALF:    shift = 2;
      RATE_ONE:     shift = 3;
      RATE_TWO:     shift = 4;
      default:      shift = 5;
    endcase
    interval = tim_reg(point, TIX_REFI) >> shift;
    return (interval < 1) ? 1 : interval;
  endfunction

  function automatic void check_debt();
    if (refresh_debt > ref_postpone + ref_slack) begin
      if (!debt_high)
        report($sformatf(
               "refresh debt %0d units exceeds the postpone limit %0d", refresh_debt, ref_postpone
               ));
      debt_high = 1'b1;
    end else begin
      debt_high = 1'b0;
    end
    if (refresh_debt < -ref_pullin - ref_slack) begin
      if (!debt_low)
        report($sformatf(
               "refresh debt %0d units is below the pull-in limit -%0d", refresh_debt, ref_pullin));
      debt_low = 1'b1;
    end else begin
      debt_low = 1'b0;
    end
  endfunction

  // Extremes of the debt since the last call, for the limit tests
  int debt_max = 0;
  int debt_min = 0;

  function automatic void clear_debt_extremes();
    debt_max = refresh_debt;
    debt_min = refresh_debt;
  endfunction

  function automatic void note_debt();
    if (refresh_debt > debt_max) debt_max = refresh_debt;
    if (refresh_debt < debt_min) debt_min = refresh_debt;
  endfunction

  // Banks refreshed since the SRX of srx_stamp, kept apart from the command
  // checks because those flags are already set when the refresh is paid
  int                   credit_srx_ck = 0;
  logic [NUM_BANKS-1:0] credit_banks = '0;

  // A refresh pays its cost but earns no credit below the pull-in limit.
  // One that would have taken the debt past the limit and its slack is
  // reported, unless the SRX-to-SRE rule needs it.
  function automatic void pay_refresh(int paid);
    bit rule_needs;
    if (!refresh_on) return;

    // Refresh owed since the last SRX
    if (srx_stamp.ck != credit_srx_ck) begin
      credit_srx_ck = srx_stamp.ck;
      credit_banks  = '0;
    end
    rule_needs = sr_exited && credit_banks != '1 &&
        (paid == NUM_BANKS || !credit_banks[cur_bank]);
    if (paid == NUM_BANKS) credit_banks = '1;
    else credit_banks[cur_bank] = 1'b1;

    // Debt with the pull-in floor
    if (refresh_debt - paid < -ref_pullin - ref_slack && !rule_needs)
      report($sformatf(
             "refresh at debt %0d pulled in past the limit -%0d", refresh_debt, ref_pullin));
    refresh_debt = debt_after_refresh(refresh_debt, paid, ref_pullin);
    note_debt();
    check_debt();
  endfunction

  function automatic void tick_refresh();
    if (!refresh_on || power_state == PWR_SR || power_state == PWR_SRPD) return;
    refresh_timer++;
    if (refresh_timer >= refresh_interval()) begin
      refresh_timer = 0;
      refresh_debt++;
      note_debt();
      check_debt();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Power-state residency
  // ---------------------------------------------------------------------------
  longint power_time[4];
  int     power_enter[4];

  function automatic void clear_power_counts();
    for (int s = 0; s < 4; s++) begin
      power_time[s]  = 0;
      power_enter[s] = 0;
    end
  endfunction

  // Cycles spent in a state and entries into it since the last clear
  function automatic longint power_cycles(lx_pwr_e state);
    return power_time[int'(state)];
  endfunction

  function automatic int power_entries(lx_pwr_e state);
    return power_enter[int'(state)];
  endfunction

  function automatic void enter_power(lx_pwr_e state);
    if (state != power_state) power_enter[int'(state)]++;
    power_state = state;
  endfunction

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  function automatic void do_command(int p);
    lx_cmd_e cmd;
    int      addr;
    bit      bl32;
    bit      masked;
    trace_t  entry;

    cmd         = lx_cmd_e'(phy_cmd[p]);
    cur_cmd     = cmd;
    cur_bank    = int'(phy_cmd_bank[p]);
    cur_ck      = cycle * NUM_PHASES + p;
    cur_ps      = cycle_start_ps + p * tck_ps;
    earliest_ck = 0;
    addr        = int'(phy_cmd_addr[p]);
    bl32        = phy_cmd_bl32[p];
    masked      = (cmd == CMD_WR) && phy_cmd_masked[p];
    if (int'(cmd) > int'(CMD_PDX)) begin
      report($sformatf("unknown command code %0d at CK %0d", int'(cmd), cur_ck));
      return;
    end
    cmd_count[cmd]++;
    if (verbose) $display("%0t %s: %s addr 0x%04h", $realtime, NAME, cur_label(), addr);

    // Reset pin
    if (in_reset) begin
      report($sformatf("%s: command while the reset pin is asserted", cur_label()));
      return;
    end
    if (first_after_reset)
      need_state(cmd == CMD_PDX, "first command after reset release is not PDX");
    first_after_reset = 1'b0;

    // CA bus
    if (cur_ck < ca_free_ck)
      report($sformatf("%s: CA bus busy until CK %0d", cur_label(), ca_free_ck));
    if (last_cmd_stamp.ck >= 0 && earliest_ck < ca_free_ck) earliest_ck = ca_free_ck;
    ca_free_ck = cur_ck + int'(cmd_ca_len(cmd));

    check_power();
    check_common();

    // Command rules and effects
    case (cmd)
      CMD_ACT: begin
        need_state(!bank_open[cur_bank], "bank is already open");
        need_state(addr < (1 << ROW_W), $sformatf("row 0x%04h out of range", addr));
        need("tRPpb", "PRE", pre_stamp[cur_bank], need_ck[TIX_RP_PB]);
        need("tRPab", "PREA", prea_stamp, need_ck[TIX_RP_AB]);
        need("tRFCpb", "REFPB", refpb_stamp[cur_bank], need_ck[TIX_RFC_PB]);
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (b == cur_bank) continue;
          need("tRRD", $sformatf("ACT bank %0d", b), act_stamp[b], need_ck[TIX_RRD]);
          need("tRRD", $sformatf("REFPB bank %0d", b), refpb_stamp[b], need_ck[TIX_RRD]);
        end
        if (act_history.size() == 4)
          need("tFAW", "fourth ACT before", act_history[0], need_ck[TIX_FAW]);
        check_set_point();
        bank_open[cur_bank] = 1'b1;
        open_row[cur_bank]  = addr;
        act_stamp[cur_bank] = '{ck: cur_ck, ps: cur_ps};
        act_history.push_back(act_stamp[cur_bank]);
        if (act_history.size() > 4) void'(act_history.pop_front());
        if (window_open) begin
          if (act_seen == 0) begin
            act_first_ck = cur_ck;
            act_first_ps = cur_ps;
          end
          act_last_ck = cur_ck;
          act_last_ps = cur_ps;
          act_seen++;
        end
      end

      CMD_RD: begin
        check_column(addr, bl32, 1'b0);
        check_set_point();
        if (bank_open[cur_bank]) schedule_read(p, bl32, 1'b0, 8'h00);
        rd_stamp                = '{ck: cur_ck, ps: cur_ps};
        rd_bl32                 = bl32;
        rd_bank_stamp[cur_bank] = rd_stamp;
        rd_bank_bl32[cur_bank]  = bl32;
      end

      CMD_WR: begin
        check_column(addr, bl32, masked);
        check_set_point();
        if (bank_open[cur_bank]) schedule_write(p, bl32 && !masked, masked);
        wr_stamp                = '{ck: cur_ck, ps: cur_ps};
        wr_bl32                 = bl32;
        wr_bank_stamp[cur_bank] = wr_stamp;
        wr_bank_bl32[cur_bank]  = bl32;
        if (masked) masked_stamp = wr_stamp;
      end

      CMD_PRE: begin
        need_state(bank_open[cur_bank], "bank is closed");
        need("tRFCpb", "REFPB", refpb_stamp[cur_bank], need_ck[TIX_RFC_PB]);
        need("tPPD", "PRE or PREA", ppd_stamp, need_ck[TIX_PPD]);
        check_close(cur_bank);
        bank_open[cur_bank] = 1'b0;
        pre_stamp[cur_bank] = '{ck: cur_ck, ps: cur_ps};
        ppd_stamp           = pre_stamp[cur_bank];
      end

      CMD_PREA: begin
        need("tPPD", "PRE or PREA", ppd_stamp, need_ck[TIX_PPD]);
        for (int b = 0; b < NUM_BANKS; b++)
        need("tRFCpb", $sformatf("REFPB bank %0d", b), refpb_stamp[b], need_ck[TIX_RFC_PB]);
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (bank_open[b]) check_close(b);
          bank_open[b] = 1'b0;
        end
        prea_stamp = '{ck: cur_ck, ps: cur_ps};
        ppd_stamp  = prea_stamp;
      end

      CMD_REFPB: begin
        need_state(!bank_open[cur_bank], "bank is open");
        need("tRPpb", "PRE", pre_stamp[cur_bank], need_ck[TIX_RP_PB]);
        need("tRPab", "PREA", prea_stamp, need_ck[TIX_RP_AB]);
        need("tRFCpb", "REFPB", refpb_stamp[cur_bank], need_ck[TIX_RFC_PB]);
        need("tPBR2PBR", "REFPB", refpb_any_stamp, need_ck[TIX_PBR2PBR]);
        for (int b = 0; b < NUM_BANKS; b++)
        if (b != cur_bank)
          need("tRRD", $sformatf("ACT bank %0d", b), act_stamp[b], need_ck[TIX_RRD]);
        refpb_stamp[cur_bank]     = '{ck: cur_ck, ps: cur_ps};
        refpb_any_stamp           = refpb_stamp[cur_bank];
        refpb_since_srx[cur_bank] = 1'b1;
        pay_refresh(1);
      end

      CMD_REFAB: begin
        need_state(all_closed(), "a bank is open");
        need("tRPab", "PREA", prea_stamp, need_ck[TIX_RP_AB]);
        check_all_bank();
        refab_stamp     = '{ck: cur_ck, ps: cur_ps};
        refab_since_srx = 1'b1;
        pay_refresh(NUM_BANKS);
      end

      CMD_MRW, CMD_MRR: begin
        need_state(all_closed(), "a bank is open");
        need("tRPab", "PREA", prea_stamp, need_ck[TIX_RP_AB]);
        check_all_bank();
        if (cmd == CMD_MRW) begin
          write_mode_register(phy_cmd_mr_addr[p], phy_cmd_mr_data[p]);
          mrw_stamp = '{ck: cur_ck, ps: cur_ps};
        end else begin
          schedule_read(
              p, 1'b0, 1'b1,
              (phy_cmd_mr_addr[p] == sp_addr) ? desc_value : mr_set[fsp_wr][phy_cmd_mr_addr[p]]);
          mrr_stamp = '{ck: cur_ck, ps: cur_ps};
        end
      end

      CMD_SRE: begin
        need_state(all_closed(), "a bank is open");
        need("tRPab", "PREA", prea_stamp, need_ck[TIX_RP_AB]);
        check_all_bank();
        need_state(!sr_exited || refab_since_srx || &refpb_since_srx,
                   "no refresh of every bank since the last SRX");
        if (power_state == PWR_ACTIVE) enter_power(PWR_SR);
        sre_stamp     = '{ck: cur_ck, ps: cur_ps};
        refresh_timer = 0;
      end

      CMD_SRX: begin
        need("tSR", "SRE", sre_stamp, need_ck[TIX_SR]);
        if (power_state == PWR_SR) enter_power(PWR_ACTIVE);
        srx_stamp       = '{ck: cur_ck, ps: cur_ps};
        sr_exited       = 1'b1;
        refab_since_srx = 1'b0;
        refpb_since_srx = '0;
        refresh_timer   = 0;
      end

      CMD_PDE: begin
        if (power_state == PWR_ACTIVE) enter_power(PWR_PD);
        else if (power_state == PWR_SR) enter_power(PWR_SRPD);
        pde_stamp = '{ck: cur_ck, ps: cur_ps};
      end

      CMD_PDX: begin
        need("tCKE", "PDE", pde_stamp, need_ck[TIX_CKE]);
        check_clock_settled();
        if (power_state == PWR_PD) enter_power(PWR_ACTIVE);
        else if (power_state == PWR_SRPD) enter_power(PWR_SR);
        pdx_stamp = '{ck: cur_ck, ps: cur_ps};
      end

      default: ;
    endcase

    // Trace
    if (trace_on) begin
      entry.ps      = cur_ps;
      entry.ck      = cur_ck;
      entry.cmd     = cmd;
      entry.bank    = cur_bank;
      entry.addr    = addr;
      entry.bl32    = bl32;
      entry.masked  = masked;
      entry.mr_addr = phy_cmd_mr_addr[p];
      entry.mr_data = phy_cmd_mr_data[p];
      entry.tck_ps  = tck_ps;
      entry.need_ns = 0.0;
      if (last_cmd_stamp.ck >= 0 && earliest_ck > last_cmd_stamp.ck)
        entry.need_ns = real'(earliest_ck - last_cmd_stamp.ck) * tck_ps / 1000.0;
      trace.push_back(entry);
    end
    last_cmd_stamp = '{ck: cur_ck, ps: cur_ps};
  endfunction

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  function automatic void take_write_data();
    int                  index;
    write_phase_t        entry;
    int                  key;
    logic         [15:0] word;
    for (int ph = 0; ph < NUM_PHASES; ph++) begin
      index = cycle * NUM_PHASES + ph;
      if (!write_phase.exists(index)) begin
        if (phy_wrdata_en[ph] !== 1'b0)
          report($sformatf("phy_wrdata_en set on cycle %0d phase %0d with no write due", cycle, ph
                 ));
        continue;
      end
      entry = write_phase[index];
      write_phase.delete(index);
      if (phy_wrdata_en[ph] !== 1'b1) begin
        report($sformatf(
               "phy_wrdata_en clear on cycle %0d phase %0d of a write to bank %0d column 0x%03h",
               cycle,
               ph,
               entry.bank,
               entry.col
               ));
        continue;
      end
      if (!entry.masked && phy_wrdata_mask[ph] != '0)
        report($sformatf(
               "mask 0x%01h on cycle %0d phase %0d of an unmasked write",
               phy_wrdata_mask[ph],
               cycle,
               ph
               ));
      for (int beat = 0; beat < 2; beat++) begin
        key  = word_key(entry.bank, entry.row, entry.col + beat);
        word = memory.exists(key) ? memory[key] : 16'h0000;
        for (int lane = 0; lane < 2; lane++) begin
          if (entry.masked && phy_wrdata_mask[ph][2*beat+lane]) continue;
          word[8*lane+:8] = phy_wrdata[ph][16*beat+8*lane+:8];
        end
        memory[key] = word;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  function automatic void place_phase(int index, logic [PHASE_DATA_W-1:0] data);
    while (drive_data.exists(index)) index++;
    drive_data[index] = data;
  endfunction

  // Data is taken after the writes that reach the array before it
  function automatic void snapshot_reads();
    read_t                    entry;
    logic  [PHASE_DATA_W-1:0] data;
    logic  [PHASE_DATA_W-1:0] flip;
    int                       shift;
    while (reads.size() > 0 && reads[0].snap_cycle <= cycle) begin
      entry = reads.pop_front();
      flip  = codes_match() ? '0 : '1;
      if (missing_pending > 0) begin
        missing_pending--;
        continue;
      end
      shift = 0;
      if (late_pending > 0) begin
        late_pending--;
        shift = int'(late_cycles) * NUM_PHASES;
      end
      for (int k = 0; k < entry.phases; k++) begin
        if (entry.mrr) data = (k == 0) ? {24'h0, entry.mr_value} : '0;
        else
          data = {
            peek_word(entry.bank, entry.row, entry.col + 2 * k + 1),
            peek_word(entry.bank, entry.row, entry.col + 2 * k)
          };
        place_phase(entry.first_phase + shift + k, data ^ flip);
      end
    end
  endfunction

  function automatic void drive_next_cycle();
    int index;
    bit idle;
    idle = (reads.size() == 0) && (drive_data.size() == 0) && (phy_rddata_valid == '0);
    for (int ph = 0; ph < NUM_PHASES; ph++) begin
      index = (cycle + 1) * NUM_PHASES + ph;
      if (drive_data.exists(index)) begin
        phy_rddata[ph]       <= drive_data[index];
        phy_rddata_valid[ph] <= 1'b1;
        drive_data.delete(index);
      end else begin
        phy_rddata[ph]       <= '0;
        phy_rddata_valid[ph] <= 1'b0;
      end
    end
    if (stray_pending > 0 && idle) begin
      stray_pending--;
      phy_rddata[0]       <= STRAY_DATA;
      phy_rddata_valid[0] <= 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  typedef enum int {
    DLY_IDLE,
    DLY_WAIT,
    DLY_ACK
  } dly_state_e;

  dly_state_e                 dly_state;
  logic                       dly_rst_prev;
  int                         dly_withdrawn;
  int                         dly_count;
  logic                       dly_we_held;
  logic       [DLY_IDX_W-1:0] dly_idx_held;
  logic       [   CODE_W-1:0] dly_wdata_held;

  function automatic void answer_dly();
    phy_dly_ack <= 1'b1;
    if (dly_we_held) begin
      dly_code[dly_idx_held] = dly_wdata_held;
      phy_dly_rdata <= '0;
    end else begin
      phy_dly_rdata <= dly_code[dly_idx_held];
    end
    dly_state = DLY_ACK;
  endfunction

  // The request is still high in the acknowledge cycle, so that sample is
  // skipped and the next request starts from the sample after it.
  //
  // The controller's reset may withdraw a request at any point. A drop seen
  // while rst_n is low, or at the sample after the one where it was low, is
  // abandoned without a report, and no request starts while rst_n is low.
  function automatic void step_dly();
    bit in_controller_reset;
    in_controller_reset = (rst_n !== 1'b1) || (dly_rst_prev !== 1'b1);
    dly_rst_prev        = rst_n;
    case (dly_state)
      DLY_IDLE: begin
        phy_dly_ack <= 1'b0;
        if (phy_dly_req === 1'b1 && rst_n === 1'b1) begin
          dly_we_held    = phy_dly_we;
          dly_idx_held   = phy_dly_idx;
          dly_wdata_held = phy_dly_wdata;
          dly_count      = $urandom_range(dly_delay_max, dly_delay_min) - 1;
          if (dly_count == 0) answer_dly();
          else dly_state = DLY_WAIT;
        end
      end
      DLY_WAIT: begin
        if (phy_dly_req !== 1'b1) begin
          if (in_controller_reset) begin
            dly_withdrawn++;
            $display("%0t %s: delay-code request withdrawn by reset", $realtime, NAME);
          end else begin
            report("phy_dly_req dropped before phy_dly_ack");
          end
          dly_state = DLY_IDLE;
        end else begin
          if (phy_dly_we !== dly_we_held || phy_dly_idx !== dly_idx_held ||
              (dly_we_held && phy_dly_wdata !== dly_wdata_held))
            report("delay-code request changed while waiting for phy_dly_ack");
          dly_count--;
          if (dly_count == 0) answer_dly();
        end
      end
      default: begin
        phy_dly_ack   <= 1'b0;
        phy_dly_rdata <= '0;
        dly_state = DLY_IDLE;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  initial begin
    phy_rddata        = '0;
    phy_rddata_valid  = '0;
    phy_dly_ack       = 1'b0;
    phy_dly_rdata     = '0;
    error_count       = 0;
    refresh_debt      = 0;
    running_point     = -1;
    power_state       = PWR_PD;
    cycle             = 0;
    last_edge_ps      = -1.0;
    cycle_start_ps    = 0.0;
    tck_ps            = 0.0;
    point             = 0;
    clock_known       = 1'b0;
    clock_change_ck   = 0;
    clock_changed     = 1'b0;
    old_tck_ps        = 0.0;
    old_ckelck        = 0;
    ack_high          = 1'b0;
    need_ckelck       = CKELCK_NCK[0];
    need_ckckeh       = CKCKEH_NCK[0];
    powered           = 1'b0;
    in_reset          = 1'b1;
    first_after_reset = 1'b0;
    dly_state         = DLY_IDLE;
    dly_rst_prev      = 1'b0;
    dly_withdrawn     = 0;
    last_cmd_stamp    = never();
    for (int i = 0; i < CODE_COUNT; i++) cmd_count[i] = 0;
    clear_power_counts();
    for (int i = 0; i < NUM_DLY; i++) dly_code[i] = '0;
    for (int i = 0; i < NUM_TIM_REGS; i++) need_ck[i] = TIM_NCK[i][0];
    timing_seen       = 0;
    clear_channel();
  end

  // Inputs are sampled at the rising edge that closes their cycle. Nothing is
  // checked until the reset pin has been seen low once, because Verilator
  // starts the design with random values.
  always @(posedge clk) begin
    real edge_ps;
    int  oldest;
    bit  was_powered;
    edge_ps = now_ps();
    measure_clock(edge_ps);
    cycle_start_ps = (last_edge_ps < 0.0) ? edge_ps : last_edge_ps;
    last_edge_ps   = edge_ps;

    // Reset pin
    was_powered    = powered;
    if (phy_dram_reset_n !== 1'b1) begin
      if (!in_reset || !powered) begin
        clear_channel();
        refresh_on  = 1'b0;
        power_state = PWR_PD;
      end
      powered  = 1'b1;
      in_reset = 1'b1;
    end else if (in_reset && powered) begin
      in_reset          = 1'b0;
      first_after_reset = 1'b1;
      power_state       = PWR_PD;
    end
    if (clock_changed) check_clock_change();
    sample_clock_ack();

    if (was_powered) begin
      for (int p = 0; p < NUM_PHASES; p++) if (phy_cmd[p] != 4'(CMD_NOP)) do_command(p);
      take_write_data();
      snapshot_reads();
      tick_refresh();
      if (!in_reset) power_time[int'(power_state)]++;
      step_dly();
      if (window_open) begin
        window_total += NUM_PHASES;
        window_busy += $countones(phy_wrdata_en) + $countones(phy_rddata_valid);
      end
      while (dq_owner.first(oldest) != 0 && oldest < cycle * NUM_PHASES) dq_owner.delete(oldest);
    end
    drive_next_cycle();
    cycle++;
  end

endmodule
