// =============================================================================
// lx_tests_dvfs.svh : frequency change tests on leader and follower
// =============================================================================

localparam longint CHANGE_LIMIT = 400000;

// ---------------------------------------------------------------------------
// Handshakes only while both channels are parked
// ---------------------------------------------------------------------------
bit   park_watch = 1'b0;
logic pmic_req_last = 1'b0;
logic clkc_req_last = 1'b0;
logic clkc_ack_last = 1'b0;

function automatic void check_parked(string what);
  if (peer_park[FOLLOWER] !== 1'b1 || peer_tag[FOLLOWER] !== peer_tag[LEADER] ||
      chan_power[FOLLOWER] != PWR_SRPD || chan_power[LEADER] != PWR_SRPD)
    lx_error($sformatf(
             "%s with park %b, tags %b and %b, channel states %s and %s",
             what,
             peer_park[FOLLOWER],
             peer_tag[LEADER],
             peer_tag[FOLLOWER],
             chan_power[LEADER].name(),
             chan_power[FOLLOWER].name()
             ));
endfunction

always @(posedge clk) begin
  if (park_watch && inst_rst_n[LEADER] === 1'b1 && role[FOLLOWER] == ROLE_FOLLOWER &&
      debt_check[FOLLOWER]) begin
    if (pmic_req[LEADER] === 1'b1 && pmic_req_last !== 1'b1) check_parked("PMIC request");
    if (clkc_req[LEADER] === 1'b1 && clkc_req_last !== 1'b1) check_parked("clock request");
    if (clkc_ack === 1'b1 && clkc_ack_last !== 1'b1) check_parked("clock change");
  end
  pmic_req_last <= pmic_req[LEADER];
  clkc_req_last <= clkc_req[LEADER];
  clkc_ack_last <= clkc_ack;
end

