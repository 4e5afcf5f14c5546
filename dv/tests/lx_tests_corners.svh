// =============================================================================
// lx_tests_corners.svh : firmware MR at x4 and reset while asleep
// =============================================================================

// ---------------------------------------------------------------------------
// fw_mr_x4: firmware MR commands at four times the refresh rate under load
// ---------------------------------------------------------------------------
localparam longint MR_LIMIT = 20000;
localparam int MR_LOADED_COMMANDS = 48;
localparam int MR_URGENT_COMMANDS = 32;

longint          mr_worst       [NUM_INST];
int              mr_done        [NUM_INST];
bit              mr_hung        [NUM_INST];
logic [MR_W-1:0] mr_written     [NUM_INST];
logic [MR_W-1:0] mr_desc_written[NUM_INST];
longint          mr_refresh     [NUM_INST];

function automatic longint refresh_commands(int inst);
  return cmd_count[inst][CMD_REFPB] + cmd_count[inst][CMD_REFAB];
endfunction

// One MRW or MRR through MRCMD. A command whose busy bit has not cleared
// MR_LIMIT cycles after GO counts as hung, and the instance issues no more.
task automatic mr_timed(int inst, bit read, logic [MR_W-1:0] addr, logic [MR_W-1:0] value,
                        string what);
  bit     [31:0] data;
  longint        go_cycle;
  longint        refresh_before;
  refresh_before = refresh_commands(inst);
  reg_write(inst, REG_MRCMD, 32'h8000_0000 | (32'(read) << 16) | (32'(value) << 8) | 32'(addr));
  go_cycle = cycle;
  forever begin
    reg_read(inst, REG_MRCMD, data);
    if (!data[31]) break;
    if (cycle - go_cycle > MR_LIMIT) begin
      lx_error($sformatf(
               "i%0d %s: MRCMD still busy %0d cycles after GO, debt %0d, %0d refresh commands since",
               inst,
               what,
               cycle - go_cycle,
               chan_debt[inst],
               refresh_commands(
                   inst
               ) - refresh_before
               ));
      mr_hung[inst] = 1'b1;
      return;
    end
  end
  if (cycle - go_cycle > mr_worst[inst]) mr_worst[inst] = cycle - go_cycle;
  mr_refresh[inst] += refresh_commands(inst) - refresh_before;
  mr_done[inst]++;
  reg_read(inst, REG_STATE, data);
  if (data[9]) lx_error($sformatf("i%0d %s: STATE.MR_BUSY set after busy cleared", inst, what));
  expect_status(inst, ST_MR_DONE, 1'b1, what);
  clear_status(inst, bit_mask(ST_MR_DONE));
endtask

// MRW of a register, then the write seen once on the PHY with the value the
// specification gives for it
task automatic mr_write_checked(int inst, logic [MR_W-1:0] addr, logic [MR_W-1:0] value,
                                logic [MR_W-1:0] expected, string what);
  logic [MR_W-1:0] seen;
  int              count;
  trace[inst].delete();
  mr_timed(inst, 1'b0, addr, value, what);
  if (mr_hung[inst]) return;
  count = traced_mrw(inst, addr, seen);
  if (count != 1 || seen != expected)
    lx_error($sformatf(
             "i%0d %s: %0d MRW of MR%0d on the PHY, last %02h, expected one with %02h",
             inst,
             what,
             count,
             addr,
             seen,
             expected
             ));
endtask

task automatic mr_read_checked(int inst, logic [MR_W-1:0] addr, logic [MR_W-1:0] expected,
                               string what);
  bit [31:0] data;
  mr_timed(inst, 1'b1, addr, 8'h00, what);
  if (mr_hung[inst]) return;
  reg_read(inst, REG_MRRDATA, data);
  if (data[7:0] != expected)
    lx_error($sformatf("i%0d %s: MRRDATA %02h, expected %02h", inst, what, data[7:0], expected));
endtask

// Firmware MR commands at random spacing. Every fourth pair writes the
// descriptor with random select bits, which must leave on the active set.
task automatic mr_series(int inst, int count, string phase);
  logic [MR_W-1:0] value;
  logic [MR_W-1:0] active;
  string           what;
  for (int n = 0; n < count && !mr_hung[inst]; n++) begin
    wait_cycles($urandom_range(150));
    what = $sformatf("%s command %0d", phase, n);
    value = MR_W'($urandom);
    if (n % 4 == 3) begin
      active = (chan_fsp_op[inst] === 1'b1) ? 8'hff : 8'h00;
      mr_desc_written[inst] = value;
      mr_desc_written[inst][SP_WR_BIT] = active[SP_WR_BIT];
      mr_desc_written[inst][SP_OP_BIT] = active[SP_OP_BIT];
      mr_write_checked(inst, SP_ADDR, value, mr_desc_written[inst], {what, ", descriptor MRW"});
      mr_read_checked(inst, SP_ADDR, mr_desc_written[inst], {what, ", descriptor MRR"});
    end else if (n % 2 == 0) begin
      mr_written[inst] = value;
      mr_write_checked(inst, FREE_MR, value, value, {what, ", MRW"});
    end else begin
      mr_read_checked(inst, FREE_MR, mr_written[inst], {what, ", MRR"});
    end
  end
endtask

task automatic mr_series_both(int count, string phase);
  fork
    mr_series(LEADER, count, phase);
    mr_series(FOLLOWER, count, phase);
  join
endtask

task automatic test_fw_mr_x4();
  lx_traffic mixed = new();
  lx_traffic misses = limit_traffic();
  bit        reached;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    fws[inst].ref_all_bank = 1'b0;
    fws[inst].ref_rate     = RATE_FOUR;
    fws[inst].ref_postpone = LIMIT_POSTPONE;
    fws[inst].ref_pullin   = LIMIT_PULLIN;
    mr_worst[inst]         = 0;
    mr_done[inst]          = 0;
    mr_hung[inst]          = 1'b0;
    mr_refresh[inst]       = 0;
    trace_on[inst]         = 1'b1;
  end
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b11);
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);

  // Known values first, idle
  for (int inst = 0; inst < NUM_INST; inst++) begin
    mr_written[inst] = 8'h00;
    mr_write_checked(inst, FREE_MR, 8'h69, 8'h69, "first MRW, idle");
    mr_written[inst] = 8'h69;
  end

  // Mixed traffic on every port
  mixed.row_count   = 16;
  mixed.block_count = 8;
  mixed.max_len     = 15;
  background(2'b11, mixed, 12);
  wait_cycles(1000);
  mr_series_both(MR_LOADED_COMMANDS, "mixed load");
  stop_background(2'b11);

  // Row misses on every bank from urgent ports hold the debt at the urgent
  // level, where every refresh is urgent and may run during the command.
  set_backpressure(LEADER, 100, 0);
  set_backpressure(FOLLOWER, 100, 0);
  urgent[LEADER]   = '1;
  urgent[FOLLOWER] = '1;
  background(2'b11, misses, 24);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    wait_debt_limit(inst, 0, RATE_FOUR, reached);
    if (reached) lx_cover($sformatf("i%0d_mr_at_urgent_level", inst));
  end
  mr_series_both(MR_URGENT_COMMANDS, "urgent load");
  stop_background(2'b11);
  urgent[LEADER]   = '0;
  urgent[FOLLOWER] = '0;

  // Data written under load reads back
  write_read_back(2'b11, 70);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    trace_on[inst] = 1'b0;
    $display(
        "fw_mr_x4 i%0d: %0d commands finished, worst %0d cycles from GO, %0d refresh commands during them, debt peak %0d of %0d, urgent level %0d",
        inst, mr_done[inst], mr_worst[inst], mr_refresh[inst], debt_peak[inst], LIMIT_POSTPONE,
        urgent_level(0, RATE_FOUR, LIMIT_POSTPONE, LIMIT_PULLIN));
    lx_cover($sformatf("i%0d_mr_x4_commands", inst), mr_done[inst]);
  end
endtask

// ---------------------------------------------------------------------------
// power_reset: reset while the channel is in power-down or self-refresh
// ---------------------------------------------------------------------------
// The reset monitor of the testbench checks the outputs up to cycle 2. The
// watches below add the interrupt pins, which follow two cycles later, and
// the quiet PHY from cycle 3 until firmware starts INIT again.
bit     reset_watch = 1'b0;
int     reset_edges = -1;
int     release_edges = -1;
longint reset_time = 0;
longint dram_release_cycle[NUM_INST];
logic   dram_reset_last[NUM_INST];

always @(posedge clk) begin
  if (reset_watch) begin
    if (rst_n === 1'b0) begin
      if (reset_edges < 0 || release_edges >= 0) begin
        reset_edges   = 0;
        release_edges = -1;
      end else begin
        reset_edges++;
      end
    end else if (reset_edges >= 0) begin
      reset_edges++;
      release_edges++;
    end

    // Interrupt pins from the third edge after the first low sample to cycle 2
    if (reset_edges >= 3 && release_edges <= 2)
      for (int inst = 0; inst < NUM_INST; inst++)
      if (irq_event[inst] !== 1'b0 || irq_error[inst] !== 1'b0)
        lx_error($sformatf(
                 "i%0d interrupt pins %b %b at edge %0d after the reset, cycle %0d",
                 inst,
                 irq_event[inst],
                 irq_error[inst],
                 reset_edges,
                 release_edges
                 ));

    // DRAM held in reset with nothing issued until INIT is written
    if (release_edges > 2)
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (fws[inst].not_done_time > reset_time) continue;
        if (phy_dram_reset_n[inst] !== 1'b0 || phy_cmd[inst] !== '0 ||
            phy_wrdata_en[inst] !== '0 || phy_dly_req[inst] !== 1'b0)
          lx_error($sformatf(
                   "i%0d before INIT: phy_dram_reset_n %b, commands %h, wrdata_en %b, dly_req %b",
                   inst,
                   phy_dram_reset_n[inst],
                   phy_cmd[inst],
                   phy_wrdata_en[inst],
                   phy_dly_req[inst]
                   ));
      end
  end

  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (phy_dram_reset_n[inst] === 1'b1 && dram_reset_last[inst] !== 1'b1)
      dram_release_cycle[inst] = cycle;
    dram_reset_last[inst] = phy_dram_reset_n[inst];
  end
end

// Initialization after the reset: PDX first, INIT_T3 after the DRAM reset
// release, and the first MRW INIT_T5 after the PDX
function automatic void check_first_commands(int inst, string what);
  longint pdx_cycle = -1;
  longint mrw_cycle = -1;
  if (trace[inst].size() == 0) begin
    lx_error($sformatf("i%0d %s: no command after the reset", inst, what));
    return;
  end
  if (trace[inst][0].cmd != CMD_PDX)
    lx_error($sformatf(
             "i%0d %s: first command after the reset is %s, PDX expected",
             inst,
             what,
             trace[inst][0].cmd.name()
             ));
  foreach (trace[inst][i]) begin
    if (pdx_cycle < 0 && trace[inst][i].cmd == CMD_PDX) pdx_cycle = trace[inst][i].cycle;
    if (mrw_cycle < 0 && trace[inst][i].cmd == CMD_MRW) mrw_cycle = trace[inst][i].cycle;
  end
  if (pdx_cycle >= 0 && pdx_cycle - dram_release_cycle[inst] < fws[inst].init_t3)
    lx_error($sformatf(
             "i%0d %s: PDX %0d cycles after the DRAM reset release, INIT_T3 %0d",
             inst,
             what,
             pdx_cycle - dram_release_cycle[inst],
             fws[inst].init_t3
             ));
  if (mrw_cycle < 0 || mrw_cycle - pdx_cycle < fws[inst].init_t5)
    lx_error($sformatf(
             "i%0d %s: first MRW %0d cycles after PDX, INIT_T5 %0d",
             inst,
             what,
             mrw_cycle - pdx_cycle,
             fws[inst].init_t5
             ));
endfunction

// Waits until both channels are in the state in the same cycle
task automatic wait_both_asleep(lx_pwr_e state, int limit, string what);
  longint begin_cycle = cycle;
  while (chan_power[LEADER] != state || chan_power[FOLLOWER] != state) begin
    if (cycle - begin_cycle > limit) begin
      lx_error($sformatf(
               "%s: channels in %s and %s after %0d cycles, %s expected",
               what,
               chan_power[LEADER].name(),
               chan_power[FOLLOWER].name(),
               limit,
               state.name()
               ));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic reset_asleep(lx_pwr_e state, int hold, int dwell, int round);
  lx_traffic gen = new();
  bit [31:0] data;
  string     what;
  int        sr_limit;
  what     = $sformatf("round %0d, reset of %0d cycles after %0d cycles in %s", round, hold, dwell,
                       state.name());
  sr_limit = PWR_WAKE_SR_IDLE + PWR_SR_SLACK + 2000;
  gen.row_count   = 8;
  gen.block_count = 8;
  gen.beyond_pct  = 0;

  // Traffic, then idle into the state
  run_ports(LEADER, gen, 20);
  run_ports(FOLLOWER, gen, 20);
  wait_idle(2'b11);
  wait_both_asleep(state, state == PWR_PD ? 4000 : sr_limit, what);
  wait_cycles(dwell);
  wait_both_asleep(state, 4000, what);
  for (int inst = 0; inst < NUM_INST; inst++)
  if (irq_event[inst] !== 1'b1)
    lx_error($sformatf("i%0d %s: irq_event_o low before the reset with INIT_DONE set", inst, what));
  lx_cover($sformatf("reset_in_%s", state.name()));

  // Reset, then the registers before INIT
  reset_time    = lx_now();
  reset_edges   = -1;
  release_edges = -1;
  reset_watch   = 1'b1;
  reset_dut(hold);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    trace[inst].delete();
    trace_on[inst] = 1'b1;
  end
  wait_cycles(2);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    reg_read(inst, REG_ID, data);
    if (data != ID_VALUE) lx_error($sformatf("i%0d %s: ID %08h", inst, what, data));
    reg_read(inst, REG_STATE, data);
    if (data[0] || data[1] || data[8] || data[9] || data[10])
      lx_error($sformatf("i%0d %s: STATE %08h before INIT", inst, what, data));
    reg_read(inst, REG_IRQ_STATUS, data);
    if (data != 32'h0) lx_error($sformatf("i%0d %s: IRQ_STATUS %08h before INIT", inst, what, data));
    if (irq_event[inst] !== 1'b0 || irq_error[inst] !== 1'b0)
      lx_error($sformatf("i%0d %s: interrupt pins high before INIT", inst, what));
  end
  wait_cycles(50);

  // Bring-up and traffic again, then the same state once more
  bring_up(2'b11, 0);
  reset_watch = 1'b0;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    trace_on[inst] = 1'b0;
    check_first_commands(inst, what);
    check_state_power(inst, what);
  end
  run_ports(LEADER, gen, 30);
  run_ports(FOLLOWER, gen, 30);
  wait_idle(2'b11);
  write_read_back(2'b11, 80 + round);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    wait_power(inst, state, state == PWR_PD ? 4000 : sr_limit, {what, ", after bring-up"});
    wake_by_axi(inst, inst == LEADER, {what, ", after bring-up"});
  end
endtask

task automatic test_power_reset();
  lx_pwr_e states[4] = '{PWR_PD, PWR_PD, PWR_SR, PWR_SR};
  int      holds [4] = '{2, 16, 2, 16};
  int      dwell;
  for (int round = 0; round < 4; round++) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      fws[inst].pd_idle   = PWR_PD_IDLE;
      fws[inst].sr_enable = states[round] == PWR_SR;
      fws[inst].sr_idle   = PWR_WAKE_SR_IDLE;
    end
    if (round == 0) start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b11);
    for (int inst = 0; inst < NUM_INST; inst++)
      set_power_regs(inst, PWR_PD_IDLE, fws[inst].sr_enable, PWR_WAKE_SR_IDLE);
    set_backpressure(LEADER, 90, 10);
    set_backpressure(FOLLOWER, 90, 10);
    dwell = (round % 2 == 0) ? $urandom_range(30) : $urandom_range(500, 3000);
    reset_asleep(states[round], holds[round], dwell, round);
  end
endtask
