// =============================================================================
// lx_tests_power.svh : power-down, self-refresh and refresh limit tests
// =============================================================================

localparam int PWR_PD_IDLE = 40;
localparam int PWR_SR_IDLE = 1500;
localparam int PWR_PD_SLACK = 100;
localparam int PWR_SR_SLACK = 500;
localparam int PWR_WAKE_LIMIT = 64;
localparam int PWR_EARLY_SLACK = 8;

// ---------------------------------------------------------------------------
// Power-state log at the PHY pins
// ---------------------------------------------------------------------------
typedef struct {
  longint  cycle;
  lx_pwr_e state;
} power_step_t;

power_step_t power_steps[NUM_INST][$];
lx_pwr_e     power_prev [NUM_INST] = '{PWR_PD, PWR_PD};
longint      data_cycle [NUM_INST] = '{0, 0};

always @(posedge clk) begin
  if (env_ready && rst_n === 1'b1) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (phy_wrdata_en[inst] != '0 || phy_rddata_valid[inst] != '0) data_cycle[inst] = cycle;
      if (chan_power[inst] != power_prev[inst])
        power_steps[inst].push_back('{cycle: cycle, state: chan_power[inst]});
      power_prev[inst] = chan_power[inst];
    end
  end
end

// First step into a state after a cycle, -1 when there is none
function automatic longint first_step(int inst, lx_pwr_e state, longint after);
  foreach (power_steps[inst][i])
  if (power_steps[inst][i].cycle > after && power_steps[inst][i].state == state)
    return power_steps[inst][i].cycle;
  return -1;
endfunction

// Entries into idle states from active, in a window of cycles
function automatic int idle_entries(int inst, lx_pwr_e state, longint from, longint to);
  int count = 0;
  for (int i = 1; i < power_steps[inst].size(); i++) begin
    if (power_steps[inst][i].cycle <= from || power_steps[inst][i].cycle > to) continue;
    if (power_steps[inst][i].state == state && power_steps[inst][i-1].state == PWR_ACTIVE) count++;
  end
  return count;
endfunction

function automatic int wakes(int inst, longint from, longint to);
  int count = 0;
  foreach (power_steps[inst][i])
  if (power_steps[inst][i].cycle > from && power_steps[inst][i].cycle <= to &&
          power_steps[inst][i].state == PWR_ACTIVE)
    count++;
  return count;
endfunction

function automatic bit asleep(lx_pwr_e state);
  return state != PWR_ACTIVE;
endfunction

// ---------------------------------------------------------------------------
// Channel model access
// ---------------------------------------------------------------------------
function automatic void chan_clear_extremes(int inst);
  if (inst == LEADER) g_inst[0].u_chan.clear_debt_extremes();
  else g_inst[1].u_chan.clear_debt_extremes();
endfunction

function automatic int chan_debt_max(int inst);
  return (inst == LEADER) ? g_inst[0].u_chan.debt_max : g_inst[1].u_chan.debt_max;
endfunction

function automatic int chan_debt_min(int inst);
  return (inst == LEADER) ? g_inst[0].u_chan.debt_min : g_inst[1].u_chan.debt_min;
endfunction

function automatic longint chan_power_cycles(int inst, lx_pwr_e state);
  return (inst == LEADER) ? g_inst[0].u_chan.power_cycles(state) :
      g_inst[1].u_chan.power_cycles(state);
endfunction

function automatic int chan_power_entries(int inst, lx_pwr_e state);
  return (inst == LEADER) ? g_inst[0].u_chan.power_entries(state) :
      g_inst[1].u_chan.power_entries(state);
endfunction

function automatic int refresh_interval_clk(int rate);
  return tim_reg(0, TIX_REFI) >> (rate >= int'(RATE_FOUR) ? 5 : rate + 1);
endfunction

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------
task automatic wait_power(int inst, lx_pwr_e state, int limit, string what);
  longint begin_cycle = cycle;
  while (chan_power[inst] != state) begin
    if (cycle - begin_cycle > limit) begin
      lx_error($sformatf(
               "i%0d %s: channel in power state %s after %0d cycles, %s expected",
               inst,
               what,
               chan_power[inst].name(),
               limit,
               state.name()
               ));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic set_power_regs(int inst, int pd_idle, bit sr_enable, int sr_idle);
  reg_write(inst, REG_PDCTL, 32'(pd_idle));
  reg_write(inst, REG_SRCTL, {sr_enable, 7'h0, 24'(sr_idle)});
endtask

// STATE.POWER against every state the channel held at the pins during the read.
// The channel model takes a command at the edge that closes its cycle, so its
// state is read between edges to avoid a race with the sampling edge.
task automatic check_state_power(int inst, string what);
  bit      [31:0] state;
  bit      [ 3:0] held;
  int             log_from;
  lx_pwr_e        seen;
  string          names;
  @(negedge clk);
  held     = 4'b0001 << chan_power[inst];
  log_from = power_steps[inst].size();
  reg_read(inst, REG_STATE, state);
  @(negedge clk);
  held |= 4'b0001 << chan_power[inst];
  for (int i = log_from; i < power_steps[inst].size(); i++)
    held |= 4'b0001 << power_steps[inst][i].state;
  if (held[state[7:6]]) return;

  names = "";
  for (int s = 0; s < 4; s++) begin
    seen = lx_pwr_e'(s);
    if (held[s]) names = {names, " ", seen.name()};
  end
  lx_error($sformatf("i%0d %s: STATE.POWER %0d, channel in%s", inst, what, state[7:6], names));
endtask

// One 64-byte burst presented without waiting for it
function automatic lx_axi_txn block_burst(int inst, int port, bit write,
                                          bit [AXI_ADDR_W-1:0] addr);
  lx_traffic gen = new();
  lx_axi_txn txn = new();
  txn.write             = write;
  txn.id                = AXI_ID_W'($urandom_range(AXI_IDS - 1));
  txn.addr              = addr;
  txn.size              = 3'd4;
  txn.len               = 8'd3;
  txn.burst             = AXI_INCR;
  gen.random_strobe_pct = 0;
  if (write) gen.fill(txn);
  masters[inst][port].push(txn);
  return txn;
endfunction

// An address wakes the channel within the wake limit
task automatic wake_by_axi(int inst, bit write, string what);
  lx_pwr_e   state_before;
  longint    push_cycle;
  longint    woke;
  lx_axi_txn txn;
  state_before = chan_power[inst];
  if (!asleep(state_before)) lx_error($sformatf("i%0d %s: channel not asleep", inst, what));
  push_cycle = cycle;
  txn = block_burst(inst, $urandom_range(NUM_PORTS - 1), write,
                    AXI_ADDR_W'($urandom_range(4095)) << 6);
  wait_idle(1 << inst, 20000);
  woke = first_step(inst, PWR_ACTIVE, push_cycle);
  if (woke < 0) lx_error($sformatf("i%0d %s: channel never woke", inst, what));
  else if (woke - push_cycle > PWR_WAKE_LIMIT)
    lx_error($sformatf(
             "i%0d %s: woke %0d cycles after the address, limit %0d",
             inst,
             what,
             woke - push_cycle,
             PWR_WAKE_LIMIT
             ));
  $display("i%0d %s: woke from %s %0d cycles after the address", inst, what, state_before.name(),
           woke - push_cycle);
  lx_cover($sformatf("wake_%s_from_%s", write ? "aw" : "ar", state_before == PWR_PD ? "pd" : "sr"));
endtask

// ---------------------------------------------------------------------------
// power_bursty: traffic bursts with idle gaps of three lengths
// ---------------------------------------------------------------------------
typedef enum int {
  GAP_SHORT,
  GAP_PD,
  GAP_SR
} gap_e;

int gap_wake_worst[NUM_INST][2];

// Entry times against the idleness before the gap. Idleness starts no earlier
// than the last data phase at the pins, less the eight cycles from a WR to the
// end of its data in case a write counts only up to its command. It starts no
// later than the later of that phase and the last AXI response.
task automatic check_gap(int inst, gap_e kind, longint idle_from, int round);
  longint first_data = data_cycle[inst];
  longint latest = (idle_from > first_data) ? idle_from : first_data;
  longint pde = first_step(inst, PWR_PD, first_data);
  longint sre = first_step(inst, PWR_SR, first_data);
  string  what = $sformatf("gap %0d", round);
  if (pde >= 0 && pde - first_data < PWR_PD_IDLE - PWR_EARLY_SLACK)
    lx_error($sformatf(
             "i%0d %s: PDE %0d cycles after the last data, PD_IDLE %0d",
             inst,
             what,
             pde - first_data,
             PWR_PD_IDLE
             ));
  if (sre >= 0 && sre - first_data < PWR_SR_IDLE - PWR_EARLY_SLACK)
    lx_error($sformatf(
             "i%0d %s: SRE %0d cycles after the last data, SR_IDLE %0d",
             inst,
             what,
             sre - first_data,
             PWR_SR_IDLE
             ));
  if (kind != GAP_SHORT && (pde < 0 || pde > latest + PWR_PD_IDLE + PWR_PD_SLACK))
    lx_error($sformatf(
             "i%0d %s: no PDE within %0d cycles of idleness",
             inst,
             what,
             PWR_PD_IDLE + PWR_PD_SLACK
             ));
  if (kind == GAP_SR && (sre < 0 || sre > latest + PWR_SR_IDLE + PWR_SR_SLACK))
    lx_error($sformatf(
             "i%0d %s: no SRE within %0d cycles of idleness",
             inst,
             what,
             PWR_SR_IDLE + PWR_SR_SLACK
             ));
  if (kind == GAP_PD && !asleep(chan_power[inst]) && wakes(inst, pde, cycle) == 0)
    lx_error($sformatf("i%0d %s: channel active at the end of the gap", inst, what));
  if (kind == GAP_SR && chan_power[inst] != PWR_SR && chan_power[inst] != PWR_SRPD)
    lx_error($sformatf(
             "i%0d %s: channel in %s at the end of a long gap", inst, what, chan_power[inst].name()
             ));
endtask

task automatic bursty_instance(int inst, lx_traffic gen, int count, output longint idle_from);
  run_ports(inst, gen, count, 8);
  wait_idle(1 << inst);
  idle_from = cycle;
endtask

// Posted writes still drain to the pins after their B, and read data leaves
// the pins before its R beats, so the gap runs from the later of the last AXI
// response and the last data phase at the pins. The end moves with every data
// phase seen during the gap.
function automatic longint gap_end(longint idle_from[NUM_INST], int gap);
  longint latest = 0;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (idle_from[inst] > latest) latest = idle_from[inst];
    if (data_cycle[inst] > latest) latest = data_cycle[inst];
  end
  return latest + gap;
endfunction

task automatic test_power_bursty();
  lx_traffic gen = new();
  gap_e      kind;
  longint    idle_from[NUM_INST];
  longint    push_cycle;
  longint    woke;
  bit        slept      [NUM_INST];
  int        count;
  int        gap;
  int        rounds;
  int        gaps[3] = '{0, 0, 0};
  for (int inst = 0; inst < NUM_INST; inst++) begin
    fws[inst].pd_idle   = PWR_PD_IDLE;
    fws[inst].sr_enable = 1'b1;
    fws[inst].sr_idle   = PWR_SR_IDLE;
    gap_wake_worst[inst] = '{0, 0};
  end
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b11);
  set_backpressure(LEADER, 85, 10);
  set_backpressure(FOLLOWER, 85, 10);
  gen.row_count   = 8;
  gen.block_count = 8;
  gen.beyond_pct  = 0;
  rounds          = burst_count(30);

  for (int round = 0; round < rounds; round++) begin
    count      = $urandom_range(4, 30);
    push_cycle = cycle;
    for (int inst = 0; inst < NUM_INST; inst++) slept[inst] = asleep(chan_power[inst]);
    fork
      bursty_instance(LEADER, gen, count, idle_from[LEADER]);
      bursty_instance(FOLLOWER, gen, count, idle_from[FOLLOWER]);
    join

    // The bursts woke a sleeping channel
    for (int inst = 0; inst < NUM_INST; inst++) begin
      woke = first_step(inst, PWR_ACTIVE, push_cycle - 1);
      if (round > 0 && slept[inst] && kind != GAP_SHORT && woke >= 0 &&
          woke - push_cycle > gap_wake_worst[inst][kind == GAP_SR])
        gap_wake_worst[inst][kind == GAP_SR] = int'(woke - push_cycle);
    end

    kind = gap_e'($urandom_range(2));
    case (kind)
      GAP_SHORT: gap = $urandom_range(5, 30);
      GAP_PD:
      gap = $urandom_range(PWR_PD_IDLE + PWR_PD_SLACK + 50, PWR_SR_IDLE - PWR_PD_SLACK - 300);
      default: gap = $urandom_range(PWR_SR_IDLE + PWR_SR_SLACK + 100, PWR_SR_IDLE + 3000);
    endcase
    gaps[kind]++;
    while (cycle < gap_end(idle_from, gap)) @(posedge clk);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      check_gap(inst, kind, idle_from[inst], round);
      check_state_power(inst, $sformatf("gap %0d", round));
    end
  end

  // Figures
  for (int inst = 0; inst < NUM_INST; inst++) begin
    $display(
        "power_bursty i%0d: %0d short, %0d power-down and %0d self-refresh gaps, %0d PDE from active, %0d SRE",
        inst, gaps[GAP_SHORT], gaps[GAP_PD], gaps[GAP_SR], chan_power_entries(inst, PWR_PD),
        chan_power_entries(inst, PWR_SR));
    $display("power_bursty i%0d: cycles active %0d, power-down %0d, self-refresh %0d, both %0d",
             inst, chan_power_cycles(inst, PWR_ACTIVE), chan_power_cycles(inst, PWR_PD),
             chan_power_cycles(inst, PWR_SR), chan_power_cycles(inst, PWR_SRPD));
    $display("power_bursty i%0d: worst wake to first burst %0d cycles from power-down, %0d from self-refresh",
             inst, gap_wake_worst[inst][0], gap_wake_worst[inst][1]);
    if (chan_power_entries(inst, PWR_PD) < gaps[GAP_PD])
      lx_error($sformatf("i%0d fewer PDE than power-down gaps", inst));
    if (chan_power_entries(inst, PWR_SR) < gaps[GAP_SR])
      lx_error($sformatf("i%0d fewer SRE than self-refresh gaps", inst));
    lx_cover($sformatf("i%0d_power_down_gaps", inst), gaps[GAP_PD]);
    lx_cover($sformatf("i%0d_self_refresh_gaps", inst), gaps[GAP_SR]);
  end
  if (gaps[GAP_PD] == 0 || gaps[GAP_SR] == 0) lx_error("a gap length was never drawn");
endtask

// ---------------------------------------------------------------------------
// power_wake: addresses wake power-down and self-refresh, refresh only the first
// ---------------------------------------------------------------------------
localparam int PWR_POSTPONE = 16;
localparam int PWR_PULLIN = 8;
localparam int PWR_WAKE_SR_IDLE = 600;

// ---------------------------------------------------------------------------
// Wake races: an address presented as the channel enters an idle state
// ---------------------------------------------------------------------------
// The entry request follows idleness by one cycle, so an address presented a
// cycle or two before the entry still lets PDE or SRE issue, and the exit
// then waits for tCKE or tSR. The address is swept across the entry a cycle
// at a time, so at some lead the exit lands in a later phase slot.
localparam int PWR_RACE_LEADS = 12;

function automatic bit [AXI_ADDR_W-1:0] race_address();
  return AXI_ADDR_W'($urandom_range(4095)) << 6;
endfunction

// Idle cycles from the end of a burst to the entry
task automatic race_delay(lx_pwr_e state, output longint delay);
  longint    from;
  lx_axi_txn txn;
  txn = block_burst(LEADER, 0, 1'b0, race_address());
  wait_idle(2'b01);
  from = cycle;
  wait_power(LEADER, state, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "race delay");
  delay = first_step(LEADER, state, from) - from;
endtask

task automatic race_entry(lx_pwr_e state, int point);
  longint    delay;
  longint    from;
  longint    push_cycle;
  longint    done_cycle;
  longint    entry;
  longint    woke;
  lx_axi_txn txn;
  string     what;
  if (state == PWR_PD) set_power_regs(LEADER, PWR_PD_IDLE, 1'b0, 0);
  else set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, PWR_WAKE_SR_IDLE);
  race_delay(state, delay);

  for (int lead = 0; lead < PWR_RACE_LEADS; lead++) begin
    what = $sformatf("%s race at point %0d, lead %0d", state == PWR_PD ? "PD" : "SR", point, lead);
    txn  = block_burst(LEADER, $urandom_range(NUM_PORTS - 1), 1'b0, race_address());
    wait_idle(2'b01);
    from = cycle;
    if (delay > lead) wait_cycles(int'(delay) - lead);
    push_cycle = cycle;
    txn        = block_burst(LEADER, $urandom_range(NUM_PORTS - 1), lead[0], race_address());
    wait_idle(2'b01);
    done_cycle = cycle;

    // An entry before the burst was served must have been left in time
    entry      = first_step(LEADER, state, from);
    if (entry >= 0 && entry <= done_cycle) begin
      woke = first_step(LEADER, PWR_ACTIVE, entry);
      if (woke < 0 || woke > done_cycle)
        lx_error($sformatf("%s: channel not woken for the burst", what));
      else if (woke - (entry > push_cycle ? entry : push_cycle) > PWR_WAKE_LIMIT)
        lx_error($sformatf(
                 "%s: woke %0d cycles after the address, limit %0d",
                 what,
                 woke - push_cycle,
                 PWR_WAKE_LIMIT
                 ));
      if (entry >= push_cycle) lx_cover($sformatf("race_%s_met", state == PWR_PD ? "pd" : "sr"));
    end
  end
endtask

task automatic test_power_wake();
  int     interval;
  int     stay;
  longint from;
  longint refresh_before;
  fws[LEADER].pd_idle      = PWR_PD_IDLE;
  fws[LEADER].ref_postpone = PWR_POSTPONE;
  fws[LEADER].ref_pullin   = PWR_PULLIN;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  interval = refresh_interval_clk(fws[LEADER].ref_rate);
  stay     = 3 * (PWR_POSTPONE + PWR_PULLIN) * interval;

  // Addresses in power-down
  wait_power(LEADER, PWR_PD, 2000, "idle");
  wake_by_axi(LEADER, 1'b0, "read in power-down");
  wait_power(LEADER, PWR_PD, 2000, "idle");
  wake_by_axi(LEADER, 1'b1, "write in power-down");

  // A due refresh wakes power-down, which is entered again after it
  wait_power(LEADER, PWR_PD, 2000, "idle");
  from           = cycle;
  refresh_before = cmd_count[LEADER][CMD_REFPB] + cmd_count[LEADER][CMD_REFAB];
  wait_cycles(stay);
  $display("power_wake: %0d refresh commands and %0d wakes in %0d cycles of power-down",
           cmd_count[LEADER][CMD_REFPB] + cmd_count[LEADER][CMD_REFAB] - refresh_before,
           wakes(LEADER, from, cycle), stay);
  if (wakes(LEADER, from, cycle) == 0) lx_error("power-down never left for a due refresh");
  if (cmd_count[LEADER][CMD_REFPB] + cmd_count[LEADER][CMD_REFAB] == refresh_before)
    lx_error("no refresh in a long power-down");
  if (idle_entries(LEADER, PWR_PD, from, cycle) < wakes(LEADER, from, cycle) - 1)
    lx_error("power-down not entered again after a refresh");
  lx_cover("wake_refresh_from_pd", wakes(LEADER, from, cycle));

  // Self-refresh is not left for refresh
  set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, PWR_WAKE_SR_IDLE);
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle with SR_EN");
  from = cycle;
  wait_cycles(stay);
  check_state_power(LEADER, "long self-refresh");
  if (wakes(LEADER, from, cycle) != 0 || !asleep(chan_power[LEADER]))
    lx_error($sformatf("self-refresh left %0d times with nothing to do", wakes(LEADER, from, cycle)
             ));

  // Addresses in self-refresh
  wake_by_axi(LEADER, 1'b0, "read in self-refresh");
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle with SR_EN");
  wake_by_axi(LEADER, 1'b1, "write in self-refresh");

  // Addresses that meet the entry, at every point
  u_pmic.set_default(ANSWER_ACK, 400.0);
  u_clkc.set_default(ANSWER_ACK, 200.0);
  for (int point = 0; point < NUM_POINTS; point++) begin
    if (point != 0) begin
      set_power_regs(LEADER, PWR_PD_IDLE, 1'b0, 0);
      expect_change(LEADER, point, DVFS_DONE, CAUSE_NONE);
    end
    race_entry(PWR_PD, point);
    race_entry(PWR_SR, point);
  end
  set_power_regs(LEADER, 0, 1'b0, 0);
  wait_cycles(200);
endtask

// ---------------------------------------------------------------------------
// power_mr: firmware MRW and MRR in power-down and in self-refresh
// ---------------------------------------------------------------------------
// Idle entry must not come between the wake and the end of the command.
task automatic mr_in_sleep(bit read, logic [MR_W-1:0] value, string what);
  bit        [    31:0] data;
  logic      [MR_W-1:0] seen;
  lx_pwr_e              state_before;
  longint               go_cycle;
  longint               woke;
  longint               issued = -1;
  longint               done_cycle;
  state_before = chan_power[LEADER];
  if (!asleep(state_before)) lx_error($sformatf("%s: channel not asleep", what));
  trace[LEADER].delete();
  trace_on[LEADER] = 1'b1;
  go_cycle         = cycle;
  mr_command(LEADER, read, FREE_MR, value);
  done_cycle       = cycle;
  trace_on[LEADER] = 1'b0;
  foreach (trace[LEADER][i])
  if (trace[LEADER][i].cmd == (read ? CMD_MRR : CMD_MRW) && issued < 0)
    issued = trace[LEADER][i].cycle;
  woke = first_step(LEADER, PWR_ACTIVE, go_cycle);
  if (issued < 0) lx_error($sformatf("%s: no %s on the PHY", what, read ? "MRR" : "MRW"));
  if (woke < 0 || woke > issued)
    lx_error($sformatf("%s: channel not woken before the command", what));
  if (idle_entries(LEADER, PWR_PD, woke, done_cycle) + idle_entries(
          LEADER, PWR_SR, woke, done_cycle
      ) != 0)
    lx_error($sformatf("%s: idle entry while the command was in progress", what));
  if (read) begin
    reg_read(LEADER, REG_MRRDATA, data);
    if (data[7:0] != value)
      lx_error($sformatf("%s: MRRDATA %02h, expected %02h", what, data[7:0], value));
  end else if (traced_mrw(LEADER, FREE_MR, seen) != 1 || seen != value) begin
    lx_error($sformatf("%s: MRW of MR%0d with %02h not seen once", what, FREE_MR, value));
  end
  $display("%s: woke %0d cycles after GO, command %0d cycles after GO", what, woke - go_cycle,
           issued - go_cycle);
  lx_cover($sformatf("wake_%s_from_%s", read ? "mrr" : "mrw", state_before == PWR_PD ? "pd" : "sr"
           ));
endtask

task automatic test_power_mr();
  lx_traffic gen = new();
  fws[LEADER].pd_idle = PWR_PD_IDLE;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  gen.row_count = 4;
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);

  wait_power(LEADER, PWR_PD, 2000, "idle");
  mr_in_sleep(1'b0, 8'h3a, "MRW in power-down");
  wait_power(LEADER, PWR_PD, 2000, "idle after MRW");
  mr_in_sleep(1'b1, 8'h3a, "MRR in power-down");

  set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, PWR_WAKE_SR_IDLE);
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle with SR_EN");
  mr_in_sleep(1'b0, 8'hc5, "MRW in self-refresh");
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle after MRW");
  mr_in_sleep(1'b1, 8'hc5, "MRR in self-refresh");

  // Traffic still runs afterwards
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);

  // The same commands at the slower points, where tXP and tXSR end inside a
  // cycle and so place the command in a later phase slot
  u_pmic.set_default(ANSWER_ACK, 400.0);
  u_clkc.set_default(ANSWER_ACK, 200.0);
  for (int point = 1; point < NUM_POINTS; point++) begin
    logic [MR_W-1:0] value;
    value = 8'h3a + 8'(point);
    set_power_regs(LEADER, PWR_PD_IDLE, 1'b0, 0);
    expect_change(LEADER, point, DVFS_DONE, CAUSE_NONE);
    wait_power(LEADER, PWR_PD, 2000, $sformatf("idle at point %0d", point));
    mr_in_sleep(1'b0, value, $sformatf("MRW in power-down at point %0d", point));
    wait_power(LEADER, PWR_PD, 2000, $sformatf("idle after MRW at point %0d", point));
    mr_in_sleep(1'b1, value, $sformatf("MRR in power-down at point %0d", point));

    value = ~value;
    set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, PWR_WAKE_SR_IDLE);
    wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000,
               $sformatf("idle with SR_EN at point %0d", point));
    mr_in_sleep(1'b0, value, $sformatf("MRW in self-refresh at point %0d", point));
    wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000,
               $sformatf("idle after MRW at point %0d", point));
    mr_in_sleep(1'b1, value, $sformatf("MRR in self-refresh at point %0d", point));

    run_ports(LEADER, gen, 10);
    wait_idle(2'b01);
  end
endtask

// ---------------------------------------------------------------------------
// power_change: a change requested in idle power-down and in idle self-refresh
// ---------------------------------------------------------------------------
// Between the request and the acknowledge the channel wakes once and enters
// self-refresh once, to park. Any other entry is an idle entry during the
// change. Entries are counted from the wake, because the power log may stamp
// the idle entry that the test waited for one cycle after the request.
task automatic change_in_sleep(int target, string what);
  lx_pwr_e state_before;
  longint  request_cycle;
  longint  ack_cycle;
  longint  woke;
  int      pd_entries;
  int      sr_entries;
  state_before  = chan_power[LEADER];
  if (!asleep(state_before)) lx_error($sformatf("%s: channel not asleep", what));
  request_cycle = cycle;
  ack_cycle     = -1;
  fork
    expect_change(LEADER, target, DVFS_DONE, CAUSE_NONE);
    begin
      while (dvfs_ack[LEADER] !== 1'b1 && cycle - request_cycle <= CHANGE_LIMIT) @(posedge clk);
      ack_cycle = cycle;
    end
  join
  woke       = first_step(LEADER, PWR_ACTIVE, request_cycle);
  pd_entries = idle_entries(LEADER, PWR_PD, woke, ack_cycle);
  sr_entries = idle_entries(LEADER, PWR_SR, woke, ack_cycle);
  if (woke < 0) lx_error($sformatf("%s: channel never woke", what));
  if (pd_entries != 0 || sr_entries != 1)
    lx_error($sformatf(
             "%s: %0d power-down and %0d self-refresh entries from active during the change",
             what,
             pd_entries,
             sr_entries
             ));
  check_point(2'b01, target, what);
  $display("%s: woke %0d cycles after the request", what, woke - request_cycle);
  lx_cover($sformatf("wake_change_from_%s", state_before == PWR_PD ? "pd" : "sr"));
endtask

task automatic test_power_change();
  lx_traffic gen = new();
  u_pmic.set_default(ANSWER_ACK, 400.0);
  u_clkc.set_default(ANSWER_ACK, 200.0);
  fws[LEADER].pd_idle = PWR_PD_IDLE;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  gen.row_count = 4;
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);

  wait_power(LEADER, PWR_PD, 2000, "idle");
  change_in_sleep(1, "change in power-down");
  wait_power(LEADER, PWR_PD, 2000, "idle after the change");
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);

  set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, PWR_WAKE_SR_IDLE);
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle with SR_EN");
  change_in_sleep(0, "change in self-refresh");
  wait_power(LEADER, PWR_SR, PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000, "idle after the change");
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);
endtask

// ---------------------------------------------------------------------------
// power_refresh_limits: postpone and pull-in limits at every rate
// ---------------------------------------------------------------------------
// Under load on every bank the debt climbs to the urgent level, and in
// power-down to the due level, so either counts as postponed to the limit.
// Both levels sit the urgency margin below POSTPONE and depend on the rate.
localparam int PWR_SPAN_UNITS = 32;

task automatic test_power_refresh_limits();
  lx_traffic gen = limit_traffic();
  int        rates       [5] = '{RATE_QUARTER, RATE_HALF, RATE_ONE, RATE_TWO, RATE_FOUR};
  int        interval;
  int        span;
  int        load_max;
  int        pd_max;
  int        idle_min;
  int        urgent_debt;
  int        due_debt;
  longint    from;
  gen.lock_pct = 0;
  foreach (rates[r]) begin
    fws[LEADER].ref_rate     = rates[r];
    fws[LEADER].ref_postpone = PWR_POSTPONE;
    fws[LEADER].ref_pullin   = PWR_PULLIN;
    start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
    set_backpressure(LEADER, 100, 0);
    interval    = refresh_interval_clk(rates[r]);
    span        = PWR_SPAN_UNITS * interval;
    urgent_debt = urgent_level(0, rates[r], PWR_POSTPONE, PWR_PULLIN);
    due_debt    = due_level(0, rates[r], PWR_POSTPONE, PWR_PULLIN);
    if (span < 6000) span = 6000;

    // Pull-in while idle, power-down off
    chan_clear_extremes(LEADER);
    wait_cycles(span);
    idle_min = chan_debt_min(LEADER);

    // Postponement under load on every bank
    // Urgent ports with row misses on every bank keep refresh from finding a
    // free bank, as in dvfs_refresh_limit, so only urgent refresh is issued.
    chan_clear_extremes(LEADER);
    stream_stop    = 1'b0;
    urgent[LEADER] = '1;
    fork
      mixed_stream(LEADER, 0, gen, 24);
      mixed_stream(LEADER, 1, gen, 24);
      mixed_stream(LEADER, 2, gen, 24);
      begin
        wait_cycles(span);
        stream_stop = 1'b1;
      end
    join
    wait_idle(2'b01);
    urgent[LEADER] = '0;
    load_max       = chan_debt_max(LEADER);

    // Postponement in power-down
    set_power_regs(LEADER, PWR_PD_IDLE, 1'b0, 0);
    wait_power(LEADER, PWR_PD, 4000, "idle");
    chan_clear_extremes(LEADER);
    from = cycle;
    wait_cycles(span);
    pd_max = chan_debt_max(LEADER);
    set_power_regs(LEADER, 0, 1'b0, 0);

    $display(
        "power_refresh_limits rate %0d: interval %0d cycles, lowest idle debt %0d, highest under load %0d (urgent level %0d), in power-down %0d (due level %0d), limits -%0d and %0d",
        rates[r], interval, idle_min, load_max, urgent_debt, pd_max, due_debt, PWR_PULLIN, PWR_POSTPONE);
    if (idle_min > -PWR_PULLIN + DEBT_SLACK)
      lx_error($sformatf(
               "rate %0d: idle debt only reached %0d, pull-in limit -%0d",
               rates[r],
               idle_min,
               PWR_PULLIN
               ));
    else lx_cover($sformatf("pullin_limit_rate%0d", rates[r]));
    if (load_max < urgent_debt - DEBT_SLACK && pd_max < due_debt - DEBT_SLACK)
      lx_error($sformatf(
               "rate %0d: debt only reached %0d under load (urgent level %0d) and %0d in power-down (due level %0d)",
               rates[r],
               load_max,
               urgent_debt,
               pd_max,
               due_debt
               ));
    else lx_cover($sformatf("postpone_limit_rate%0d", rates[r]));
    if (load_max >= urgent_debt - DEBT_SLACK) lx_cover($sformatf("postpone_load_rate%0d", rates[r]));
  end
endtask

// ---------------------------------------------------------------------------
// power_slots: power-state commands past slot 0
// ---------------------------------------------------------------------------
// The team's tables keep tCKE, tSR and tMRW to whole cycles at 3200 MT/s, so a
// command that waits for one of them stays in the slot of the one before. Each
// pass skews the three gaps by 0 to 3 CK and makes them long enough to bind an
// exit for an address presented once the entry is seen, and a PDE after MRW.
localparam int SLOT_EXIT_CYCLES = 12;
localparam int SLOT_MRW_CYCLES = 20;
localparam int SLOT_REPEATS = 4;
localparam int SLOT_SR_IDLE = 300;
localparam int SLOT_ENTRY_LIMIT = 2000;
localparam int SLOT_SETTLE = 100;
localparam int SLOT_ROW = 21;

longint slot_hits[NUM_INST][16][NUM_PHASES];

always @(posedge clk) begin
  if (env_ready && rst_n === 1'b1) begin
    for (int inst = 0; inst < NUM_INST; inst++)
    for (int phase = 0; phase < NUM_PHASES; phase++)
    if (phy_cmd[inst][phase] != 4'(CMD_NOP)) slot_hits[inst][phy_cmd[inst][phase]][phase]++;
  end
end

function automatic void slot_clear();
  for (int inst = 0; inst < NUM_INST; inst++)
  for (int code = 0; code < 16; code++)
  for (int phase = 0; phase < NUM_PHASES; phase++) slot_hits[inst][code][phase] = 0;
endfunction

// Cycle and slot of the next command of a kind at the leader's pins, -1 when
// none comes within the limit
task automatic wait_slot_command(lx_cmd_e cmd, int limit, output longint at, output int slot);
  longint from = cycle;
  at   = -1;
  slot = -1;
  while (cycle - from <= limit) begin
    @(posedge clk);
    for (int phase = NUM_PHASES - 1; phase >= 0; phase--)
    if (phy_cmd[LEADER][phase] == 4'(cmd)) begin
      at   = cycle;
      slot = phase;
    end
    if (at >= 0) return;
  end
endtask

function automatic bit [AXI_ADDR_W-1:0] slot_address(int index);
  lx_traffic gen = new();
  return gen.block_address(SLOT_ROW, index % NUM_BANKS, index / NUM_BANKS);
endfunction

// A block is written, the entry awaited at the pins, and the block read back
// at once, so the exit waits for tCKE or tSR
task automatic slot_wake(bit self_refresh, int skew, int round);
  lx_cmd_e   entry_cmd = self_refresh ? CMD_SRE : CMD_PDE;
  lx_cmd_e   exit_cmd = self_refresh ? CMD_SRX : CMD_PDX;
  int        limit = SLOT_ENTRY_LIMIT;
  int        index = 8 * skew + round;
  longint    entry;
  longint    exit_at;
  int        entry_slot;
  int        exit_slot;
  lx_axi_txn txn;
  string     what;
  what = $sformatf("%s with skew %0d, round %0d", entry_cmd.name(), skew, round);

  // An SRE waits for a refresh of every bank since the last SRX, and at the
  // pull-in limit that takes eight units of debt
  if (self_refresh) limit += SLOT_SR_IDLE + NUM_BANKS * refresh_interval_clk(fws[LEADER].ref_rate);

  txn = block_burst(LEADER, round % NUM_PORTS, 1'b1, slot_address(index));
  wait_idle(2'b01);
  wait_slot_command(entry_cmd, limit, entry, entry_slot);
  if (entry < 0) begin
    lx_error($sformatf("%s: no entry within %0d cycles", what, limit));
    return;
  end

  txn = block_burst(LEADER, (round + 1) % NUM_PORTS, 1'b0, slot_address(index));
  wait_slot_command(exit_cmd, PWR_WAKE_LIMIT, exit_at, exit_slot);
  if (exit_at < 0)
    lx_error($sformatf("%s: no %s within %0d cycles", what, exit_cmd.name(), PWR_WAKE_LIMIT));
  else
    $display(
        "power_slots: %s in slot %0d, %s %0d CK later in slot %0d",
        what,
        entry_slot,
        exit_cmd.name(),
        NUM_PHASES * (exit_at - entry) + exit_slot - entry_slot,
        exit_slot
    );
  wait_idle(2'b01);
endtask

// A firmware MRW wakes power-down, and with PD_IDLE at one cycle the next
// PDE waits for tMRW
task automatic slot_mrw(int skew, int round);
  longint            mrw_at;
  longint            pde_at = -1;
  int                mrw_slot;
  int                pde_slot;
  logic   [MR_W-1:0] value;
  string             what;
  what  = $sformatf("MRW with skew %0d, round %0d", skew, round);
  value = MR_W'(8'h60 + 8 * skew + round);
  wait_power(LEADER, PWR_PD, 2000, what);
  check_state_power(LEADER, what);
  fork
    mr_command(LEADER, 1'b0, FREE_MR, value);
    begin
      wait_slot_command(CMD_MRW, SLOT_ENTRY_LIMIT, mrw_at, mrw_slot);
      if (mrw_at >= 0) wait_slot_command(CMD_PDE, SLOT_ENTRY_LIMIT, pde_at, pde_slot);
    end
  join
  if (mrw_at < 0 || pde_at < 0) begin
    lx_error($sformatf("%s: no MRW or no PDE after it", what));
    return;
  end
  $display("power_slots: %s in slot %0d, PDE %0d CK later in slot %0d", what, mrw_slot,
           NUM_PHASES * (pde_at - mrw_at) + pde_slot - mrw_slot, pde_slot);
endtask

// The channel is woken and left idle until its pages have closed and the debt
// sits at the pull-in limit, so that no refresh is pending when power-down is
// entered for the MRW rounds
task automatic slot_pull_in(int skew);
  lx_axi_txn txn;
  longint    from;
  txn = block_burst(LEADER, 0, 1'b0, slot_address(4 * NUM_BANKS + skew));
  wait_idle(2'b01);
  from = cycle;
  while (chan_debt[LEADER] > DEBT_SLACK - PWR_PULLIN) begin
    if (cycle - from > SLOT_ENTRY_LIMIT) begin
      lx_error($sformatf(
               "skew %0d: debt %0d after %0d idle cycles, pull-in limit -%0d",
               skew,
               chan_debt[LEADER],
               SLOT_ENTRY_LIMIT,
               PWR_PULLIN
               ));
      return;
    end
    @(posedge clk);
  end
  wait_cycles(SLOT_SETTLE);
endtask

task automatic slot_pass(int skew);
  lx_traffic gen = new();
  int        exit_gap = SLOT_EXIT_CYCLES * NUM_PHASES + skew;
  int        mrw_gap = SLOT_MRW_CYCLES * NUM_PHASES + skew;

  // Table 0 with the skewed gaps, loaded by a change to the running point
  set_power_regs(LEADER, 0, 1'b0, 0);
  reg_write(LEADER, fws[LEADER].table_address(0, 4 * TIX_CKE), 32'(exit_gap));
  reg_write(LEADER, fws[LEADER].table_address(0, 4 * TIX_SR), 32'(exit_gap));
  reg_write(LEADER, fws[LEADER].table_address(0, 4 * TIX_MRW), 32'(mrw_gap));
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  gen.row_count = 4;
  run_ports(LEADER, gen, 10);
  wait_idle(2'b01);

  // Power-down left within tCKE
  set_power_regs(LEADER, PWR_PD_IDLE, 1'b0, 0);
  for (int round = 0; round < SLOT_REPEATS; round++) slot_wake(1'b0, skew, round);

  // Power-down entered within tMRW of an MRW. A refresh still pending from
  // before the entry would issue at tMRW and push the PDE to the next cycle.
  set_power_regs(LEADER, 0, 1'b0, 0);
  slot_pull_in(skew);
  set_power_regs(LEADER, 1, 1'b0, 0);
  for (int round = 0; round < SLOT_REPEATS; round++) slot_mrw(skew, round);

  // Self-refresh left within tSR
  set_power_regs(LEADER, PWR_PD_IDLE, 1'b1, SLOT_SR_IDLE);
  for (int round = 0; round < SLOT_REPEATS; round++) slot_wake(1'b1, skew, 4 + round);
endtask

task automatic test_power_slots();
  lx_traffic gen = new();
  lx_cmd_e   kinds       [4] = '{CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
  string     line;

  // At x0.25 one unit of debt takes 780 cycles, longer than the MRW rounds
  fws[LEADER].ref_rate     = RATE_QUARTER;
  fws[LEADER].ref_postpone = PWR_POSTPONE;
  fws[LEADER].ref_pullin   = PWR_PULLIN;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 100, 0);
  slot_clear();
  for (int skew = 0; skew < NUM_PHASES; skew++) slot_pass(skew);

  // The team's table again, with traffic
  set_power_regs(LEADER, 0, 1'b0, 0);
  fws[LEADER].write_table(0);
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  run_ports(LEADER, gen, 20);
  wait_idle(2'b01);

  // Counts at the pins
  foreach (kinds[k]) begin
    line = "";
    for (int phase = 0; phase < NUM_PHASES; phase++)
    line = {line, $sformatf(" %0d", slot_hits[LEADER][kinds[k]][phase])};
    $display("power_slots: %s in slots 0 to 3:%s", kinds[k].name(), line);
    for (int phase = 1; phase < NUM_PHASES; phase++)
    lx_cover($sformatf("%s_slot%0d", kinds[k].name(), phase), slot_hits[LEADER][kinds[k]][phase]);
  end
  for (int phase = 1; phase < NUM_PHASES; phase++) begin
    if (slot_hits[LEADER][CMD_PDE][phase] == 0) lx_error($sformatf("no PDE in slot %0d", phase));
    if (slot_hits[LEADER][CMD_PDX][phase] == 0) lx_error($sformatf("no PDX in slot %0d", phase));
  end
  if (slot_hits[LEADER][CMD_SRX][2] == 0) lx_error("no SRX in slot 2");
endtask

// ---------------------------------------------------------------------------
// power_srx_refresh: the refresh between SRX and SRE at the pull-in limit
// ---------------------------------------------------------------------------
// The debt is held at the pull-in limit, so the REFAB, or the REFPB to each
// bank, that every SRE after an SRX needs must be raised whatever the debt.
// At the quarter rate one interval is longer than the whole stretch from SRX
// to SRE, so no refresh in it can be a pull-in, and a controller that waited
// for the debt to rise would miss each bound by most of an interval.
localparam int SRXR_SR_IDLE = 40;
localparam int SRXR_ROUNDS = 4;
localparam int SRXR_STAY = 300;
localparam int SRXR_SLACK = 64;
localparam int SRXR_EARLY = 4;
localparam int SRXR_ROW = 37;

function automatic int srxr_cycles(int ck);
  return (ck + NUM_PHASES - 1) / NUM_PHASES;
endfunction

// From the first refresh that SRE needs to the SRE, with the PREA before it
function automatic int srxr_refresh_cycles(bit all_bank);
  if (all_bank) return srxr_cycles(tim_reg(0, TIX_RP_AB) + tim_reg(0, TIX_RFC_AB));
  return srxr_cycles(
      tim_reg(0, TIX_RP_AB) + (NUM_BANKS - 1) * tim_reg(0, TIX_PBR2PBR) + tim_reg(0, TIX_RFC_PB)
  );
endfunction

// From the change's PREA to its SRE: the REFAB, the descriptor write and the
// pre-stage list
function automatic int srxr_change_cycles();
  return srxr_cycles(
      tim_reg(0, TIX_RP_AB) + tim_reg(0, TIX_RFC_AB) + (PRE_COUNT + 1) * tim_reg(0, TIX_MRW));
endfunction

function automatic string srxr_mode(bit all_bank);
  return all_bank ? "all-bank" : "per-bank";
endfunction

// Index of the first traced command of a kind at or after a trace index, -1
// when there is none
function automatic int srxr_find(lx_cmd_e cmd, int from);
  for (int i = from; i < trace[LEADER].size(); i++) if (trace[LEADER][i].cmd == cmd) return i;
  return -1;
endfunction

// Refresh commands strictly between two trace indices. Per-bank, every bank
// must be refreshed exactly once, all-bank by exactly one REFAB.
function automatic void srxr_check_refresh(bit refab_only, int first, int last, string what);
  int refab = 0;
  int refpb = 0;
  int hits      [NUM_BANKS];
  foreach (hits[b]) hits[b] = 0;
  for (int i = first + 1; i < last; i++) begin
    if (trace[LEADER][i].cmd == CMD_REFAB) refab++;
    if (trace[LEADER][i].cmd == CMD_REFPB) begin
      refpb++;
      hits[trace[LEADER][i].bank]++;
    end
  end
  $display("power_srx_refresh: %s: %0d REFAB and %0d REFPB", what, refab, refpb);
  if (refab_only) begin
    if (refab != 1 || refpb != 0)
      lx_error($sformatf("%s: %0d REFAB and %0d REFPB, one REFAB expected", what, refab, refpb));
    return;
  end
  if (refab != 0) lx_error($sformatf("%s: %0d REFAB in per-bank mode", what, refab));
  foreach (hits[b])
  if (hits[b] != 1)
    lx_error($sformatf("%s: bank %0d refreshed %0d times, once expected", what, b, hits[b]));
endfunction

function automatic void srxr_check_sre_debt(string what);
  int debt;
  if (sre_debt[LEADER].size() == 0) begin
    lx_error($sformatf("%s: no SRE recorded", what));
    return;
  end
  debt = sre_debt[LEADER][$];
  if (debt < -PWR_PULLIN || debt > -PWR_PULLIN + DEBT_SLACK)
    lx_error($sformatf("%s: debt %0d at SRE, pull-in limit -%0d", what, debt, PWR_PULLIN));
endfunction

// A read wakes the channel from self-refresh, and the next idle entry must
// follow SR_IDLE by no more than the refresh that SRE needs
task automatic srxr_idle_round(bit all_bank, int round, int interval);
  lx_traffic gen = new();
  lx_axi_txn txn;
  longint    idle_cycle;
  int        srx;
  int        sre;
  longint    delay;
  longint    span;
  int        bound;
  string     what;
  what  = $sformatf("%s wake %0d", srxr_mode(all_bank), round);
  bound = SRXR_SR_IDLE + SRXR_SLACK + srxr_refresh_cycles(all_bank);
  wait_cycles(SRXR_STAY);
  trace[LEADER].delete();
  trace_on[LEADER] = 1'b1;

  txn = block_burst(LEADER, round % NUM_PORTS, 1'b0,
                    gen.block_address(SRXR_ROW, round % NUM_BANKS, round));
  wait_idle(2'b01);
  idle_cycle = cycle;
  wait_power(LEADER, PWR_SR, bound + (NUM_BANKS + 2) * interval, what);
  trace_on[LEADER] = 1'b0;

  srx              = srxr_find(CMD_SRX, 0);
  sre              = (srx < 0) ? -1 : srxr_find(CMD_SRE, srx);
  if (sre < 0) begin
    lx_error($sformatf("%s: no SRX and SRE in the trace", what));
    return;
  end
  delay = trace[LEADER][sre].cycle - idle_cycle;
  span  = trace[LEADER][sre].cycle - trace[LEADER][srx].cycle;
  $display("power_srx_refresh: %s: SRE %0d cycles after idle (bound %0d), %0d after SRX", what,
           delay, bound, span);
  if (delay > bound)
    lx_error($sformatf("%s: SRE %0d cycles after idle, bound %0d", what, delay, bound));
  if (span >= interval)
    lx_error($sformatf(
             "%s: SRX to SRE took %0d cycles, not less than the interval of %0d, so the test cannot tell a pull-in refresh",
             what,
             span,
             interval
             ));
  srxr_check_refresh(all_bank, srx, sre, what);
  srxr_check_sre_debt(what);
endtask

// The catch-up of a change issues the REFAB that its SRE needs at once
task automatic srxr_change(bit all_bank, string kind, int interval);
  int     prea;
  int     sre;
  int     srx;
  int     bound;
  longint delay;
  string  what;
  what  = $sformatf("%s change %s", srxr_mode(all_bank), kind);
  bound = srxr_change_cycles() + SRXR_SLACK;
  trace[LEADER].delete();
  trace_on[LEADER] = 1'b1;
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  trace_on[LEADER] = 1'b0;

  prea             = srxr_find(CMD_PREA, 0);
  sre              = (prea < 0) ? -1 : srxr_find(CMD_SRE, prea);
  if (sre < 0) begin
    lx_error($sformatf("%s: no PREA and SRE in the trace", what));
    return;
  end
  srx   = srxr_find(CMD_SRX, sre);
  delay = trace[LEADER][sre].cycle - trace[LEADER][prea].cycle;
  $display("power_srx_refresh: %s: SRE %0d cycles after PREA (bound %0d)", what, delay, bound);
  if (delay > bound)
    lx_error($sformatf("%s: SRE %0d cycles after PREA, bound %0d", what, delay, bound));
  srxr_check_refresh(1'b1, prea, sre, what);
  srxr_check_sre_debt(what);
  if (srx < 0) lx_error($sformatf("%s: no SRX after the change's SRE", what));
endtask

// A refresh at the pull-in limit earns no credit, so after a wake the first
// refresh comes once the debt has risen by one refresh's cost
task automatic srxr_credit(bit all_bank, int interval);
  lx_traffic gen = new();
  lx_axi_txn txn;
  int        cost;
  lx_cmd_e   refresh_cmd;
  int        srx;
  int        first;
  longint    from;
  longint    gap;
  int        expected;
  string     what;
  what        = $sformatf("%s first refresh after a wake", srxr_mode(all_bank));
  cost        = all_bank ? NUM_BANKS : 1;
  refresh_cmd = all_bank ? CMD_REFAB : CMD_REFPB;
  expected    = cost * interval;
  set_power_regs(LEADER, 0, 1'b0, 0);
  trace[LEADER].delete();
  trace_on[LEADER] = 1'b1;

  txn              = block_burst(LEADER, 0, 1'b0, gen.block_address(SRXR_ROW + 1, 0, 0));
  wait_idle(2'b01);
  from  = cycle;
  first = -1;
  while (first < 0 && cycle - from < expected + 2 * NUM_BANKS * interval) begin
    @(posedge clk);
    first = srxr_find(refresh_cmd, 0);
  end
  trace_on[LEADER] = 1'b0;

  srx              = srxr_find(CMD_SRX, 0);
  if (srx < 0 || first < 0) begin
    lx_error($sformatf("%s: no SRX or no refresh within %0d cycles", what, cycle - from));
    return;
  end
  gap = trace[LEADER][first].cycle - trace[LEADER][srx].cycle;
  $display("power_srx_refresh: %s %0d cycles after SRX, %0d expected", what, gap, expected);
  if (gap < expected - SRXR_EARLY || gap > expected + SRXR_SLACK)
    lx_error($sformatf(
             "%s %0d cycles after SRX, %0d to %0d expected",
             what,
             gap,
             expected - SRXR_EARLY,
             expected + SRXR_SLACK
             ));
endtask

task automatic test_power_srx_refresh();
  int interval;
  for (int mode = 0; mode < 2; mode++) begin
    bit all_bank = mode[0];
    fws[LEADER].ref_all_bank = all_bank;
    fws[LEADER].ref_rate     = RATE_QUARTER;
    fws[LEADER].ref_postpone = PWR_POSTPONE;
    fws[LEADER].ref_pullin   = PWR_PULLIN;
    start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
    interval = refresh_interval_clk(RATE_QUARTER);
    $display(
        "power_srx_refresh: %s, interval %0d cycles, refresh before SRE %0d cycles, change PREA to SRE %0d cycles",
        srxr_mode(all_bank), interval, srxr_refresh_cycles(all_bank), srxr_change_cycles());

    // Debt at the pull-in limit
    begin
      longint from = cycle;
      while (chan_debt[LEADER] > -PWR_PULLIN + DEBT_SLACK) begin
        if (cycle - from >= 4 * PWR_PULLIN * interval) break;
        @(posedge clk);
      end
      if (chan_debt[LEADER] > -PWR_PULLIN + DEBT_SLACK)
        lx_error($sformatf("pull-in limit not reached, debt %0d", chan_debt[LEADER]));
    end

    // Idle entries after wakes
    set_power_regs(LEADER, 0, 1'b1, SRXR_SR_IDLE);
    wait_power(LEADER, PWR_SR, SRXR_SR_IDLE + PWR_SR_SLACK, "first entry");
    for (int round = 0; round < SRXR_ROUNDS; round++) srxr_idle_round(all_bank, round, interval);

    // A change requested in self-refresh, then one right after it
    set_power_regs(LEADER, 0, 1'b0, 0);
    srxr_change(all_bank, "requested in self-refresh", interval);
    srxr_change(all_bank, "requested after a change", interval);

    // Debt after the forced refresh
    set_power_regs(LEADER, 0, 1'b1, SRXR_SR_IDLE);
    wait_power(LEADER, PWR_SR, SRXR_SR_IDLE + PWR_SR_SLACK, "entry after the changes");
    srxr_check_sre_debt($sformatf("%s entry after the changes", srxr_mode(all_bank)));
    srxr_credit(all_bank, interval);
  end
endtask