// ---------------------------------------------------------------------------
// Requests
// ---------------------------------------------------------------------------
task automatic dvfs_change(int inst, int point, output int result, output int cause);
  longint begin_cycle;
  @(posedge clk);
  dvfs_point[inst] <= POINT_W'(point);
  dvfs_req[inst]   <= 1'b1;
  request_time[inst] = lx_now();
  mark_request(inst);
  begin_cycle = cycle;
  do begin
    @(posedge clk);
    if (cycle - begin_cycle > CHANGE_LIMIT) begin
      lx_error($sformatf(
               "i%0d change to point %0d not acknowledged in %0d cycles", inst, point, CHANGE_LIMIT
               ));
      dvfs_req[inst] <= 1'b0;
      result = -1;
      cause  = -1;
      return;
    end
  end while (dvfs_ack[inst] !== 1'b1);
  result = int'(dvfs_status[inst][1:0]);
  cause  = int'(dvfs_status[inst][5:2]);
  lx_cover($sformatf("change_result%0d_cause%0d", result, cause));
  dvfs_req[inst] <= 1'b0;
  begin_cycle = cycle;
  do begin
    @(posedge clk);
    if (cycle - begin_cycle > 2000) begin
      lx_error($sformatf("i%0d dvfs_ack_o held after the request fell", inst));
      return;
    end
  end while (dvfs_ack[inst] !== 1'b0);
endtask

task automatic expect_change(int inst, int point, lx_dvfs_result_e result, lx_cause_e cause);
  int        seen_result;
  int        seen_cause;
  bit [31:0] old_count;
  bit [31:0] new_count;
  bit [31:0] data;
  bit        counted;
  counted = (result == DVFS_DONE || result == DVFS_ABORTED) && env_ready && debt_check[inst];
  if (counted) reg_read(inst, result == DVFS_DONE ? REG_CNT_CHANGE : REG_CNT_ABORT, old_count);
  dvfs_change(inst, point, seen_result, seen_cause);
  if (seen_result != int'(result) || seen_cause != int'(cause)) begin
    lx_error($sformatf(
             "i%0d change to point %0d: result %0d cause %0d, expected %0d and %0d",
             inst,
             point,
             seen_result,
             seen_cause,
             result,
             cause
             ));
    return;
  end
  if (!counted) return;
  reg_read(inst, result == DVFS_DONE ? REG_CNT_CHANGE : REG_CNT_ABORT, new_count);
  if (new_count != old_count + 1)
    lx_error($sformatf(
             "i%0d %s counter %0d after one change, was %0d",
             inst,
             result == DVFS_DONE ? "CNT_CHANGE" : "CNT_ABORT",
             new_count,
             old_count
             ));
  reg_read(inst, REG_DVFS, data);
  if (data[1:0] != 2'(point) || data[3:2] != 2'(result) || data[7:4] != 4'(cause))
    lx_error($sformatf(
             "i%0d DVFS register %08h after change to %0d, result %0d cause %0d",
             inst,
             data,
             point,
             result,
             cause
             ));
  expect_status(inst, result == DVFS_DONE ? ST_CHG_DONE : ST_CHG_ABORT, 1'b1,
                result == DVFS_DONE ? "change" : "abort");
  clear_status(inst, bit_mask(ST_CHG_DONE) | bit_mask(ST_CHG_ABORT));
endtask

// Point of every instance given, of the clock, the voltage and the channel
task automatic check_point(bit [NUM_INST-1:0] which, int point, string what);
  bit [31:0] state;
  wait_cycles(4);
  if (clkc_code != CLK_SEL[point] || point_of_period(period_ps) != point)
    lx_error($sformatf(
             "%s: clock select %02h period %0.0f ps, point %0d expected",
             what,
             clkc_code,
             period_ps,
             point
             ));
  if (pmic_vcode != PMIC_CODE[point])
    lx_error($sformatf("%s: voltage code %02h, point %0d expected", what, pmic_vcode, point));
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (!which[inst]) continue;
    reg_read(inst, REG_STATE, state);
    if (state[3:2] != 2'(point) || state[1] || state[8] || !state[0])
      lx_error($sformatf("%s: i%0d STATE %08h, point %0d expected", what, inst, state, point));
    if (chan_point[inst] != point)
      lx_error($sformatf("%s: i%0d channel runs point %0d", what, inst, chan_point[inst]));
  end
endtask

task automatic background(bit [NUM_INST-1:0] which, lx_traffic gen, int window = 12);
  stream_stop = 1'b0;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (!which[inst]) continue;
    for (int port = 0; port < NUM_PORTS; port++) begin
      fork
        automatic int i = inst;
        automatic int p = port;
        mixed_stream(i, p, gen, window);
      join_none
    end
  end
endtask

task automatic stop_background(bit [NUM_INST-1:0] which);
  stream_stop = 1'b1;
  wait_idle(which);
endtask

function automatic lx_traffic dvfs_traffic();
  lx_traffic gen = new();
  gen.row_count   = 8;
  gen.block_count = 8;
  gen.max_len     = 7;
  gen.beyond_pct  = 1;
  return gen;
endfunction

task automatic start_pair(int to_handshake = 4000, int to_peer = 20000, int to_drain = 20000);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    fws[inst].to_handshake = to_handshake;
    fws[inst].to_peer      = to_peer;
    fws[inst].to_drain     = to_drain;
  end
  start(ROLE_LEADER, ROLE_FOLLOWER, 2'b11);
  park_watch = 1'b1;
endtask

// ---------------------------------------------------------------------------
// dvfs_basic
// ---------------------------------------------------------------------------
task automatic test_dvfs_basic();
  int targets[$] = '{1, 0, 0, 2, 3, 3, 1, 0, 2, 0};
  role[LEADER]   = ROLE_LEADER;
  role[FOLLOWER] = ROLE_FOLLOWER;
  reset_dut();
  wait_cycles(4);
  expect_change(LEADER, 1, DVFS_REJECTED, CAUSE_UNINIT);
  bring_up(2'b11, 0);
  park_watch = 1'b1;
  expect_change(FOLLOWER, 1, DVFS_REJECTED, CAUSE_FOLLOWER);
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);
  foreach (targets[i]) begin
    expect_change(LEADER, targets[i], DVFS_DONE, CAUSE_NONE);
    check_point(2'b11, targets[i], $sformatf("change %0d to point %0d", i, targets[i]));
    wait_cycles(300);
  end
  stop_background(2'b11);
endtask

// ---------------------------------------------------------------------------
// dvfs_abort
// ---------------------------------------------------------------------------
task automatic abort_case(int point, int old_point, lx_cause_e cause, int status_bit, string what);
  expect_change(LEADER, point, DVFS_ABORTED, cause);
  check_point(2'b11, old_point, what);
  expect_status(LEADER, status_bit, 1'b1, what);
  clear_status(LEADER, bit_mask(status_bit));
  wait_cycles(300);
endtask

// Holds back W on every port until each has an accepted write with data
// still to send, or lets the data go again. A drain cannot finish without it.
task automatic hold_write_data(int inst, bit hold);
  lx_traffic gen = dvfs_traffic();
  for (int port = 0; port < NUM_PORTS; port++) begin
    masters[inst][port].w_idle_pct = hold ? 100 : 10;
    if (hold) masters[inst][port].push(gen.make(1'b1));
  end
  if (!hold) return;
  for (int port = 0; port < NUM_PORTS; port++)
    while (masters[inst][port].w_queue.size() == 0 ||
             masters[inst][port].w_queue[0].accept_time < 0 ||
             masters[inst][port].vif.wvalid === 1'b1)
      @(posedge clk);
endtask

task automatic test_dvfs_abort();
  real handshake_ns;
  start_pair(1000, 4000, 20000);
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  background(2'b11, dvfs_traffic());
  wait_cycles(500);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 1, "slow-down before the aborts");

  // A late answer comes after the handshake timeout at point 1
  handshake_ns = 1.2 * 1000.0 * CLK_PERIOD_PS[1] / 1000.0;

  // Speed-up: PMIC first
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  abort_case(0, 1, CAUSE_PMIC_NACK, ST_PMIC_NACK, "PMIC nack");
  u_pmic.push_answer(ANSWER_NONE, 0.0);
  abort_case(0, 1, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, "PMIC timeout");
  u_pmic.push_answer(ANSWER_ACK, handshake_ns, 1'b1);
  abort_case(0, 1, CAUSE_PMIC_TIMEOUT, ST_PMIC_TIMEOUT, "PMIC late acknowledge");
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  abort_case(0, 1, CAUSE_CLK_NACK, ST_CLK_NACK, "clock nack after voltage raise");
  u_clkc.push_answer(ANSWER_NONE, 0.0);
  abort_case(0, 1, CAUSE_CLK_TIMEOUT, ST_CLK_TIMEOUT, "clock timeout after voltage raise");

  // Slow-down: clock first
  u_clkc.push_answer(ANSWER_NACK, 100.0);
  abort_case(2, 1, CAUSE_CLK_NACK, ST_CLK_NACK, "clock nack on slow-down");
  u_pmic.push_answer(ANSWER_NACK, 200.0);
  abort_case(2, 1, CAUSE_PMIC_NACK, ST_PMIC_NACK, "PMIC nack after clock change");

  // Follower cannot drain while the data of an accepted write is held back
  hold_write_data(FOLLOWER, 1'b1);
  fork
    abort_case(0, 1, CAUSE_PEER_TIMEOUT, ST_PEER_TIMEOUT, "peer timeout");
    begin
      wait_cycles(8000);
      hold_write_data(FOLLOWER, 1'b0);
    end
  join

  // Leader cannot drain within a short drain timeout
  reg_write(LEADER, REG_TO_DRAIN, 32'd2000);
  hold_write_data(LEADER, 1'b1);
  fork
    abort_case(0, 1, CAUSE_DRAIN_TIMEOUT, ST_DRAIN_TIMEOUT, "drain timeout");
    begin
      wait_cycles(4000);
      hold_write_data(LEADER, 1'b0);
    end
  join
  reg_write(LEADER, REG_TO_DRAIN, 32'd20000);

  // A table that is the target of a change cannot be written meanwhile
  fork
    expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
    begin
      wait_cycles(40);
      apbs[LEADER].write(fws[LEADER].table_address(0, 4 * TIX_RCD), table_word(0, 4 * TIX_RCD),
                         1'b1);
    end
  join
  check_point(2'b11, 0, "change after the aborts");
  clear_status(LEADER, bit_mask(ST_APB_ERR));
  stop_background(2'b11);
endtask

// ---------------------------------------------------------------------------
// dvfs_refresh_limit
// ---------------------------------------------------------------------------
// Row misses on every bank from three urgent ports keep refresh postponed,
// so the debt climbs to the level where refresh turns urgent, the highest it
// reaches under load. A change is requested there from every point, at the
// default rate and at four times it.
localparam int LIMIT_POSTPONE = 32;
localparam int LIMIT_PULLIN = 64;

function automatic lx_traffic limit_traffic();
  lx_traffic gen = new();
  gen.block_64    = 1'b1;
  gen.row_count   = 256;
  gen.block_count = 32;
  gen.beyond_pct  = 0;
  gen.read_pct    = 70;
  return gen;
endfunction

// The channel's debt may lag the controller's by one unit
task automatic wait_debt_limit(int inst, int from_point, int rate, output bit reached);
  longint begin_cycle = cycle;
  int     peak = -1000;
  int     level = urgent_level(from_point, rate, LIMIT_POSTPONE, LIMIT_PULLIN);
  reached = 1'b0;
  while (chan_debt[inst] < level - DEBT_SLACK) begin
    if (chan_debt[inst] > peak) peak = chan_debt[inst];
    @(posedge clk);
    if (cycle - begin_cycle > 60000) begin
      lx_error($sformatf(
               "i%0d refresh debt reached %0d at point %0d, a change at the urgent level %0d was wanted",
               inst,
               peak,
               from_point,
               level
               ));
      return;
    end
  end
  reached = 1'b1;
endtask

task automatic change_at_limit(int from_point, int target, int rate, string rate_name);
  bit     reached;
  int     request_debt [NUM_INST];
  longint refab_before;
  wait_debt_limit(LEADER, from_point, rate, reached);
  if (!reached) return;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    request_debt[inst] = chan_debt[inst];
    sre_debt[inst].delete();
  end
  refab_before = cmd_count[LEADER][CMD_REFAB];
  expect_change(LEADER, target, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, target, $sformatf("change from point %0d at the postpone limit", from_point));
  $display(
      "dvfs_refresh_limit: rate %s point %0d->%0d, urgent level %0d, debt at request %0d and %0d, at SRE %p and %p, %0d REFAB",
      rate_name, from_point, target, urgent_level(from_point, rate, LIMIT_POSTPONE, LIMIT_PULLIN),
      request_debt[LEADER], request_debt[FOLLOWER],
      sre_debt[LEADER], sre_debt[FOLLOWER], cmd_count[LEADER][CMD_REFAB] - refab_before);
  lx_cover($sformatf("refresh_limit_change_rate%s_point%0d", rate_name, from_point));
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (sre_debt[inst].size() == 0) lx_error($sformatf("i%0d no SRE seen", inst));
    foreach (sre_debt[inst][k])
    if (sre_debt[inst][k] > LIMIT_POSTPONE - 8 + DEBT_SLACK)
      lx_error(
          $sformatf(
          "i%0d debt %0d at SRE, at most %0d expected", inst, sre_debt[inst][k], LIMIT_POSTPONE - 8
          ));
  end
  if (cmd_count[LEADER][CMD_REFAB] == refab_before && request_debt[LEADER] > LIMIT_POSTPONE - 8)
    lx_error($sformatf("no REFAB catch-up in a change requested with debt %0d", request_debt[LEADER]
             ));
endtask

task automatic limit_round(int rate, string rate_name);
  int point = 0;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    fws[inst].ref_rate     = rate;
    fws[inst].ref_postpone = LIMIT_POSTPONE;
    fws[inst].ref_pullin   = LIMIT_PULLIN;
  end
  start_pair();
  set_backpressure(LEADER, 100, 0);
  set_backpressure(FOLLOWER, 100, 0);
  urgent[LEADER]   = '1;
  urgent[FOLLOWER] = '1;
  background(2'b11, limit_traffic(), 24);
  for (int step = 0; step < NUM_POINTS; step++) begin
    change_at_limit(point, (point + 1) % NUM_POINTS, rate, rate_name);
    point = (point + 1) % NUM_POINTS;
  end
  stop_background(2'b11);
  urgent[LEADER]   = '0;
  urgent[FOLLOWER] = '0;
  $display("dvfs_refresh_limit: rate %s peak debt %0d and %0d of %0d", rate_name,
           debt_peak[LEADER], debt_peak[FOLLOWER], LIMIT_POSTPONE);
endtask

task automatic test_dvfs_refresh_limit();
  limit_round(RATE_ONE, "x1");
  limit_round(RATE_FOUR, "x4");
endtask

// ---------------------------------------------------------------------------
// dvfs_corner
// ---------------------------------------------------------------------------
task automatic test_dvfs_corner();
  lx_traffic gen = dvfs_traffic();
  lx_traffic slow = new();
  lx_axi_txn txn;
  lx_axi_txn written              [$];
  longint    park_leader;
  longint    park_follower;
  start_pair();

  // Write data still arriving when admission stops
  for (int port = 0; port < NUM_PORTS; port++) begin
    masters[LEADER][port].w_idle_pct = 85;
    txn                              = gen.make(1'b1);
    txn.addr                         = gen.block_address(2, port, 0);
    txn.burst                        = AXI_INCR;
    txn.size                         = 3'd4;
    txn.len                          = 8'd31;
    gen.fill(txn);
    masters[LEADER][port].push(txn);
    written.push_back(txn);
  end
  while (masters[LEADER][0].aw_accepts == 0 || masters[LEADER][2].aw_accepts == 0) @(posedge clk);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 1, "change with write data arriving");
  wait_idle(2'b11);
  foreach (written[i]) begin
    if (written[i].done_time < 0) lx_error($sformatf("no B: %s", written[i].describe()));
    txn       = new();
    txn.write = 1'b0;
    txn.addr  = written[i].addr;
    txn.size  = 3'd4;
    txn.len   = 8'd31;
    txn.burst = AXI_INCR;
    masters[LEADER][i].push(txn);
  end
  wait_idle(2'b11);
  set_backpressure(LEADER, 100, 0);

  // Follower still draining when the leader is ready
  slow.read_pct   = 100;
  slow.max_len    = 15;
  slow.row_count  = 8;
  slow.beyond_pct = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    masters[FOLLOWER][port].rready_pct = 10;
    for (int n = 0; n < 12; n++) masters[FOLLOWER][port].push(slow.make(1'b0));
  end
  wait_cycles(50);
  sre_time[LEADER].delete();
  park_follower = -1;
  fork
    expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
    begin
      while (peer_park[FOLLOWER] !== 1'b1) @(posedge clk);
      park_follower = lx_now();
    end
  join
  park_leader = (sre_time[LEADER].size() > 0) ? sre_time[LEADER][0] : -1;
  $display("dvfs_corner: leader SRE at %0d ps, follower park at %0d ps", park_leader,
           park_follower);
  if (park_leader < 0 || park_follower < 0 || park_follower <= park_leader)
    lx_error("follower was not still draining when the leader parked");
  check_point(2'b11, 0, "change with a slow follower");
  set_backpressure(FOLLOWER, 100, 0);
  wait_idle(2'b11);

  // Reset during a switch, once before go and once after the clock change
  for (int round = 0; round < 2; round++) begin
    background(2'b11, gen);
    wait_cycles(300);
    fork
      begin
        int result;
        int cause;
        dvfs_change(LEADER, round == 0 ? 1 : 2, result, cause);
      end
    join_none
    if (round == 0) while (pmic_req[LEADER] !== 1'b1) @(posedge clk);
    else while (clkc_ack !== 1'b1) @(posedge clk);
    wait_cycles(3);
    stream_stop = 1'b1;
    disable fork;
    reset_dut();
    wait_cycles(4);
    bring_up(2'b11, 0);
    check_point(2'b11, 0, "after reset during a switch");
    background(2'b11, gen);
    wait_cycles(1500);
    expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
    check_point(2'b11, 1, "change after reset");
    expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
    stop_background(2'b11);
  end

  // Changes with refresh at four times the rate under load
  stream_stop = 1'b1;
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) fws[inst].ref_rate = RATE_FOUR;
  reset_dut();
  wait_cycles(4);
  bring_up(2'b11, 0);
  background(2'b11, gen);
  wait_cycles(1500);
  expect_change(LEADER, 1, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 1, "change at four times the refresh rate");
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  check_point(2'b11, 0, "change at four times the refresh rate");
  stop_background(2'b11);
endtask

// ---------------------------------------------------------------------------
// dvfs_overhead
// ---------------------------------------------------------------------------
// Overhead runs from the request, or from the last data beat of the drained
// work when later, to the first address handshake after resume. Minimum
// gaps between the sequence's own commands, tFC after the switch, the PMIC
// and clock handshakes and the DRAM's settling around the clock change are
// taken out, cycle by cycle.
localparam real OVERHEAD_TARGET = 64.0;

typedef struct {
  real low;
  real high;
} span_t;

function automatic void add_span(ref span_t spans[$], input real low, input real high);
  span_t span;
  if (high <= low) return;
  span.low  = low;
  span.high = high;
  spans.push_back(span);
endfunction

function automatic real covered(span_t spans[$], real low, real high);
  real   total = 0.0;
  real   reached = low;
  span_t sorted        [$];
  sorted = spans;
  sorted.sort() with (item.low);
  foreach (sorted[i]) begin
    real from = (sorted[i].low > reached) ? sorted[i].low : reached;
    real to = (sorted[i].high < high) ? sorted[i].high : high;
    if (to > from) begin
      total += to - from;
      reached = to;
    end
  end
  return total;
endfunction

// tCKELCK and tCKCKEH waits of both channels, as their models time them
function automatic void add_settle_spans(ref span_t spans[$]);
  for (int i = 0; i < g_inst[0].u_chan.settle_size(); i++)
  add_span(spans, g_inst[0].u_chan.settle_log[i].from_ps, g_inst[0].u_chan.settle_log[i].to_ps);
  for (int i = 0; i < g_inst[1].u_chan.settle_size(); i++)
  add_span(spans, g_inst[1].u_chan.settle_log[i].from_ps, g_inst[1].u_chan.settle_log[i].to_ps);
endfunction

function automatic bit all_bank_command(int cmd);
  return cmd == int'(CMD_PREA) || cmd == int'(CMD_REFAB) || cmd == int'(CMD_MRW) ||
           cmd == int'(CMD_MRR) || cmd == int'(CMD_SRE);
endfunction

function automatic real overhead_of(int inst, real start_ps, real end_ps, int target);
  span_t spans            [$];
  real   prev_ps;
  real   entry_ps;
  real   need_ns;
  int    cmd;
  int    mr_addr;
  real   switch_ps = -1.0;
  real   refpb_ps;
  real   tck_ps;
  real   fc_ps;
  real   total = 0.0;

  // Minimum gaps of the sequence's commands on both channels, because the
  // leader also waits for the follower's DRAM to park. A command to every
  // bank after a REFPB is held for tRFCpb, since the refreshing bank is one
  // of those it addresses.
  for (int channel = 0; channel < NUM_INST; channel++) begin
    prev_ps  = -1.0;
    refpb_ps = -1.0;
    for (int i = 0; i < chan_trace_size(channel); i++) begin
      chan_trace_entry(channel, i, entry_ps, need_ns, cmd, mr_addr, tck_ps);
      if (prev_ps >= 0.0 && entry_ps >= start_ps && prev_ps <= end_ps) begin
        add_span(spans, prev_ps, prev_ps + 1000.0 * need_ns);
        if (refpb_ps >= 0.0 && all_bank_command(cmd))
          add_span(spans, refpb_ps, refpb_ps + real'(tim_reg(target, TIX_RFC_PB)) * tck_ps);
      end
      if (channel == inst && cmd == int'(CMD_MRW) && mr_addr == int'(SP_ADDR) &&
            entry_ps >= start_ps && entry_ps <= end_ps)
        switch_ps = entry_ps;
      refpb_ps = (cmd == int'(CMD_REFPB)) ? entry_ps : -1.0;
      prev_ps  = entry_ps;
    end
  end
  fc_ps = real'(tim_reg(target, TIX_FC)) * real'(TCK_PS[target]);
  if (switch_ps >= 0.0) add_span(spans, switch_ps, switch_ps + fc_ps);

  // PMIC and clock handshakes
  foreach (u_pmic.served[i])
  if (u_pmic.served[i].answer_ps >= 0.0)
    add_span(spans, u_pmic.served[i].request_ps, u_pmic.served[i].answer_ps);
  foreach (u_clkc.served[i])
  if (u_clkc.served[i].answer_ps >= 0.0)
    add_span(spans, u_clkc.served[i].request_ps, u_clkc.served[i].answer_ps);
  add_settle_spans(spans);

  // Uncovered share of every cycle in the window
  for (int i = 1; i < edge_log.size(); i++) begin
    real low = real'(edge_log[i-1]);
    real high = real'(edge_log[i]);
    real share;
    if (high <= start_ps || low >= end_ps) continue;
    if (low < start_ps) low = start_ps;
    if (high > end_ps) high = end_ps;
    share = (high - low - covered(spans, low, high)) / real'(edge_log[i] - edge_log[i-1]);
    total += share;
    if ($test$plusargs("TRACE") && share > 0.0)
      $display("overhead i%0d cycle ending %0.3f ns: %0.2f", inst, high / 1000.0, share);
  end
  return total;
endfunction

// Waits for the change's SRE, then presents one read that the resume admits.
// The entry list is cleared at the request, so an idle self-refresh that the
// change leaves is not taken for its park.
task automatic late_reader(int inst, bit idle_case);
  lx_traffic gen = new();
  gen.block_64   = 1'b1;
  gen.beyond_pct = 0;
  while (sre_time[inst].size() == 0) @(posedge clk);
  if (idle_case) masters[inst][0].push(gen.make(1'b0));
endtask

// Pull-in limit, from the channel models' own debt
localparam int LIMIT_WAIT = 40000;

function automatic bit at_pullin_limit(int inst);
  return chan_debt[inst] <= -fws[inst].ref_pullin;
endfunction

// Debt is sampled between edges, clear of the models' updates
task automatic await_pullin_limit(string what);
  longint begin_cycle = cycle;
  forever begin
    bit reached = 1'b1;
    bit frozen = 1'b1;
    @(negedge clk);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (!at_pullin_limit(inst)) reached = 1'b0;
      if (!in_self_refresh(chan_power[inst])) frozen = 1'b0;
    end
    if (reached) return;
    if (frozen || cycle - begin_cycle > LIMIT_WAIT) begin
      lx_error($sformatf(
               "%s: channel debts %0d and %0d, pull-in limits -%0d and -%0d not reached",
               what,
               chan_debt[LEADER],
               chan_debt[FOLLOWER],
               fws[LEADER].ref_pullin,
               fws[FOLLOWER].ref_pullin
               ));
      return;
    end
  end
endtask

// Both channels in idle self-refresh with the debt at the pull-in limit. An
// entry that a debt tick beat by a cycle is woken by one read and retried.
task automatic await_idle_sr_at_limit(string what);
  lx_traffic gen = new();
  gen.block_64   = 1'b1;
  gen.beyond_pct = 0;
  for (int attempt = 0; attempt < 4; attempt++) begin
    bit     missed = 1'b0;
    longint begin_cycle = cycle;
    while (!in_self_refresh(chan_power[LEADER]) || !in_self_refresh(chan_power[FOLLOWER])) begin
      if (cycle - begin_cycle > LIMIT_WAIT) begin
        lx_error($sformatf("%s: no idle self-refresh in %0d cycles", what, LIMIT_WAIT));
        return;
      end
      @(negedge clk);
    end

    // The testbench logs an entry one edge late. It is waited for here, since
    // one logged after measure_change clears the log is taken for the change's.
    wait_cycles(4);
    for (int inst = 0; inst < NUM_INST; inst++)
    if (!at_pullin_limit(inst) || !in_self_refresh(chan_power[inst])) begin
      missed = 1'b1;
      masters[inst][0].push(gen.make(1'b0));
    end
    if (!missed) return;
    wait_idle(2'b11);
  end
  lx_error($sformatf("%s: idle self-refresh never entered at the pull-in limit", what));
endtask

localparam int TRACE_LEAD = 64;

task automatic measure_change(int from, int target, bit loaded, ref real worst,
                              input string setting = "", input bit at_limit = 1'b0);
  real    start_ps;
  real    end_ps;
  real    drain_cycles;
  real    figure;
  longint first_accept;
  string  kind;
  kind = (target == from) ? "current" : (TCK_PS[target] < TCK_PS[from]) ? "speed-up" : "slow-down";
  if (setting == "") setting = loaded ? "load" : "idle";
  edge_log.delete();
  edge_log_on = 1'b1;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    chan_trace(inst, 1'b1);
    sre_time[inst].delete();
  end

  // The trace starts a tRFCpb ahead of the request, so that a gap running
  // from an earlier command into the window, a pull-in REFPB's above all, is
  // taken out like any other
  wait_cycles(TRACE_LEAD);
  if (at_limit) await_pullin_limit($sformatf("%s %s change", setting, kind));
  fork
    expect_change(LEADER, target, DVFS_DONE, CAUSE_NONE);
    late_reader(LEADER, !loaded);
    late_reader(FOLLOWER, !loaded);
  join
  wait_cycles(200);
  edge_log_on = 1'b0;
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (sre_time[inst].size() == 0) begin
      lx_error($sformatf("i%0d no self-refresh entry in the %s change", inst, kind));
      continue;
    end
    first_accept = -1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint seen = masters[inst][port].first_accept_after(sre_time[inst][0]);
      if (seen >= 0 && (first_accept < 0 || seen < first_accept)) first_accept = seen;
    end
    if (first_accept < 0) begin
      lx_error($sformatf("i%0d no address accepted after the %s change", inst, kind));
      continue;
    end
    // Neither instance parks before both have drained
    start_ps = real'(request_time[LEADER]);
    for (int other = 0; other < NUM_INST; other++)
    if (real'(park_data_time[other]) > start_ps) start_ps = real'(park_data_time[other]);
    end_ps = real'(first_accept);
    figure = overhead_of(inst, start_ps, end_ps, target);
    if ($test$plusargs("TRACE")) chan_trace_print(inst, start_ps, end_ps);
    drain_cycles = (start_ps - real'(request_time[LEADER])) / real'(CLK_PERIOD_PS[from]);
    $display(
        "dvfs_overhead: i%0d %-9s %-5s %0d->%0d overhead %5.1f cycles, window %0.1f ns, drain %0.1f cycles at %0.1f %% bus",
        inst, kind, setting, from, target, figure, (end_ps - start_ps) / 1000.0,
        drain_cycles, 100.0 * drain_share(inst, from));
    if (figure > worst) worst = figure;
    if (figure > OVERHEAD_TARGET)
      lx_error(
          $sformatf(
          "i%0d %s change overhead %0.1f cycles, target %0.0f", inst, kind, figure, OVERHEAD_TARGET
          ));
  end
  for (int inst = 0; inst < NUM_INST; inst++) chan_trace(inst, 1'b0);
  check_point(2'b11, target, $sformatf("%s change", kind));
endtask

// The PHY answers delay-code writes in one cycle here, so the figure holds
// the controller's own cost.
task automatic test_dvfs_overhead();
  real worst = 0.0;
  chan_dly_delay(1, 1);
  start_pair();
  set_backpressure(LEADER, 100, 0);
  set_backpressure(FOLLOWER, 100, 0);
  wait_cycles(200);
  measure_change(0, 1, 1'b0, worst);
  measure_change(1, 0, 1'b0, worst);
  measure_change(0, 0, 1'b0, worst);
  wait_idle(2'b11);
  background(2'b11, dvfs_traffic(), 16);
  wait_cycles(1000);
  measure_change(0, 1, 1'b1, worst);
  measure_change(1, 0, 1'b1, worst);
  measure_change(0, 0, 1'b1, worst);
  stop_background(2'b11);

  // Change right after another at the pull-in limit, self-refresh off
  wait_idle(2'b11);
  await_pullin_limit("first of two changes");
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  measure_change(0, 0, 1'b0, worst, "next", 1'b1);

  // Changes out of idle self-refresh at the pull-in limit
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) set_power_regs(inst, 0, 1'b1, 4000);
  await_idle_sr_at_limit("point 0");
  measure_change(0, 1, 1'b0, worst, "sr", 1'b1);
  wait_idle(2'b11);
  expect_change(LEADER, 3, DVFS_DONE, CAUSE_NONE);
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) set_power_regs(inst, 0, 1'b1, 2000);
  await_idle_sr_at_limit("point 3");
  measure_change(3, 0, 1'b0, worst, "sr", 1'b1);

  // Change right after another at PULLIN 5
  wait_idle(2'b11);
  // The debt check resumes in the edge that restarts the models' count, and
  // it can still see the old count at the port there. The count is restarted
  // ahead of the reset to avoid a false report of the debt at -64.
  for (int inst = 0; inst < NUM_INST; inst++) begin
    fws[inst].ref_pullin = 5;
    chan_start_refresh(inst);
  end
  start_pair();
  set_backpressure(LEADER, 100, 0);
  set_backpressure(FOLLOWER, 100, 0);
  await_pullin_limit("first of two changes at PULLIN 5");
  expect_change(LEADER, 0, DVFS_DONE, CAUSE_NONE);
  measure_change(0, 0, 1'b0, worst, "next5", 1'b1);
  $display("dvfs_overhead: worst %0.1f cycles, target %0.0f", worst, OVERHEAD_TARGET);
endtask

// ---------------------------------------------------------------------------
// dvfs_stress
// ---------------------------------------------------------------------------
task automatic test_dvfs_stress();
  lx_traffic gen = dvfs_traffic();
  int        switches;
  int        point = 0;
  int        target;
  if (!$value$plusargs("SWITCHES=%d", switches)) switches = 1000;
  u_pmic.set_default(ANSWER_ACK, 400.0);
  u_clkc.set_default(ANSWER_ACK, 200.0);
  start_pair();
  set_backpressure(LEADER, 95, 5);
  set_backpressure(FOLLOWER, 95, 5);
  background(2'b11, gen, 16);
  for (int n = 0; n < switches; n++) begin
    target = $urandom_range(NUM_POINTS - 1);
    expect_change(LEADER, target, DVFS_DONE, CAUSE_NONE);
    if (n % 10 == 0 || n == switches - 1) check_point(2'b11, target, $sformatf("switch %0d", n));
    point = target;
    wait_cycles($urandom_range(50, 400));
  end
  stop_background(2'b11);

  // Every block of the window is read back on both instances
  for (int inst = 0; inst < NUM_INST; inst++) begin
    for (int row = 0; row < gen.row_count; row++)
    for (int bank = 0; bank < NUM_BANKS; bank++)
    for (int block = 0; block < gen.block_count; block++) begin
      lx_axi_txn txn = new();
      txn.write = 1'b0;
      txn.addr  = gen.block_address(row, bank, block);
      txn.size  = 3'd4;
      txn.len   = 8'd3;
      txn.burst = AXI_INCR;
      while (masters[inst][bank%NUM_PORTS].pending() >= 16) @(posedge clk);
      masters[inst][bank%NUM_PORTS].push(txn);
    end
  end
  wait_idle(2'b11);
  $display("dvfs_stress: %0d switches, last point %0d", switches, point);
endtask

`include "lx_tests_dvfs_steps.svh"
