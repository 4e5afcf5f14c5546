// =============================================================================
// lx_tests_dvfs_steps.svh : change steps, aborts, undo and reset
// =============================================================================

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------
function automatic void clear_plans();
  u_pmic.plans.delete();
  u_clkc.plans.delete();
endfunction

// Interrupt pins limited to the given status bits, all sticky bits cleared
task automatic irq_only(int inst, bit [31:0] bits);
  reg_write(inst, REG_IRQ_EVENT_MASK, bits & ST_EVENT_BITS);
  reg_write(inst, REG_IRQ_ERROR_MASK, bits & ST_ERROR_BITS);
  reg_write(inst, REG_IRQ_STATUS, 32'hffff_ffff);
  wait_cycles(4);
  if (irq_event[inst] !== 1'b0 || irq_error[inst] !== 1'b0)
    lx_error($sformatf(
             "i%0d interrupt pins %b %b with every status bit cleared",
             inst,
             irq_event[inst],
             irq_error[inst]
             ));
endtask

task automatic irq_restore(int inst);
  reg_write(inst, REG_IRQ_EVENT_MASK, ST_EVENT_BITS);
  reg_write(inst, REG_IRQ_ERROR_MASK, ST_ERROR_BITS);
endtask

task automatic expect_pins(int inst, bit event_level, bit error_level, string what);
  wait_cycles(4);
  if (irq_event[inst] !== event_level || irq_error[inst] !== error_level)
    lx_error($sformatf(
             "i%0d %s: irq_event_o %b irq_error_o %b, expected %b %b",
             inst,
             what,
             irq_event[inst],
             irq_error[inst],
             event_level,
             error_level
             ));
endtask

// Writes a few blocks on every port and reads them back, beside any traffic
task automatic wait_done(lx_axi_txn txns[$], string what);
  longint begin_cycle = cycle;
  foreach (txns[i]) begin
    while (txns[i].done_time < 0) begin
      @(posedge clk);
      if (cycle - begin_cycle > 100000) begin
        lx_error($sformatf("%s not finished: %s", what, txns[i].describe()));
        return;
      end
    end
  end
endtask

task automatic write_read_back(bit [NUM_INST-1:0] which, int row);
  lx_traffic gen = new();
  lx_axi_txn txn;
  lx_axi_txn sent        [$];
  gen.random_strobe_pct = 0;
  for (int pass = 0; pass < 2; pass++) begin
    sent.delete();
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (!which[inst]) continue;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int block = 0; block < 2; block++) begin
          txn       = new();
          txn.write = (pass == 0);
          txn.id    = AXI_ID_W'(port);
          txn.addr  = gen.block_address(row, 2 * port + block, 28 + block);
          txn.size  = 3'd4;
          txn.len   = 8'd3;
          txn.burst = AXI_INCR;
          if (txn.write) gen.fill(txn);
          masters[inst][port].push(txn);
          sent.push_back(txn);
        end
      end
    end
    wait_done(sent, pass == 0 ? "read-back write" : "read-back read");
  end
endtask

function automatic int chan_errors_of(int inst);
  return int'(chan_errors[inst]);
endfunction

// Point of the running clock
function automatic int clock_point();
  return point_of_period(period_ps);
endfunction

