// =============================================================================
// lx_tests_clock.svh : changes with a clock controller that answers at once
// =============================================================================

// Below one cycle of the fastest clock
localparam int FAST_ANSWER_PS = 2400;

// ---------------------------------------------------------------------------
// Clock waits at the ports
// ---------------------------------------------------------------------------
bit     clock_watch = 1'b0;
int     watch_from;
int     watch_target;
longint watch_cycle = 0;
longint own_pde_cycle;
int     own_pde_slot;
longint park_cycle;
bit     clock_requested;
longint clock_ack_cycle;
bit     go_seen;
logic   watch_req_last = 1'b0;

function automatic void arm_clock_watch(int from, int target);
  watch_from      = from;
  watch_target    = target;
  own_pde_cycle   = -1;
  own_pde_slot    = 0;
  park_cycle      = -1;
  clock_requested = 1'b0;
  clock_ack_cycle = -1;
  go_seen         = 1'b0;
  clock_watch     = 1'b1;
endfunction

function automatic longint cycles_of(int ck);
  return longint'((ck + NUM_PHASES - 1) / NUM_PHASES);
endfunction

// The leader takes the follower's PDE as issued in slot 3 of the cycle
// before it sees park, and waits for both PDEs.
function automatic void check_clock_request();
  int     wait_ck = ckelck_reg(watch_from);
  longint earliest;
  longint follower_earliest;
  string  source = "its PDE";
  clock_requested = 1'b1;
  if (own_pde_cycle < 0) begin
    lx_error($sformatf("clock request to point %0d before any PDE of the change", watch_target));
    return;
  end
  earliest = own_pde_cycle + cycles_of(own_pde_slot + wait_ck);
  if (role[LEADER] == ROLE_LEADER) begin
    if (park_cycle < 0) begin
      lx_error($sformatf("clock request to point %0d before the follower parked", watch_target));
      return;
    end
    follower_earliest = park_cycle - 1 + cycles_of(NUM_PHASES - 1 + wait_ck);
    if (follower_earliest > earliest) begin
      earliest = follower_earliest;
      source   = "the follower's park";
    end
  end
  if (watch_cycle < earliest)
    lx_error($sformatf(
             "clock request to point %0d %0d cycles early, T_CKELCK of %0d CK counted from %s",
             watch_target,
             earliest - watch_cycle,
             wait_ck,
             source
             ));
endfunction

function automatic void check_clock_settled(string what);
  int     wait_ck = ckckeh_reg(watch_target);
  longint needed = cycles_of(wait_ck);
  if (clock_ack_cycle < 0)
    lx_error($sformatf(
             "%s before the clock acknowledge of the change to point %0d", what, watch_target));
  else if (watch_cycle < clock_ack_cycle + needed)
    lx_error($sformatf(
             "%s %0d cycles after the clock acknowledge, T_CKCKEH of %0d CK needs %0d",
             what,
             watch_cycle - clock_ack_cycle,
             wait_ck,
             needed
             ));
endfunction

// Every input is taken as sampled at this edge, so a request, PDE, park or
// acknowledge belongs to the cycle that the edge closes.
always @(posedge clk) begin
  watch_cycle++;
  if (clock_watch && rst_n === 1'b1) begin
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (phy_cmd[LEADER][phase] == CMD_PDE) begin
        own_pde_cycle = watch_cycle;
        own_pde_slot  = phase;
      end
      if (phy_cmd[LEADER][phase] == CMD_PDX && clock_requested) check_clock_settled("PDX");
    end
    if (role[LEADER] == ROLE_LEADER) begin
      if (park_cycle < 0 && peer_park[FOLLOWER] === 1'b1 && peer_tag[FOLLOWER] === peer_tag[LEADER])
        park_cycle = watch_cycle;
      if (!go_seen && peer_cmd[LEADER] == PEER_GO) begin
        go_seen = 1'b1;
        if (clock_requested) check_clock_settled("go");
      end
    end
    if (clkc_req[LEADER] === 1'b1 && watch_req_last !== 1'b1) check_clock_request();
    if (clock_requested && clock_ack_cycle < 0 && clkc_ack === 1'b1) clock_ack_cycle = watch_cycle;
  end
  watch_req_last <= clkc_req[LEADER];
end

// ---------------------------------------------------------------------------
// dvfs_fast_clock
// ---------------------------------------------------------------------------
// Answer and release times are drawn again for each change
function automatic void fast_answers();
  u_clkc.set_default(ANSWER_ACK, real'($urandom_range(FAST_ANSWER_PS)) / 1000.0);
  u_pmic.set_default(ANSWER_ACK, real'($urandom_range(FAST_ANSWER_PS)) / 1000.0);
  u_clkc.set_release(real'($urandom_range(FAST_ANSWER_PS)) / 1000.0);
  u_pmic.set_release(real'($urandom_range(FAST_ANSWER_PS)) / 1000.0);
endfunction

function automatic longint bursts_accepted(int inst);
  longint total = 0;
  for (int port = 0; port < NUM_PORTS; port++)
  total += masters[inst][port].aw_accepts + masters[inst][port].ar_accepts;
  return total;
endfunction

function automatic longint bursts_checked(int inst);
  return refs[inst].reads_checked + refs[inst].writes_checked;
endfunction

task automatic fast_clock_round(bit pair);
  int targets[$] = '{1, 0, 0, 3, 0, 2, 2, 1, 3, 1, 0};
  bit [NUM_INST-1:0] which = pair ? 2'b11 : 2'b01;
  string setup = pair ? "pair" : "standalone";
  int point = 0;
  longint accepted_before[NUM_INST];
  longint checked_before[NUM_INST];
  longint accepted;
  longint checked;

  if (pair) start_pair();
  else start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    accepted_before[inst] = bursts_accepted(inst);
    checked_before[inst]  = bursts_checked(inst);
    if (which[inst]) set_backpressure(inst, 90, 10);
  end
  background(which, dvfs_traffic());
  wait_cycles(300);

  foreach (targets[i]) begin
    string what = $sformatf("%s change %0d from point %0d to %0d", setup, i, point, targets[i]);
    fast_answers();
    arm_clock_watch(point, targets[i]);
    expect_change(LEADER, targets[i], DVFS_DONE, CAUSE_NONE);
    clock_watch = 1'b0;
    if (targets[i] != point && !clock_requested) lx_error($sformatf("%s: no clock request", what));
    check_point(which, targets[i], what);
    lx_cover($sformatf("fast_clock_%s_%0d_%0d", setup, point, targets[i]));
    point = targets[i];
    wait_cycles($urandom_range(100, 300));
  end
  stop_background(which);

  // Every accepted burst has been answered and checked
  for (int inst = 0; inst < NUM_INST; inst++) begin
    if (!which[inst]) continue;
    accepted = bursts_accepted(inst) - accepted_before[inst];
    checked  = bursts_checked(inst) - checked_before[inst];
    $display("dvfs_fast_clock: %s i%0d %0d bursts accepted, %0d checked", setup, inst, accepted,
             checked);
    if (accepted == 0 || checked != accepted)
      lx_error($sformatf(
               "%s i%0d: %0d bursts accepted and %0d checked", setup, inst, accepted, checked));
  end
endtask

task automatic test_dvfs_fast_clock();
  fast_clock_round(1'b0);
  fast_clock_round(1'b1);
endtask
