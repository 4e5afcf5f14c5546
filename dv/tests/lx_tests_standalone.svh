// =============================================================================
// lx_tests_standalone.svh : aborts of a standalone instance
// =============================================================================

localparam int SOLO = 0;
localparam int SOLO_TO_HS = 1000;
localparam int SOLO_TO_DRAIN = 2000;
localparam int SOLO_TIMEOUT_SLACK = 8;
localparam int SOLO_RESUME_LIMIT = 500;

// ---------------------------------------------------------------------------
// Handshake and self-refresh exit monitor
// ---------------------------------------------------------------------------
bit     solo_watch = 1'b0;
logic   solo_pmic_last = 1'b0;
logic   solo_clkc_last = 1'b0;
logic   solo_clkc_ack_last = 1'b0;
longint solo_pmic_rise;
longint solo_clkc_rise;
longint solo_pmic_cycles          [$];
longint solo_clkc_cycles          [$];
int     solo_srx_points           [$];
int     solo_srx_clocks           [$];

// The channel model takes the commands of a cycle at the same edge as this
// monitor, so a PDE sampled at this edge may not show in its power state yet.
function automatic void solo_check_parked(string what);
  bit pde_now = 1'b0;
  for (int phase = 0; phase < NUM_PHASES; phase++)
  if (phy_cmd[SOLO][phase] == CMD_PDE) pde_now = 1'b1;
  if (chan_power[SOLO] != PWR_SRPD && !(chan_power[SOLO] == PWR_SR && pde_now))
    lx_error($sformatf("standalone %s with the channel in %s", what, chan_power[SOLO].name()));
endfunction