// ---------------------------------------------------------------------------
// dvfs_fatal
// ---------------------------------------------------------------------------
// The undo of a completed handshake fails, so both instances must stay in
// self-refresh with admission stopped until reset.
task automatic fatal_hold(string what);
  bit        [31:0] state;
  bit        [31:0] data;
  longint           accepts_before[NUM_INST];
  longint           mrw_before    [NUM_INST];
  lx_traffic        gen = new();
  gen.block_64   = 1'b1;
  gen.beyond_pct = 0;

  for (int inst = 0; inst < NUM_INST; inst++) begin
    reg_read(inst, REG_STATE, state);
    if (!state[8]) lx_error($sformatf("%s: i%0d STATE.FATAL clear, STATE %08h", what, inst, state));
    if (inst == LEADER && state[1])
      lx_error($sformatf("%s: leader STATE.CHANGE_BUSY still set, STATE %08h", what, state));
  end
  expect_status(LEADER, ST_FATAL, 1'b1, what);
  expect_pins(LEADER, 1'b0, 1'b1, what);
  if (peer_req[LEADER] !== 1'b1 || peer_cmd[LEADER] !== 2'd3)
    lx_error($sformatf(
             "%s: leader peer_req %b peer_cmd %0d, fatal held expected",
             what,
             peer_req[LEADER],
             peer_cmd[LEADER]
             ));

  // Admission stays stopped and firmware commands are held
  for (int inst = 0; inst < NUM_INST; inst++) begin
    accepts_before[inst] = masters[inst][0].ar_accepts;
    mrw_before[inst]     = cmd_count[inst][CMD_MRW];
    masters[inst][0].push(gen.make(1'b0));
  end
  reg_write(LEADER, REG_MRCMD, 32'h8000_0000 | (32'h11 << 8) | 32'(FREE_MR));
  expect_change(LEADER, 0, DVFS_REJECTED, CAUSE_FATAL);
  expect_change(FOLLOWER, 0, DVFS_REJECTED, CAUSE_FOLLOWER);
  for (int n = 0; n < 3000; n++) begin
    @(posedge clk);
    for (int inst = 0; inst < NUM_INST; inst++)
    if (!in_self_refresh(chan_power[inst])) begin
      lx_error($sformatf(
               "%s: i%0d channel left self-refresh (%s)", what, inst, chan_power[inst].name()));
      n = 3000;
    end
  end
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (masters[inst][0].ar_accepts != accepts_before[inst])
      lx_error($sformatf("%s: i%0d accepted an address after the fatal failure", what, inst));
    if (cmd_count[inst][CMD_MRW] != mrw_before[inst])
      lx_error($sformatf("%s: i%0d issued MRW after the fatal failure", what, inst));
  end
  reg_read(LEADER, REG_STATE, state);
  if (!state[9]) lx_error($sformatf("%s: firmware MRW not held, STATE %08h", what, state));
  expect_status(LEADER, ST_DVFS_REJECT, 1'b1, what);
endtask

task automatic fatal_case(int from_point, int target, bit undo_clock, string what);
  start_pair(1000, 20000, 20000);
  clear_plans();
  park_watch = 1'b1;
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);
  if (from_point != 0) expect_change(LEADER, from_point, DVFS_DONE, CAUSE_NONE);
  wait_cycles(300);

  // Speed-up: voltage raised, clock nack, the voltage cannot be lowered again.
  // Slow-down: clock changed, voltage nack, the clock never returns.
  if (undo_clock) begin
    u_clkc.push_answer(ANSWER_ACK, 200.0);
    u_pmic.push_answer(ANSWER_NACK, 300.0);
    u_clkc.push_answer(ANSWER_NONE, 0.0);
  end else begin
    u_pmic.push_answer(ANSWER_ACK, 300.0);
    u_clkc.push_answer(ANSWER_NACK, 100.0);
    u_pmic.push_answer(ANSWER_NACK, 300.0);
  end
  irq_only(LEADER, bit_mask(ST_CHG_ABORT) | bit_mask(ST_FATAL));
  expect_change(LEADER, target, DVFS_ABORTED, CAUSE_FATAL);
  lx_cover($sformatf("fatal_%0d_to_%0d", from_point, target));
  stream_stop = 1'b1;
  fatal_hold(what);

  // Reset ends it, and the pair works again
  reset_dut();
  clear_plans();
  wait_cycles(4);
  bring_up(2'b11, 0);
  check_point(2'b11, 0, {what, ", after reset"});
  background(2'b11, dvfs_traffic());
  wait_cycles(800);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  stop_background(2'b11);
  write_read_back(2'b11, 9);
  check_point(2'b11, 0, {what, ", changes after reset"});
endtask

task automatic test_dvfs_fatal();
  fatal_case(1, 0, 1'b0, "PMIC nack while undoing a raise");
  fatal_case(0, 1, 1'b1, "clock timeout while undoing a slow-down");
endtask

// ---------------------------------------------------------------------------
// dvfs_abort_steps
// ---------------------------------------------------------------------------
// Aborts that the other abort test leaves out, each with the interrupt pins
// limited to the abort bits and data read back afterwards.
task automatic abort_step(int point, int old_point, lx_cause_e cause, int status_bit, string what);
  bit event_seen;
  bit error_seen;
  irq_only(LEADER, bit_mask(ST_CHG_ABORT) | bit_mask(status_bit));
  fork
    expect_change(LEADER, point, DVFS_ABORTED, cause);
    begin
      while (dvfs_ack[LEADER] !== 1'b1) @(posedge clk);
      wait_cycles(4);
      event_seen = irq_event[LEADER];
      error_seen = irq_error[LEADER];
    end
  join
  if (!event_seen || !error_seen)
    lx_error($sformatf("%s: interrupt pins %b %b after the abort", what, event_seen, error_seen));
  check_point(2'b11, old_point, what);
  expect_status(LEADER, status_bit, 1'b1, what);
  expect_pins(LEADER, 1'b0, 1'b1, {what, ", CHG_ABORT cleared"});
  clear_status(LEADER, bit_mask(status_bit));
  expect_pins(LEADER, 1'b0, 1'b0, {what, ", cause cleared"});
  irq_restore(LEADER);
  write_read_back(2'b11, 10 + status_bit);
  wait_cycles(200);
endtask

task automatic test_dvfs_abort_steps();
  real handshake_ns;
  start_pair(1000, 4000, 20000);
  park_watch = 1'b1;
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);

  // Slow-down from point 1: the clock goes first, the voltage after it
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  abort_step(2, 1, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, "clock timeout on slow-down");
  u_pmic.push_answer(ANSWER_NONE, 0.0);
  abort_step(2, 1, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, "PMIC timeout on lower");
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  abort_step(3, 1, CAUSE_PMIC_NACK, ST_PMIC_NACK, "PMIC nack on lower");

  // Speed-up from point 1 to 0: the voltage goes first
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  abort_step(0, 1, CAUSE_PMIC_NACK, ST_PMIC_NACK, "PMIC nack on raise");
  u_pmic.push_answer(ANSWER_NONE, 0.0);
  abort_step(0, 1, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, "PMIC timeout on raise");
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  abort_step(0, 1, CAUSE_CLK_NACK, ST_CLK_NACK, "clock nack on speed-up");
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  abort_step(0, 1, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, "clock timeout on speed-up");

  // A clock acknowledge after the timeout counts as done and is undone
  handshake_ns = 1.2 * 1000.0 * CLK_PERIOD_PS[1] / 1000.0;
  u_clkc.push_answer(ANSWER_ACK, handshake_ns, 1'b1);
  abort_step(2, 1, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, "late clock acknowledge on slow-down");

  // Drain timeout on the leader and peer timeout, each at point 1
  reg_write(LEADER, REG_TO_DRAIN, 32'd1500);
  hold_write_data(LEADER, 1'b1);
  fork
    abort_step(2, 1, CAUSE_DRAIN_TIMEOUT, ST_DRAIN_TIMEOUT, "drain timeout at point 1");
    begin
      while (dvfs_ack[LEADER] !== 1'b1) @(posedge clk);
      hold_write_data(LEADER, 1'b0);
    end
  join
  reg_write(LEADER, REG_TO_DRAIN, 32'd20000);
  hold_write_data(FOLLOWER, 1'b1);
  fork
    abort_step(0, 1, CAUSE_PEER_TIMEOUT, ST_PEER_TIMEOUT, "peer timeout at point 1");
    begin
      while (dvfs_ack[LEADER] !== 1'b1) @(posedge clk);
      hold_write_data(FOLLOWER, 1'b0);
    end
  join

  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 0, "change after the aborts");
  stop_background(2'b11);
endtask

// ---------------------------------------------------------------------------
// dvfs_edit_abort
// ---------------------------------------------------------------------------
// The running point's shadow table gets wrong delay codes and a tRCD too
// short for its clock. An abort must not load it, because the channel model
// then corrupts every read and flags every ACT to RD gap.
task automatic edit_shadow(int point, int code_point, int rcd);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    reg_write(inst, fws[inst].table_address(point, 4 * TIX_RCD), 32'(rcd));
    for (int index = 0; index < NUM_DLY; index++)
    reg_write(inst, fws[inst].table_address(point, int'(TAB_DLY) + 4 * index),
              32'(DLY_CODE[code_point][index]));
  end
endtask

task automatic restore_shadow(int point);
  for (int inst = 0; inst < NUM_INST; inst++) fws[inst].write_table(point);
endtask

function automatic void check_codes(int point, string what);
  for (int index = 0; index < NUM_DLY; index++) begin
    if (g_inst[0].u_chan.peek_dly(
            index
        ) != DLY_CODE[point][index] || g_inst[1].u_chan.peek_dly(
            index
        ) != DLY_CODE[point][index])
      lx_error($sformatf(
               "%s: delay code %0d is %02h and %02h, point %0d has %02h",
               what,
               index,
               g_inst[0].u_chan.peek_dly(
                   index
               ),
               g_inst[1].u_chan.peek_dly(
                   index
               ),
               point,
               DLY_CODE[point][index]
               ));
  end
endfunction

task automatic test_dvfs_edit_abort();
  int errors_before;
  start_pair(1000, 4000, 20000);
  park_watch = 1'b1;
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  write_read_back(2'b11, 20);
  errors_before = chan_errors_of(LEADER) + chan_errors_of(FOLLOWER);

  edit_shadow(1, 2, 4);
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  abort_case(0, 1, CAUSE_PMIC_NACK, ST_PMIC_NACK, "PMIC nack after a shadow edit");
  check_codes(1, "after the PMIC nack");
  write_read_back(2'b11, 21);
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  abort_case(2, 1, CAUSE_CLK_NACK, ST_CLK_NACK, "clock nack after a shadow edit");
  check_codes(1, "after the clock nack");
  write_read_back(2'b11, 22);
  wait_cycles(1000);
  if (chan_errors_of(LEADER) + chan_errors_of(FOLLOWER) != errors_before)
    lx_error("channel rule violations after aborts with an edited shadow table");

  // The edit is undone before the point is loaded again
  restore_shadow(1);
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  check_codes(0, "change after the aborts");
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_codes(1, "return to point 1");
  stop_background(2'b11);
  write_read_back(2'b11, 23);
endtask

// ---------------------------------------------------------------------------
// dvfs_current
// ---------------------------------------------------------------------------
// A change to the running point applies an edited shadow table and
// alternates the set point, with no PMIC or clock handshake.
localparam int EDIT_PRE_INDEX = 5;
localparam logic [MR_W-1:0] EDIT_PRE_VALUE = 8'h77;
localparam int EDIT_RCD = 40;

task automatic current_change(int point, string what);
  logic        fsp_before  [NUM_INST];
  int          pmic_before;
  int          clkc_before;
  bit   [31:0] state;
  for (int inst = 0; inst < NUM_INST; inst++) fsp_before[inst] = chan_fsp_op[inst];
  pmic_before = u_pmic.request_count();
  clkc_before = u_clkc.request_count();
  expect_change(LEADER, point, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, point, what);
  if (u_pmic.request_count() != pmic_before || u_clkc.request_count() != clkc_before)
    lx_error($sformatf("%s: PMIC or clock requested in a change to the current point", what));
  for (int inst = 0; inst < NUM_INST; inst++) begin
    reg_read(inst, REG_STATE, state);
    if (chan_fsp_op[inst] == fsp_before[inst])
      lx_error($sformatf("%s: i%0d operating set point stayed %0d", what, inst, chan_fsp_op[inst]));
    if (chan_fsp_wr[inst] != chan_fsp_op[inst] || state[4] != chan_fsp_op[inst] ||
        state[5] != chan_fsp_op[inst])
      lx_error($sformatf(
               "%s: i%0d set points op %0d wr %0d at the channel, STATE %08h",
               what,
               inst,
               chan_fsp_op[inst],
               chan_fsp_wr[inst],
               state
               ));
  end
endtask

function automatic int min_rcd_gap(int inst, longint from_ps);
  longint act_ps          [NUM_BANKS];
  int     gap;
  int     least = 1 << 30;
  foreach (act_ps[bank]) act_ps[bank] = -1;
  foreach (trace[inst][i]) begin
    if (trace[inst][i].time_ps < from_ps) continue;
    if (trace[inst][i].cmd == CMD_ACT) act_ps[trace[inst][i].bank] = trace[inst][i].time_ps;
    if ((trace[inst][i].cmd == CMD_RD || trace[inst][i].cmd == CMD_WR) &&
        act_ps[trace[inst][i].bank] >= 0) begin
      gap = int'((real'(trace[inst][i].time_ps - act_ps[trace[inst][i].bank]) + 1.0) /
                 (real'(TCK_PS[0])));
      if (gap < least) least = gap;
      act_ps[trace[inst][i].bank] = -1;
    end
  end
  return least;
endfunction

task automatic test_dvfs_current();
  int     before_gap[NUM_INST];
  longint edit_ps;
  start_pair();
  park_watch = 1'b1;
  set_backpressure(LEADER, 95, 5);
  set_backpressure(FOLLOWER, 95, 5);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    trace[inst].delete();
    trace_on[inst] = 1'b1;
  end
  background(2'b11, dvfs_traffic(), 16);
  wait_cycles(500);
  current_change(0, "first change to point 0");
  current_change(0, "second change to point 0");
  for (int inst = 0; inst < NUM_INST; inst++) before_gap[inst] = min_rcd_gap(inst, 0);

  // Edited shadow of the running point
  g_inst[0].u_chan.set_mr_check(1'b0);
  g_inst[1].u_chan.set_mr_check(1'b0);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    reg_write(inst, fws[inst].table_address(0, int'(TAB_PRE_MR) + 4 * EDIT_PRE_INDEX), {
              16'h0, EDIT_PRE_VALUE, PRE_ADDR[EDIT_PRE_INDEX]});
    reg_write(inst, fws[inst].table_address(0, 4 * TIX_RCD), 32'(EDIT_RCD));
  end
  current_change(0, "change to point 0 with an edited table");
  edit_ps = lx_now();
  wait_cycles(3000);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    int              after_gap = min_rcd_gap(inst, edit_ps);
    logic [MR_W-1:0] value;
    value = (inst == LEADER) ? g_inst[0].u_chan.peek_mr(chan_fsp_op[0], PRE_ADDR[EDIT_PRE_INDEX]) :
        g_inst[1].u_chan.peek_mr(chan_fsp_op[1], PRE_ADDR[EDIT_PRE_INDEX]);
    $display("dvfs_current: i%0d least ACT to column gap %0d CK before the edit, %0d after", inst,
             before_gap[inst], after_gap);
    if (value != EDIT_PRE_VALUE)
      lx_error($sformatf(
               "i%0d MR%0d of the operating set is %02h after the edit, %02h expected",
               inst,
               PRE_ADDR[EDIT_PRE_INDEX],
               value,
               EDIT_PRE_VALUE
               ));
    if (after_gap < EDIT_RCD || after_gap == (1 << 30))
      lx_error($sformatf(
               "i%0d ACT to column gap %0d CK after the edit, tRCD %0d", inst, after_gap, EDIT_RCD
               ));
    if (before_gap[inst] >= EDIT_RCD)
      lx_error($sformatf("i%0d no ACT to column gap below %0d CK before the edit", inst, EDIT_RCD));
  end

  // Back to the team's table
  restore_shadow(0);
  current_change(0, "change to point 0 with the table restored");
  g_inst[0].u_chan.set_mr_check(1'b1);
  g_inst[1].u_chan.set_mr_check(1'b1);
  expect_change(LEADER, 2, DVFS_DONE, CAUSE_NONE);
  current_change(2, "change to point 2 at point 2");
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  stop_background(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) trace_on[inst] = 1'b0;
endtask

// ---------------------------------------------------------------------------
// dvfs_peer
// ---------------------------------------------------------------------------
// A parked follower keeps no timeout of its own, so a ramp longer than
// every peer timeout still completes. A new change right after an abort
// must not match the follower's park of the aborted one.
bit peer_watch_stop;
int park_breaks;

// The channel's power state lags the park by a cycle or two, so only the
// park itself is watched here. The handshake monitor checks the power states.
task automatic watch_follower_parked();
  bit parked = 1'b0;
  while (!peer_watch_stop) begin
    @(posedge clk);
    if (peer_req[LEADER] !== 1'b1 || peer_cmd[LEADER] != 2'd0) parked = 1'b0;
    else if (peer_park[FOLLOWER] === 1'b1 && peer_tag[FOLLOWER] === peer_tag[LEADER]) parked = 1'b1;
    else if (parked) begin
      $display("dvfs_peer: follower park fell at %0d ps before go", lx_now());
      park_breaks++;
      parked = 1'b0;
    end
  end
endtask

task automatic test_dvfs_peer();
  start_pair(200000, 1500, 20000);
  park_watch = 1'b1;
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);

  // Ramps of 40 us against a peer timeout of 1,500 cycles, 30 us at 50 MHz
  peer_watch_stop = 1'b0;
  park_breaks     = 0;
  fork
    watch_follower_parked();
  join_none
  u_pmic.set_default(ANSWER_ACK, 40000.0);
  u_clkc.set_default(ANSWER_ACK, 40000.0);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 1, "slow-down with a long ramp");
  expect_change(LEADER, 3, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 3, "slow-down to point 3 with a long ramp");
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 0, "speed-up with a long ramp");
  u_pmic.set_default(ANSWER_ACK, 2000.0);
  u_clkc.set_default(ANSWER_ACK, 500.0);
  peer_watch_stop = 1'b1;
  wait_cycles(2);
  if (park_breaks != 0)
    lx_error($sformatf("follower left its park %0d times before go", park_breaks));

  // A new change at once after each kind of abort
  reg_write(LEADER, REG_TO_PEER, 32'd4000);
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  expect_change(LEADER, 1, DVFS_ABORTED, CAUSE_PMIC_NACK);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 1, "change right after a PMIC nack");
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  expect_change(LEADER, 0, DVFS_ABORTED, CAUSE_CLK_NACK);
  expect_change(LEADER, 2, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 2, "change right after a clock nack");
  hold_write_data(FOLLOWER, 1'b1);
  fork
    expect_change(LEADER, 0, DVFS_ABORTED, CAUSE_PEER_TIMEOUT);
    begin
      while (dvfs_ack[LEADER] !== 1'b1) @(posedge clk);
      wait_cycles(30);
      hold_write_data(FOLLOWER, 1'b0);
    end
  join
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 0, "change right after a peer timeout");
  clear_status(LEADER, bit_mask(ST_PMIC_NACK) | bit_mask(ST_CLK_NACK) | bit_mask(ST_PEER_TIMEOUT));
  stop_background(2'b11);
  write_read_back(2'b11, 30);
endtask

// ---------------------------------------------------------------------------
// dvfs_park_abort
// ---------------------------------------------------------------------------
// The leader cannot drain and aborts at its drain timeout. Sweeping the
// timeout lands the abort in each state of the follower before its park.
typedef enum int {
  FSTATE_DRAIN,
  FSTATE_PRECHARGE,
  FSTATE_CATCHUP,
  FSTATE_PRESTAGE,
  FSTATE_PARKING,
  FSTATE_PARKED
} fstate_e;

int fstate_seen[fstate_e];

function automatic fstate_e follower_state(longint start_ps, longint abort_ps, longint park_ps);
  fstate_e state = FSTATE_DRAIN;
  if (park_ps >= 0 && park_ps < abort_ps) return FSTATE_PARKED;
  foreach (trace[FOLLOWER][i]) begin
    if (trace[FOLLOWER][i].time_ps < start_ps) continue;
    if (trace[FOLLOWER][i].time_ps >= abort_ps) break;
    case (trace[FOLLOWER][i].cmd)
      CMD_PREA:  if (state == FSTATE_DRAIN) state = FSTATE_PRECHARGE;
      CMD_REFAB: if (state == FSTATE_PRECHARGE) state = FSTATE_CATCHUP;
      CMD_MRW:   if (state != FSTATE_PARKING) state = FSTATE_PRESTAGE;
      CMD_SRE:   state = FSTATE_PARKING;
      default:   ;
    endcase
  end
  return state;
endfunction

// Releases the follower's held write data, so that its drain ends at once
function automatic void release_follower_data();
  for (int port = 0; port < NUM_PORTS; port++) masters[FOLLOWER][port].w_idle_pct = 0;
endfunction

// First follower command of a kind at or after a time, -1 when there is none
function automatic longint follower_command_ps(lx_cmd_e cmd, longint from_ps);
  foreach (trace[FOLLOWER][i])
  if (trace[FOLLOWER][i].time_ps >= from_ps && trace[FOLLOWER][i].cmd == cmd)
    return trace[FOLLOWER][i].time_ps;
  return -1;
endfunction

function automatic string cycles_after(longint time_ps, longint start_ps);
  if (time_ps < 0) return "none";
  return $sformatf("%0.2f", real'(time_ps - start_ps) / real'(CLK_PERIOD_PS[0]));
endfunction

// ---------------------------------------------------------------------------
// SRE after the abort
// ---------------------------------------------------------------------------
// An abort is taken once the sequence command in progress has been issued,
// and a pending SRE is withdrawn. An SRE issued before the abort reached the
// follower leaves the pins no later than the follower's shortest reaction
// from a peer input to a command, which is measured as the time from peer_req
// to its PREA in completed changes with the follower idle. The idle follower
// pulls refresh in, and a REFPB holds PREA off for tRFCpb, so the measurement
// waits until the debt has reached the pull-in limit. One cycle more is
// allowed for the slot phase. A later SRE was still pending at the abort.
// The test cannot tell an SRE taken in the cycles in which the abort crosses
// the follower's input stage.
longint follower_reaction_ps = -1;
int     late_sre_count = 0;

task automatic measure_follower_reaction(int target);
  longint start_ps = -1;
  longint prea_ps;
  trace[FOLLOWER].delete();
  trace_on[FOLLOWER] = 1'b1;
  fork
    expect_change(LEADER, target, DVFS_DONE, CAUSE_NONE);
    while (start_ps < 0) begin
      @(posedge clk);
      if (peer_req[LEADER] === 1'b1) start_ps = lx_now();
    end
  join
  trace_on[FOLLOWER] = 1'b0;
  prea_ps = follower_command_ps(CMD_PREA, start_ps);
  if (prea_ps < 0) begin
    lx_error($sformatf("no follower PREA in a completed change to point %0d", target));
    return;
  end
  $display("dvfs_park_abort: follower PREA %s cycles after peer_req", cycles_after(prea_ps, start_ps
           ));
  if (follower_reaction_ps < 0 || prea_ps - start_ps < follower_reaction_ps)
    follower_reaction_ps = prea_ps - start_ps;
endtask

// Classifies an SRE that follows the abort, and fails one that was pending
function automatic fstate_e judge_late_sre(fstate_e state, longint abort_ps, string what);
  longint sre_ps;
  longint bound_ps;
  if (state == FSTATE_PARKING || state == FSTATE_PARKED) return state;
  sre_ps = follower_command_ps(CMD_SRE, abort_ps);
  if (sre_ps < 0) return state;
  bound_ps = follower_reaction_ps + CLK_PERIOD_PS[0];
  if (follower_reaction_ps >= 0 && sre_ps - abort_ps <= bound_ps) begin
    lx_cover("follower_sre_issued_at_abort");
    return FSTATE_PARKING;
  end
  late_sre_count++;
  lx_error($sformatf(
           "%s: follower SRE %s cycles after the abort, later than an SRE issued before it (%s cycles), so a pending SRE was not withdrawn",
           what,
           cycles_after(sre_ps, abort_ps),
           cycles_after(bound_ps, 0)
           ));
  return state;
endfunction

// With follower_hold at zero or more, the follower holds the write data of one
// accepted AW per port until follower_hold cycles after peer_req rises.
task automatic follower_abort_case(int to_drain, bit loaded, output fstate_e state,
                                   input int follower_hold = -1);
  longint        start_ps = -1;
  longint        start_cycle = -1;
  longint        abort_ps = -1;
  longint        park_ps = -1;
  int            sp_writes = 0;
  int            errors_before;
  logic          fsp_before;
  bit     [31:0] state_reg;
  string         what;
  string         suffix;

  reg_write(LEADER, REG_TO_DRAIN, 32'(to_drain));
  hold_write_data(LEADER, 1'b1);
  if (follower_hold >= 0) hold_write_data(FOLLOWER, 1'b1);
  fsp_before    = chan_fsp_op[FOLLOWER];
  errors_before = chan_errors_of(FOLLOWER);
  trace[FOLLOWER].delete();
  trace_on[FOLLOWER] = 1'b1;
  fork
    expect_change(LEADER, 1, DVFS_ABORTED, CAUSE_DRAIN_TIMEOUT);
    while (dvfs_ack[LEADER] !== 1'b1) begin
      @(posedge clk);
      if (start_ps < 0 && peer_req[LEADER] === 1'b1) begin
        start_ps    = lx_now();
        start_cycle = cycle;
      end
      if (follower_hold >= 0 && start_cycle >= 0 && cycle - start_cycle == follower_hold)
        release_follower_data();
      if (abort_ps < 0 && start_ps >= 0 && (peer_req[LEADER] !== 1'b1 || peer_cmd[LEADER] == 2'd2))
        abort_ps = lx_now();
      if (park_ps < 0 && peer_park[FOLLOWER] === 1'b1) park_ps = lx_now();
    end
  join
  hold_write_data(LEADER, 1'b0);
  if (follower_hold >= 0) hold_write_data(FOLLOWER, 1'b0);
  wait_idle(2'b11);
  wait_cycles(100);
  trace_on[FOLLOWER] = 1'b0;
  if (start_ps < 0) begin
    $display("dvfs_park_abort: drain timeout %0d ended the change before peer_req rose", to_drain);
    state = FSTATE_DRAIN;
    clear_status(LEADER, bit_mask(ST_DRAIN_TIMEOUT));
    return;
  end
  if (abort_ps < 0) begin
    lx_error($sformatf("leader drain timeout %0d: follower never saw the change end", to_drain));
    state = FSTATE_DRAIN;
    return;
  end
  state = follower_state(start_ps, abort_ps, park_ps);
  state = judge_late_sre(state, abort_ps, $sformatf(
                         "leader abort at drain timeout %0d, follower hold %0d",
                         to_drain,
                         follower_hold
                         ));
  what = $sformatf("leader abort at drain timeout %0d, follower %s", to_drain, state.name());
  fstate_seen[state]++;
  suffix = "";
  if (loaded) suffix = "_loaded";
  else if (follower_hold >= 0) suffix = "_held";
  lx_cover({"follower_abort_", state.name(), suffix});
  $display(
      "dvfs_park_abort: drain timeout %0d, follower hold %0d: cycles after peer_req abort %s, follower SRE %s, PDE %s, park %s, %s",
      to_drain, follower_hold, cycles_after(abort_ps, start_ps),
      cycles_after(follower_command_ps(CMD_SRE, start_ps), start_ps),
      cycles_after(follower_command_ps(CMD_PDE, start_ps), start_ps),
      cycles_after(park_ps, start_ps), state.name());

  // The descriptor is rewritten only when pre-staging had begun. A pre-stage
  // write selects the inactive set for writing, and a write-back selects the
  // active set twice, so the data tells the two apart.
  foreach (trace[FOLLOWER][i]) begin
    if (trace[FOLLOWER][i].time_ps < start_ps || trace[FOLLOWER][i].cmd != CMD_MRW) continue;
    if (trace[FOLLOWER][i].mr_addr == int'(SP_ADDR)) begin
      bit write_select = trace[FOLLOWER][i].mr_data[SP_WR_BIT];
      bit op_select = trace[FOLLOWER][i].mr_data[SP_OP_BIT];
      if (sp_writes == 0 && write_select == op_select)
        lx_error($sformatf(
                 "%s: descriptor written back at %0d ps, though pre-staging had not begun",
                 what,
                 trace[FOLLOWER][i].time_ps
                 ));
      sp_writes++;
    end else if (sp_writes == 0) begin
      lx_error($sformatf(
               "%s: MR%0d written before the pre-stage descriptor write",
               what,
               trace[FOLLOWER][i].mr_addr
               ));
    end
  end
  if (sp_writes == 1)
    lx_error($sformatf("%s: descriptor not written back after an aborted pre-stage", what));
  if (chan_fsp_op[FOLLOWER] != fsp_before || chan_fsp_wr[FOLLOWER] != fsp_before)
    lx_error($sformatf(
             "%s: follower set points op %0d wr %0d, %0d before",
             what,
             chan_fsp_op[FOLLOWER],
             chan_fsp_wr[FOLLOWER],
             fsp_before
             ));
  if (chan_errors_of(FOLLOWER) != errors_before)
    lx_error($sformatf(
             "%s: %0d channel rule violations on the follower",
             what,
             chan_errors_of(
                 FOLLOWER
             ) - errors_before
             ));
  reg_read(FOLLOWER, REG_STATE, state_reg);
  if (state_reg[1] || state_reg[8] || state_reg[3:2] != 2'd0)
    lx_error($sformatf("%s: follower STATE %08h", what, state_reg));
  clear_status(LEADER, bit_mask(ST_DRAIN_TIMEOUT));
endtask

task automatic test_dvfs_park_abort();
  fstate_e   state;
  lx_traffic heavy = new();
  longint    stalls_before;
  int        parked_at = 0;
  int        hold;
  start_pair(4000, 20000, 20000);
  error_limit = 400;

  // Follower reaction time
  begin
    longint begin_cycle = cycle;
    while (chan_debt[FOLLOWER] > -fws[FOLLOWER].ref_pullin + DEBT_SLACK && cycle - begin_cycle < 20000)
      @(posedge clk);
    if (chan_debt[FOLLOWER] > -fws[FOLLOWER].ref_pullin + DEBT_SLACK)
      lx_error($sformatf("follower debt %0d, pull-in limit not reached", chan_debt[FOLLOWER]));
  end
  for (int change = 0; change < 8; change++) measure_follower_reaction(change % 2 == 0 ? 1 : 0);
  $display("dvfs_park_abort: shortest follower reaction %s cycles", cycles_after(
           follower_reaction_ps, 0));

  // Idle follower, abort swept over its whole sequence
  for (int to_drain = 1; to_drain < 200; to_drain++) begin
    follower_abort_case(to_drain, 1'b0, state);
    write_read_back(2'b10, 40 + to_drain % 8);
    parked_at = to_drain;
    if (state == FSTATE_PARKED) break;
  end

  // Follower drain swept against a fixed abort
  // The stretch from the follower's SRE to its park lasts about one cycle,
  // and a refresh in flight at the start moves the follower's sequence by
  // tens of cycles from case to case. Holding the follower's own write data
  // for a swept time gives many more tries at that stretch.
  for (hold = 0; hold < 160; hold++) begin
    follower_abort_case(parked_at + 80, 1'b0, state, hold);
    write_read_back(2'b10, 40 + hold % 8);
    if (fstate_seen.exists(FSTATE_PARKING) && state == FSTATE_DRAIN) break;
  end

  // Both instances loaded, the follower's queue full at the abort
  heavy.block_64    = 1'b0;
  heavy.max_len     = 15;
  heavy.narrow_pct  = 0;
  heavy.fixed_pct   = 0;
  heavy.wrap_pct    = 0;
  heavy.row_count   = 64;
  heavy.block_count = 32;
  heavy.beyond_pct  = 0;
  set_backpressure(LEADER, 100, 0);
  set_backpressure(FOLLOWER, 100, 0);
  for (int round = 0; round < 24; round++) begin
    background(2'b11, heavy, 24);
    wait_cycles(400);
    stalls_before = 0;
    for (int port = 0; port < NUM_PORTS; port++)
    stalls_before += masters[FOLLOWER][port].address_stalls;
    wait_cycles(100);
    for (int port = 0; port < NUM_PORTS; port++)
    stalls_before -= masters[FOLLOWER][port].address_stalls;
    if (round == 0 && stalls_before == 0)
      lx_error("follower ports not stalled before the abort, queue not full");
    fork
      follower_abort_case(4 + 25 * round, 1'b1, state);
      begin
        while (dvfs_ack[LEADER] !== 1'b1) @(posedge clk);
        stream_stop = 1'b1;
      end
    join
    wait_idle(2'b11);
  end
  reg_write(LEADER, REG_TO_DRAIN, 32'd20000);
  expect_change(LEADER, 2, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 2, "change after the follower aborts");
  write_read_back(2'b11, 50);

  foreach (fstate_seen[state_key])
    $display(
        "dvfs_park_abort: follower %s at the abort in %0d cases",
        state_key.name(),
        fstate_seen[state_key]
    );
  $display("dvfs_park_abort: %0d pending SRE not withdrawn", late_sre_count);
  for (int kind = int'(FSTATE_DRAIN); kind <= int'(FSTATE_PARKING); kind++) begin
    fstate_e wanted = fstate_e'(kind);
    if (wanted == FSTATE_CATCHUP) continue;
    if (!fstate_seen.exists(wanted))
      lx_error($sformatf("no abort reached the follower in state %s", wanted.name()));
  end
endtask

// ---------------------------------------------------------------------------
// dvfs_reset_steps
// ---------------------------------------------------------------------------
// Reset lands in each step of a change under load. Every unit returns to its
// reset state, which the reset monitor checks, and the pair then works again.
typedef enum int {
  STEP_DRAIN,
  STEP_PRECHARGE,
  STEP_PRESTAGE,
  STEP_SELF_REFRESH,
  STEP_PARK,
  STEP_RAISE,
  STEP_CLOCK_UP,
  STEP_CLOCK_DOWN,
  STEP_CLOCK_CHANGED,
  STEP_LOWER,
  STEP_GO,
  STEP_EXIT,
  STEP_SWITCH_LIST,
  STEP_FC,
  STEP_RESUME
} reset_step_e;

// Commands of the leader's channel since the request, scanned as they come
typedef struct {
  int scanned;
  bit go;
  bit prea;
  bit prestage;
  bit sre;
  bit exit;
  bit switch_list;
  bit final_write;
} step_scan_t;

function automatic bit step_reached(reset_step_e step, ref step_scan_t scan);
  if (peer_cmd[LEADER] == 2'd1) scan.go = 1'b1;
  while (scan.scanned < trace[LEADER].size()) begin
    cmd_rec_t rec = trace[LEADER][scan.scanned];
    scan.scanned++;
    case (rec.cmd)
      CMD_PREA: if (!scan.go) scan.prea = 1'b1;
      CMD_MRW:
      if (!scan.go && scan.prea) scan.prestage = 1'b1;
      else if (scan.go && rec.mr_addr == int'(SP_ADDR)) scan.final_write = 1'b1;
      else if (scan.go) scan.switch_list = 1'b1;
      CMD_SRE: if (!scan.go) scan.sre = 1'b1;
      CMD_PDX: if (scan.go) scan.exit = 1'b1;
      default: ;
    endcase
  end
  case (step)
    STEP_DRAIN:                     return 1'b1;
    STEP_PRECHARGE:                 return scan.prea;
    STEP_PRESTAGE:                  return scan.prestage;
    STEP_SELF_REFRESH:              return scan.sre;
    STEP_PARK:                      return peer_park[FOLLOWER] === 1'b1;
    STEP_RAISE, STEP_LOWER:         return pmic_req[LEADER] === 1'b1;
    STEP_CLOCK_UP, STEP_CLOCK_DOWN: return clkc_req[LEADER] === 1'b1;
    STEP_CLOCK_CHANGED:             return clkc_ack === 1'b1;
    STEP_GO:                        return scan.go;
    STEP_EXIT:                      return scan.exit;
    STEP_SWITCH_LIST:               return scan.switch_list;
    STEP_FC:                        return scan.final_write;
    default:                        return dvfs_ack[LEADER] === 1'b1;
  endcase
endfunction

task automatic test_dvfs_reset_steps();
  lx_traffic  gen = dvfs_traffic();
  int         target;
  bit         reached;
  step_scan_t scan;
  longint     begin_cycle;
  start_pair();
  park_watch = 1'b1;
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  trace_on[LEADER] = 1'b1;
  for (int index = int'(STEP_DRAIN); index <= int'(STEP_RESUME); index++) begin
    reset_step_e step = reset_step_e'(index);
    bit          speed_up = step == STEP_RAISE || step == STEP_CLOCK_UP;
    background(2'b11, gen);
    wait_cycles(400);
    target = 1;
    if (speed_up) begin
      expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
      target = 0;
      wait_cycles(200);
    end
    trace[LEADER].delete();
    scan    = '{default: 0};
    reached = 1'b0;
    fork
      begin
        int result;
        int cause;
        dvfs_change(LEADER, target, result, cause);
      end
    join_none
    begin_cycle = cycle;
    wait_cycles(step == STEP_DRAIN ? 6 : 1);
    while (cycle - begin_cycle < 100000) begin
      if (step_reached(step, scan)) begin
        reached = 1'b1;
        break;
      end
      @(posedge clk);
    end
    if (!reached) lx_error($sformatf("step %s not reached", step.name()));
    else lx_cover($sformatf("reset_in_%s", step.name()));

    // Reset at the next edge, with traffic still running
    stream_stop = 1'b1;
    disable fork;
    reset_dut();
    clear_plans();
    wait_cycles(4);
    bring_up(2'b11, 0);
    check_point(2'b11, 0, $sformatf("after reset in step %s", step.name()));
    background(2'b11, gen);
    wait_cycles(600);
    expect_change(LEADER, 2, DVFS_DONE, CAUSE_NONE);
    check_point(2'b11, 2, $sformatf("change after reset in step %s", step.name()));
    expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
    stop_background(2'b11);
    write_read_back(2'b11, 60 + index);
  end
  trace_on[LEADER] = 1'b0;
endtask

`include "lx_tests_reset_one.svh"