always @(posedge clk) begin
  if (solo_watch && rst_n === 1'b1 && role[SOLO] == ROLE_STANDALONE && debt_check[SOLO]) begin
    if (pmic_req[SOLO] === 1'b1 && solo_pmic_last !== 1'b1) begin
      solo_check_parked("PMIC request");
      solo_pmic_rise = cycle;
    end
    if (pmic_req[SOLO] !== 1'b1 && solo_pmic_last === 1'b1)
      solo_pmic_cycles.push_back(cycle - solo_pmic_rise);
    if (clkc_req[SOLO] === 1'b1 && solo_clkc_last !== 1'b1) begin
      solo_check_parked("clock request");
      solo_clkc_rise = cycle;
    end
    if (clkc_req[SOLO] !== 1'b1 && solo_clkc_last === 1'b1)
      solo_clkc_cycles.push_back(cycle - solo_clkc_rise);
    if (clkc_ack === 1'b1 && solo_clkc_ack_last !== 1'b1) solo_check_parked("clock change");
    for (int phase = 0; phase < NUM_PHASES; phase++)
    if (phy_cmd[SOLO][phase] == CMD_SRX) begin
      solo_srx_points.push_back(chan_point[SOLO]);
      solo_srx_clocks.push_back(point_of_period(period_ps));
    end
  end
  solo_pmic_last     <= pmic_req[SOLO];
  solo_clkc_last     <= clkc_req[SOLO];
  solo_clkc_ack_last <= clkc_ack;
end

// ---------------------------------------------------------------------------
// Expected handshakes
// ---------------------------------------------------------------------------
function automatic string pmic_step(int point);
  return $sformatf(" P%02h", PMIC_CODE[point]);
endfunction

function automatic string clock_step(int point);
  return $sformatf(" C%02h", CLK_SEL[point]);
endfunction

// PMIC and clock requests since a time, in the order they were raised
function automatic string handshakes_since(longint from_ps);
  real   times     [$];
  string names     [$];
  string text = "";
  int    first;
  foreach (u_pmic.served[i])
  if (u_pmic.served[i].request_ps >= real'(from_ps)) begin
    times.push_back(u_pmic.served[i].request_ps);
    names.push_back($sformatf(" P%02h", u_pmic.served[i].code));
  end
  foreach (u_clkc.served[i])
  if (u_clkc.served[i].request_ps >= real'(from_ps)) begin
    times.push_back(u_clkc.served[i].request_ps);
    names.push_back($sformatf(" C%02h", u_clkc.served[i].code));
  end
  while (times.size() > 0) begin
    first = 0;
    foreach (times[i]) if (times[i] < times[first]) first = i;
    text = {text, names[first]};
    times.delete(first);
    names.delete(first);
  end
  return text;
endfunction

// ---------------------------------------------------------------------------
// Commands of the change
// ---------------------------------------------------------------------------
// After an abort past the park the channel must have seen the pre-stage
// descriptor write, the target's pre-stage list and the write-back, and no
// switch list. An abort in the drain writes no mode register at all.
function automatic void check_mode_writes(int target, bit prestaged, logic fsp, longint from_ps,
                                          string what);
  int              count = 0;
  int              pre_seen   [PRE_COUNT];
  logic [MR_W-1:0] first_data;
  logic [MR_W-1:0] last_data;
  logic [MR_W-1:0] last_addr;
  bit              matched;

  for (int k = 0; k < PRE_COUNT; k++) pre_seen[k] = 0;
  foreach (trace[SOLO][i]) begin
    cmd_rec_t rec = trace[SOLO][i];
    if (rec.time_ps < from_ps || rec.cmd != CMD_MRW) continue;
    if (!prestaged) begin
      lx_error($sformatf("%s: MR%0d written in a change aborted in the drain", what, rec.mr_addr));
      continue;
    end
    if (count == 0) begin
      first_data = MR_W'(rec.mr_data);
      if (rec.mr_addr != int'(SP_ADDR))
        lx_error($sformatf("%s: first MRW to MR%0d, the descriptor expected", what, rec.mr_addr));
    end else if (rec.mr_addr != int'(SP_ADDR)) begin
      matched = 1'b0;
      for (int k = 0; k < PRE_COUNT; k++)
      if (rec.mr_addr == int'(PRE_ADDR[k])) begin
        matched = 1'b1;
        pre_seen[k]++;
        if (MR_W'(rec.mr_data) != PRE_VALUE[target][k])
          lx_error($sformatf(
                   "%s: MR%0d pre-staged with %02h, point %0d has %02h",
                   what,
                   rec.mr_addr,
                   rec.mr_data,
                   target,
                   PRE_VALUE[target][k]
                   ));
      end
      if (!matched)
        lx_error($sformatf("%s: MR%0d written, not in the pre-stage list", what, rec.mr_addr));
    end
    last_addr = MR_W'(rec.mr_addr);
    last_data = MR_W'(rec.mr_data);
    count++;
  end
  if (!prestaged) return;

  if (count != PRE_COUNT + 2)
    lx_error($sformatf("%s: %0d MRW in the change, %0d expected", what, count, PRE_COUNT + 2));
  for (int k = 0; k < PRE_COUNT; k++)
  if (pre_seen[k] != 1)
    lx_error($sformatf("%s: MR%0d pre-staged %0d times", what, PRE_ADDR[k], pre_seen[k]));
  if (count < 2) return;
  if (first_data[SP_WR_BIT] != !fsp || first_data[SP_OP_BIT] != fsp)
    lx_error($sformatf(
             "%s: pre-stage descriptor %02h, write select %0d and operating select %0d expected",
             what,
             first_data,
             !fsp,
             fsp
             ));
  if (last_addr != SP_ADDR || last_data[SP_WR_BIT] != fsp || last_data[SP_OP_BIT] != fsp)
    lx_error($sformatf(
             "%s: last MRW to MR%0d with %02h, descriptor with both selects %0d expected",
             what,
             last_addr,
             last_data,
             fsp
             ));
endfunction

function automatic int commands_since(lx_cmd_e cmd, longint from_ps);
  int count = 0;
  foreach (trace[SOLO][i])
  if (trace[SOLO][i].time_ps >= from_ps && trace[SOLO][i].cmd == cmd) count++;
  return count;
endfunction

// A timed-out request is withdrawn TO_HS cycles after it was raised
function automatic void check_timeout_length(longint lengths[$], string device, string what);
  if (lengths.size() == 0) begin
    lx_error($sformatf("%s: no %s request seen", what, device));
    return;
  end
  if (lengths[0] < SOLO_TO_HS - 2 || lengths[0] > SOLO_TO_HS + SOLO_TIMEOUT_SLACK)
    lx_error($sformatf(
             "%s: %s request withdrawn after %0d cycles, timeout %0d",
             what,
             device,
             lengths[0],
             SOLO_TO_HS
             ));
endfunction

// ---------------------------------------------------------------------------
// One abort
// ---------------------------------------------------------------------------
typedef enum int {
  TIMED_NONE,
  TIMED_PMIC,
  TIMED_CLOCK
} timed_e;

int solo_point = 0;
int solo_row = 0;

task automatic solo_abort(int target, lx_cause_e cause, int status_bit, string expected,
                          string what, timed_e timed = TIMED_NONE);
  logic           fsp;
  longint         from_ps;
  longint         from_cycle;
  longint         ack_ps = -1;
  longint         ack_cycle = -1;
  bit             event_seen;
  bit             error_seen;
  lx_pwr_e        power_seen_at_ack;
  bit             prestaged = cause != CAUSE_DRAIN_TIMEOUT;
  bit      [31:0] state;
  longint         resumed;
  string          seen;
  int             sre_count;
  int             srx_count;

  irq_only(SOLO, bit_mask(ST_CHG_ABORT) | bit_mask(status_bit));
  fsp = chan_fsp_op[SOLO];
  trace[SOLO].delete();
  sre_debt[SOLO].delete();
  solo_pmic_cycles.delete();
  solo_clkc_cycles.delete();
  solo_srx_points.delete();
  solo_srx_clocks.delete();
  from_ps    = lx_now();
  from_cycle = cycle;
  fork
    expect_change(SOLO, target, DVFS_ABORTED, cause);
    begin
      while (dvfs_ack[SOLO] !== 1'b1 && cycle - from_cycle <= CHANGE_LIMIT) @(posedge clk);
      ack_ps    = lx_now();
      ack_cycle = cycle;
      wait_cycles(4);
      event_seen        = irq_event[SOLO];
      error_seen        = irq_error[SOLO];
      power_seen_at_ack = chan_power[SOLO];
    end
  join
  lx_cover($sformatf("standalone_%s", cause.name()));

  // Status, interrupt pins and the point left running
  if (!event_seen || !error_seen)
    lx_error($sformatf("%s: interrupt pins %b %b after the abort", what, event_seen, error_seen));
  check_point(2'b01, solo_point, what);
  expect_status(SOLO, status_bit, 1'b1, what);
  expect_pins(SOLO, 1'b0, 1'b1, {what, ", CHG_ABORT cleared"});
  clear_status(SOLO, bit_mask(status_bit));
  expect_pins(SOLO, 1'b0, 1'b0, {what, ", cause cleared"});
  irq_restore(SOLO);
  reg_read(SOLO, REG_STATE, state);
  if (chan_fsp_op[SOLO] != fsp || chan_fsp_wr[SOLO] != fsp || state[4] != fsp || state[5] != fsp)
    lx_error($sformatf(
             "%s: set points op %0d wr %0d at the channel, STATE %08h, %0d before",
             what,
             chan_fsp_op[SOLO],
             chan_fsp_wr[SOLO],
             state,
             fsp
             ));

  // Handshakes and their undo
  seen = handshakes_since(from_ps);
  if (seen != expected)
    lx_error($sformatf("%s: handshakes \"%s\", expected \"%s\"", what, seen, expected));
  if (timed == TIMED_PMIC) check_timeout_length(solo_pmic_cycles, "PMIC", what);
  if (timed == TIMED_CLOCK) check_timeout_length(solo_clkc_cycles, "clock", what);

  // Channel: mode registers, self-refresh at the old point, refresh before SRE
  check_mode_writes(target, prestaged, fsp, from_ps, what);
  sre_count = commands_since(CMD_SRE, from_ps);
  srx_count = commands_since(CMD_SRX, from_ps);
  if (sre_count != int'(prestaged) || srx_count != int'(prestaged))
    lx_error($sformatf("%s: %0d SRE and %0d SRX in the change", what, sre_count, srx_count));
  foreach (solo_srx_points[i])
    if (solo_srx_points[i] != solo_point || solo_srx_clocks[i] != solo_point)
      lx_error($sformatf(
               "%s: SRX with the channel at point %0d and the clock at point %0d, point %0d expected",
               what,
               solo_srx_points[i],
               solo_srx_clocks[i],
               solo_point
               ));
  foreach (sre_debt[SOLO][i])
    if (sre_debt[SOLO][i] > fws[SOLO].ref_postpone - 8 + DEBT_SLACK)
      lx_error($sformatf(
               "%s: debt %0d at SRE, at most %0d expected",
               what,
               sre_debt[SOLO][i],
               fws[SOLO].ref_postpone - 8
               ));
  if (in_self_refresh(power_seen_at_ack))
    lx_error($sformatf(
             "%s: channel still in %s after the acknowledge", what, power_seen_at_ack.name()));

  // Drain timeout counted from the request
  if (cause == CAUSE_DRAIN_TIMEOUT &&
      (ack_cycle - from_cycle < SOLO_TO_DRAIN || ack_cycle - from_cycle > SOLO_TO_DRAIN + 500))
    lx_error($sformatf(
             "%s: acknowledged %0d cycles after the request, drain timeout %0d",
             what,
             ack_cycle - from_cycle,
             SOLO_TO_DRAIN
             ));

  // Admission resumes
  resumed = -1;
  for (int n = 0; n < SOLO_RESUME_LIMIT && resumed < 0; n++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint seen_ps = masters[SOLO][port].first_accept_after(ack_ps);
      if (seen_ps >= 0 && (resumed < 0 || seen_ps < resumed)) resumed = seen_ps;
    end
    if (resumed < 0) @(posedge clk);
  end
  if (resumed < 0)
    lx_error($sformatf(
             "%s: no address accepted in %0d cycles after the acknowledge", what, SOLO_RESUME_LIMIT
             ));
  write_read_back(2'b01, 32 + solo_row % 16);
  solo_row++;
  wait_cycles(200);
endtask

// ---------------------------------------------------------------------------
// Drain held past its timeout
// ---------------------------------------------------------------------------
// The data of one accepted write per port is held back until the abort. The
// change must leave those writes queued, and they must land once released.
task automatic solo_drain_abort(int target);
  lx_axi_txn held [$];
  lx_axi_txn reads[$];
  lx_axi_txn txn;
  reg_write(SOLO, REG_TO_DRAIN, 32'(SOLO_TO_DRAIN));
  hold_write_data(SOLO, 1'b1);
  for (int port = 0; port < NUM_PORTS; port++) held.push_back(masters[SOLO][port].w_queue[0]);
  fork
    solo_abort(target, CAUSE_DRAIN_TIMEOUT, ST_DRAIN_TIMEOUT, "", "drain timeout");
    begin
      while (dvfs_ack[SOLO] !== 1'b1) @(posedge clk);
      wait_cycles(50);
      hold_write_data(SOLO, 1'b0);
    end
  join
  reg_write(SOLO, REG_TO_DRAIN, 32'(fws[SOLO].to_drain));
  wait_done(held, "held write");
  foreach (held[i]) begin
    txn       = new();
    txn.write = 1'b0;
    txn.id    = held[i].id;
    txn.addr  = held[i].addr;
    txn.size  = held[i].size;
    txn.len   = held[i].len;
    txn.burst = held[i].burst;
    masters[SOLO][i].push(txn);
    reads.push_back(txn);
  end
  wait_done(reads, "read of a held write");
endtask

// ---------------------------------------------------------------------------
// Failed undo
// ---------------------------------------------------------------------------
task automatic solo_fatal(int target, string expected, string what);
  bit        [31:0] state;
  bit               event_seen;
  bit               error_seen;
  longint           from_ps;
  longint           from_cycle;
  longint           accepts_before;
  longint           mrw_before;
  string            seen;
  lx_traffic        gen = new();
  gen.block_64   = 1'b1;
  gen.beyond_pct = 0;

  irq_only(SOLO, bit_mask(ST_CHG_ABORT) | bit_mask(ST_FATAL));
  from_ps    = lx_now();
  from_cycle = cycle;
  fork
    expect_change(SOLO, target, DVFS_ABORTED, CAUSE_FATAL);
    begin
      while (dvfs_ack[SOLO] !== 1'b1 && cycle - from_cycle <= CHANGE_LIMIT) @(posedge clk);
      wait_cycles(4);
      event_seen = irq_event[SOLO];
      error_seen = irq_error[SOLO];
    end
  join
  lx_cover("standalone_CAUSE_FATAL");
  stream_stop = 1'b1;
  if (!event_seen || !error_seen)
    lx_error($sformatf("%s: interrupt pins %b %b after the abort", what, event_seen, error_seen));
  reg_read(SOLO, REG_STATE, state);
  if (!state[8] || state[1])
    lx_error($sformatf("%s: STATE %08h, FATAL set and CHANGE_BUSY clear expected", what, state));
  expect_status(SOLO, ST_FATAL, 1'b1, what);
  expect_pins(SOLO, 1'b0, 1'b1, {what, ", CHG_ABORT cleared"});
  seen = handshakes_since(from_ps);
  if (seen != expected)
    lx_error($sformatf("%s: handshakes \"%s\", expected \"%s\"", what, seen, expected));

  // Admission stays stopped, firmware commands wait and requests are rejected
  accepts_before = masters[SOLO][0].ar_accepts;
  mrw_before     = cmd_count[SOLO][CMD_MRW];
  masters[SOLO][0].push(gen.make(1'b0));
  reg_write(SOLO, REG_MRCMD, 32'h8000_0000 | (32'h11 << 8) | 32'(FREE_MR));
  expect_change(SOLO, 0, DVFS_REJECTED, CAUSE_FATAL);
  for (int n = 0; n < 3000; n++) begin
    @(posedge clk);
    if (!in_self_refresh(chan_power[SOLO])) begin
      lx_error($sformatf("%s: channel left self-refresh (%s)", what, chan_power[SOLO].name()));
      break;
    end
  end
  if (masters[SOLO][0].ar_accepts != accepts_before)
    lx_error($sformatf("%s: address accepted after the fatal failure", what));
  if (cmd_count[SOLO][CMD_MRW] != mrw_before)
    lx_error($sformatf("%s: MRW issued after the fatal failure", what));
  reg_read(SOLO, REG_STATE, state);
  if (!state[9] || !state[8])
    lx_error($sformatf("%s: STATE %08h, FATAL and MR_BUSY expected", what, state));
  expect_status(SOLO, ST_DVFS_REJECT, 1'b1, what);

  // Reset ends it
  reset_dut();
  clear_plans();
  wait_cycles(4);
  bring_up(2'b01, 0);
  irq_restore(SOLO);
  solo_point = 0;
  check_point(2'b01, 0, {what, ", after reset"});
endtask

// ---------------------------------------------------------------------------
// dvfs_standalone_abort
// ---------------------------------------------------------------------------
task automatic solo_change(int target, string what);
  expect_change(SOLO, target, DVFS_DONE, CAUSE_NONE);
  solo_point = target;
  check_point(2'b01, target, what);
endtask

task automatic solo_read_window(lx_traffic gen);
  for (int row = 0; row < gen.row_count; row++)
    for (int bank = 0; bank < NUM_BANKS; bank++)
      for (int block = 0; block < gen.block_count; block++) begin
        lx_axi_txn txn = new();
        txn.write = 1'b0;
        txn.addr  = gen.block_address(row, bank, block);
        txn.size  = 3'd4;
        txn.len   = 8'd3;
        txn.burst = AXI_INCR;
        while (masters[SOLO][bank%NUM_PORTS].pending() >= 16) @(posedge clk);
        masters[SOLO][bank%NUM_PORTS].push(txn);
      end
  wait_idle(2'b01);
endtask

task automatic test_dvfs_standalone_abort();
  lx_traffic gen = dvfs_traffic();
  real       late_ns;
  fws[SOLO].to_handshake = SOLO_TO_HS;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  clear_plans();
  solo_watch     = 1'b1;
  trace_on[SOLO] = 1'b1;
  set_backpressure(SOLO, 90, 10);
  background(2'b01, gen);
  wait_cycles(500);
  solo_change(1, "slow-down before the aborts");

  // An acknowledge given 1.2 timeouts after the request, at point 1
  late_ns = 1.2 * SOLO_TO_HS * CLK_PERIOD_PS[1] / 1000.0;

  // Speed-up from point 1: voltage first, then the clock
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  solo_abort(0, CAUSE_PMIC_NACK, ST_PMIC_NACK, pmic_step(0), "PMIC nack on raise");
  u_pmic.push_answer(ANSWER_NONE, 0.0);
  solo_abort(0, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, pmic_step(0), "PMIC timeout on raise",
             TIMED_PMIC);
  u_pmic.push_answer(ANSWER_ACK, late_ns, 1'b1);
  solo_abort(0, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, {pmic_step(0), pmic_step(1)},
             "late PMIC acknowledge on raise", TIMED_PMIC);
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  solo_abort(0, CAUSE_CLK_NACK, ST_CLK_NACK, {pmic_step(0), clock_step(0), pmic_step(1)},
             "clock nack on speed-up");
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  solo_abort(0, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, {pmic_step(0), clock_step(0), pmic_step(1)},
             "clock timeout on speed-up", TIMED_CLOCK);

  // Slow-down from point 1: clock first, then the voltage
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  solo_abort(2, CAUSE_CLK_NACK, ST_CLK_NACK, clock_step(2), "clock nack on slow-down");
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  solo_abort(2, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, clock_step(2), "clock timeout on slow-down",
             TIMED_CLOCK);
  u_clkc.push_answer(ANSWER_ACK, late_ns, 1'b1);
  solo_abort(2, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, {clock_step(2), clock_step(1)},
             "late clock acknowledge on slow-down", TIMED_CLOCK);
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  solo_abort(2, CAUSE_PMIC_NACK, ST_PMIC_NACK, {clock_step(2), pmic_step(2), clock_step(1)},
             "PMIC nack on lower");
  u_pmic.push_answer(ANSWER_NONE, 0.0);
  solo_abort(2, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, {clock_step(2), pmic_step(2), clock_step(1)},
             "PMIC timeout on lower", TIMED_PMIC);

  // Drain timeout, then the instance still changes point
  solo_drain_abort(0);
  solo_change(0, "speed-up after the aborts");
  stream_stop = 1'b1;
  wait_idle(2'b01);
  solo_read_window(gen);

  // Slow-down: clock changed, voltage nack, the clock never returns
  background(2'b01, gen);
  wait_cycles(500);
  u_clkc.push_answer(ANSWER_ACK, 200.0);
  u_pmic.push_answer(ANSWER_NACK, 300.0);
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  solo_fatal(1, {clock_step(1), pmic_step(1), clock_step(0)},
             "clock timeout while undoing a slow-down");

  // Speed-up: voltage raised, clock nack, the voltage cannot be lowered again
  background(2'b01, gen);
  wait_cycles(500);
  solo_change(1, "slow-down after the first fatal failure");
  wait_cycles(300);
  u_pmic.push_answer(ANSWER_ACK, 300.0);
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  u_pmic.push_answer(ANSWER_NACK, 300.0);
  solo_fatal(0, {pmic_step(0), clock_step(0), pmic_step(1)}, "PMIC nack while undoing a raise");

  // Reset restores work
  background(2'b01, gen);
  wait_cycles(500);
  solo_change(2, "slow-down after the second fatal failure");
  solo_change(0, "speed-up after the second fatal failure");
  stream_stop = 1'b1;
  wait_idle(2'b01);
  write_read_back(2'b01, 60);
  solo_watch     = 1'b0;
  trace_on[SOLO] = 1'b0;
endtask
