// =============================================================================
// lx_tests_reset_one.svh : reset of the leader or the follower alone
// =============================================================================

// ---------------------------------------------------------------------------
// Timeouts and bounds, in cycles of the running clock
// ---------------------------------------------------------------------------
localparam int RESET_ONE_TO_DRAIN = 6000;
localparam int RESET_ONE_TO_HS = 2000;
localparam int RESET_ONE_TO_PEER = 3000;
localparam int RESET_ONE_T_CKCKEH = 160;  // CK, every point
localparam int RESET_ONE_STEPS = 2000;

// A change ends within its drain timeout, the waits for park and done, two
// handshakes and their undo, each of which may take a second timeout for a
// late answer, and the fixed steps of the sequence.
localparam int RESET_ONE_CHANGE_BOUND = RESET_ONE_TO_DRAIN + 2 * RESET_ONE_TO_PEER +
    8 * RESET_ONE_TO_HS + RESET_ONE_STEPS;
localparam int RESET_ONE_RESUME_BOUND = RESET_ONE_TO_DRAIN + RESET_ONE_STEPS;
localparam int RESET_ONE_ACK_RELEASE = 64;
localparam int RESET_ONE_LATE_MARGIN = 64;
localparam int RESET_ONE_SLACK = 2;

// Done may trail the fall of peer_req by the follower's input and output
// registers.
localparam int RESET_ONE_DONE_LAG = 2;

typedef enum int {
  OUTCOME_NONE,
  OUTCOME_PEER_TIMEOUT,
  OUTCOME_DONE_LATE,
  OUTCOME_DONE,
  OUTCOME_LEADER_ABORT
} alone_outcome_e;

// ---------------------------------------------------------------------------
// Watch of the pair during a case
// ---------------------------------------------------------------------------
// Every value is taken at an edge before that edge updates it, so it is the
// value the other instance samples there. Edges count from the arming.
typedef struct {
  longint edges;
  longint reset_edge;
  longint release_edge;
  longint req_edges;
  longint pde_edge;
  longint go_edge;
  longint ack_edge;
  longint park_edge;
  longint done_edge;
  longint handshake_edge;
  longint fall_ps;
  int     follower_acks;
  int     other_acks;
} alone_watch_t;

bit alone_watch = 1'b0;
int alone_victim = FOLLOWER;
alone_watch_t alone_seen;
logic [RESET_ONE_DONE_LAG:0] done_allowed;

function automatic void arm_watch(int victim);
  alone_victim              = victim;
  alone_seen                = '{default: 0};
  alone_seen.reset_edge     = -1;
  alone_seen.release_edge   = -1;
  alone_seen.pde_edge       = -1;
  alone_seen.go_edge        = -1;
  alone_seen.ack_edge       = -1;
  alone_seen.park_edge      = -1;
  alone_seen.done_edge      = -1;
  alone_seen.handshake_edge = -1;
  alone_seen.fall_ps        = -1;
  done_allowed              = '1;
  alone_watch               = 1'b1;
endfunction

function automatic string role_of(int inst);
  if (inst == LEADER) return "leader";
  return "follower";
endfunction

function automatic bit tags_match();
  return peer_tag[FOLLOWER] === peer_tag[LEADER];
endfunction

// Runs for the whole test, as a process of the test alone
task automatic watch_pair();
  int other;
  forever begin
    @(posedge clk);
    if (alone_watch) begin
      other = 1 - alone_victim;
      alone_seen.edges++;

      // Reset of the victim
      if (inst_rst_n[alone_victim] === 1'b0) begin
        if (alone_seen.reset_edge < 0) alone_seen.reset_edge = alone_seen.edges;
      end else if (alone_seen.reset_edge >= 0 && alone_seen.release_edge < 0) begin
        alone_seen.release_edge = alone_seen.edges;
      end

      // Peer port and handshakes
      if (peer_req[LEADER] === 1'b1) alone_seen.req_edges++;
      if (peer_cmd[LEADER] === 2'd1 && alone_seen.go_edge < 0)
        alone_seen.go_edge = alone_seen.edges;
      if ((pmic_req[LEADER] === 1'b1 || clkc_req[LEADER] === 1'b1) && alone_seen.handshake_edge < 0)
        alone_seen.handshake_edge = alone_seen.edges;
      if (peer_req[LEADER] === 1'b1 && peer_park[FOLLOWER] === 1'b1 && tags_match() &&
          alone_seen.park_edge < 0)
        alone_seen.park_edge = alone_seen.edges;
      if (peer_req[LEADER] === 1'b1 && peer_done[FOLLOWER] === 1'b1 && tags_match() &&
          alone_seen.go_edge >= 0 && alone_seen.done_edge < 0)
        alone_seen.done_edge = alone_seen.edges;
      if (dvfs_ack[LEADER] === 1'b1 && alone_seen.ack_edge < 0)
        alone_seen.ack_edge = alone_seen.edges;
      if (dvfs_ack[FOLLOWER] === 1'b1) alone_seen.follower_acks++;
      if (dvfs_ack[other] === 1'b1) alone_seen.other_acks++;
      for (int phase = 0; phase < NUM_PHASES; phase++)
      if (phy_cmd[LEADER][phase] == CMD_PDE && alone_seen.pde_edge < 0 && alone_seen.go_edge < 0 &&
          peer_req[LEADER] === 1'b1)
        alone_seen.pde_edge = alone_seen.edges;
      if (alone_victim == LEADER && alone_seen.reset_edge >= 0 && peer_req[LEADER] !== 1'b1 &&
          alone_seen.fall_ps < 0)
        alone_seen.fall_ps = lx_now();

      // Done only while its change is requested
      done_allowed = {
        done_allowed[RESET_ONE_DONE_LAG-1:0], peer_req[LEADER] === 1'b1 && tags_match()
      };
      if (peer_done[FOLLOWER] === 1'b1 && done_allowed == '0)
        lx_error($sformatf(
                 "follower done high with peer_req %b and tags %b %b for %0d cycles",
                 peer_req[LEADER],
                 peer_tag[LEADER],
                 peer_tag[FOLLOWER],
                 RESET_ONE_DONE_LAG + 1
                 ));

      // Interrupt pins from the third edge of the reset to cycle 2
      if (alone_seen.reset_edge >= 0 && alone_seen.edges - alone_seen.reset_edge >= 3 &&
          (alone_seen.release_edge < 0 || alone_seen.edges - alone_seen.release_edge <= 2) &&
          (irq_event[alone_victim] !== 1'b0 || irq_error[alone_victim] !== 1'b0))
        lx_error($sformatf(
                 "i%0d interrupt pins %b %b at edge %0d of its own reset",
                 alone_victim,
                 irq_event[alone_victim],
                 irq_error[alone_victim],
                 alone_seen.edges - alone_seen.reset_edge
                 ));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Requests, loads and table values
// ---------------------------------------------------------------------------
int alone_result;
int alone_cause;
bit alone_busy = 1'b0;
bit alone_cancel = 1'b0;

// A leader reset withdraws the request, which then ends without a result
task automatic alone_request(int target);
  longint edges = 0;
  alone_busy   = 1'b1;
  alone_result = -1;
  alone_cause  = -1;
  @(posedge clk);
  dvfs_point[LEADER] <= POINT_W'(target);
  dvfs_req[LEADER]   <= 1'b1;
  do begin
    @(posedge clk);
    edges++;
  end while (dvfs_ack[LEADER] !== 1'b1 && !alone_cancel && edges <= RESET_ONE_CHANGE_BOUND);
  if (alone_cancel) begin
    alone_busy = 1'b0;
    return;
  end
  if (dvfs_ack[LEADER] !== 1'b1) begin
    lx_error($sformatf(
             "change to point %0d not acknowledged in %0d cycles", target, RESET_ONE_CHANGE_BOUND));
    dvfs_req[LEADER] <= 1'b0;
    alone_busy = 1'b0;
    return;
  end
  alone_result = int'(dvfs_status[LEADER][1:0]);
  alone_cause  = int'(dvfs_status[LEADER][5:2]);
  lx_cover($sformatf("change_result%0d_cause%0d", alone_result, alone_cause));

  // Four-phase release
  dvfs_req[LEADER] <= 1'b0;
  edges = 0;
  do begin
    @(posedge clk);
    edges++;
  end while (dvfs_ack[LEADER] !== 1'b0 && edges <= RESET_ONE_ACK_RELEASE);
  if (dvfs_ack[LEADER] !== 1'b0)
    lx_error($sformatf("dvfs_ack_o high %0d cycles after the request fell", RESET_ONE_ACK_RELEASE));
  alone_busy = 1'b0;
endtask

// A change of the pair, completed with both instances taking part
task automatic pair_change(int target, string what, output bit done);
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] status;
  reg_write(LEADER, REG_IRQ_STATUS, bit_mask(ST_CHG_DONE) | bit_mask(ST_DONE_LATE));
  reg_read(LEADER, REG_CNT_CHANGE, count_before);
  alone_request(target);
  done = alone_result == int'(DVFS_DONE) && alone_cause == int'(CAUSE_NONE);
  if (!done) begin
    lx_error(
        $sformatf(
        "%s: change to point %0d gave result %0d cause %0d", what, target, alone_result, alone_cause
        ));
    return;
  end
  reg_read(LEADER, REG_CNT_CHANGE, count_after);
  if (count_after != count_before + 1)
    lx_error($sformatf(
             "%s: CNT_CHANGE %0d after one change, was %0d", what, count_after, count_before));
  reg_read(LEADER, REG_IRQ_STATUS, status);
  if (status[ST_DONE_LATE])
    lx_error($sformatf("%s: DONE_LATE set, no follower done within TO_PEER", what));
  reg_write(LEADER, REG_IRQ_STATUS, bit_mask(ST_CHG_DONE) | bit_mask(ST_DONE_LATE));
  check_point(2'b11, target, what);
endtask

bit alone_stop[NUM_INST];

task automatic alone_stream(int inst, int port, lx_traffic gen, int window);
  lx_axi_master master = masters[inst][port];
  while (!alone_stop[inst]) begin
    if (master.pending() >= window) begin
      @(posedge clk);
      continue;
    end
    master.push(gen.make($urandom_range(99) >= gen.read_pct));
  end
endtask

task automatic alone_load(int inst, lx_traffic gen);
  alone_stop[inst] = 1'b0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    fork
      automatic int p = port;
      alone_stream(inst, p, gen, 12);
    join_none
  end
endtask

// The streams end at their next edge, so none is left to run on after a restart
task automatic alone_unload(int inst);
  alone_stop[inst] = 1'b1;
  wait_cycles(2);
endtask

function automatic lx_traffic alone_traffic();
  lx_traffic gen = dvfs_traffic();
  gen.beyond_pct = 0;
  return gen;
endfunction

// The two tables of a pair must match, so a bring-up of one instance is
// followed by the same clock-to-CKE time as on the other.
task automatic write_clock_wait(int inst);
  for (int point = 0; point < NUM_POINTS; point++)
    reg_write(inst, TAB_BASE + APB_ADDR_W'(point) * TAB_STRIDE + APB_ADDR_W'(TAB_T_CKCKEH),
              32'(RESET_ONE_T_CKCKEH));
endtask

// ---------------------------------------------------------------------------
// Steps of the other instance
// ---------------------------------------------------------------------------
// A follower reset is placed by the leader's steps and a leader reset by the
// follower's, each taken from that channel's commands as they come.
typedef struct {
  int scanned;
  bit go;
  bit prea;
  bit prestage;
  bit sre;
  bit pde;
  bit exit;
  bit switch_list;
  bit final_write;
} alone_scan_t;

function automatic bit other_step_reached(int victim, reset_step_e step, ref alone_scan_t scan);
  int watched = 1 - victim;
  if (peer_cmd[LEADER] === 2'd1) scan.go = 1'b1;
  while (scan.scanned < trace[watched].size()) begin
    cmd_rec_t rec = trace[watched][scan.scanned];
    scan.scanned++;
    case (rec.cmd)
      CMD_PREA: if (!scan.go) scan.prea = 1'b1;
      CMD_MRW:
      if (!scan.go && scan.prea) scan.prestage = 1'b1;
      else if (scan.go && rec.mr_addr == int'(SP_ADDR)) scan.final_write = 1'b1;
      else if (scan.go) scan.switch_list = 1'b1;
      CMD_SRE: if (!scan.go) scan.sre = 1'b1;
      CMD_PDE: if (!scan.go) scan.pde = 1'b1;
      CMD_PDX: if (scan.go) scan.exit = 1'b1;
      default: ;
    endcase
  end
  case (step)
    STEP_DRAIN: return alone_seen.req_edges >= 4;
    STEP_PRECHARGE: return scan.prea;
    STEP_PRESTAGE: return scan.prestage;
    STEP_SELF_REFRESH: return scan.sre;
    STEP_PARK:
    return peer_park[FOLLOWER] === 1'b1 && tags_match() && (victim == LEADER || scan.pde);
    STEP_RAISE, STEP_LOWER: return pmic_req[LEADER] === 1'b1;
    STEP_CLOCK_UP, STEP_CLOCK_DOWN: return clkc_req[LEADER] === 1'b1;
    STEP_CLOCK_CHANGED: return clkc_ack === 1'b1;
    STEP_GO: return scan.go;
    STEP_EXIT: return scan.exit;
    STEP_SWITCH_LIST: return scan.switch_list;
    STEP_FC: return scan.final_write;
    default: return victim == LEADER ? peer_done[FOLLOWER] === 1'b1 : dvfs_ack[LEADER] === 1'b1;
  endcase
endfunction

// Section 9.6 allows no reset of the leader alone from its first handshake
// request to go or abort.
function automatic bit leader_step_allowed(reset_step_e step);
  return !(step inside {STEP_RAISE, STEP_CLOCK_UP, STEP_CLOCK_DOWN, STEP_CLOCK_CHANGED, STEP_LOWER});
endfunction

// ---------------------------------------------------------------------------
// Expected outcome and its checks
// ---------------------------------------------------------------------------
function automatic alone_outcome_e expected_outcome(int victim, bit in_change);
  bit before_reset;
  if (!in_change) return OUTCOME_NONE;
  if (victim == LEADER) begin
    if (alone_seen.go_edge >= 0 && alone_seen.go_edge <= alone_seen.reset_edge) return OUTCOME_DONE;
    return OUTCOME_LEADER_ABORT;
  end
  if (alone_seen.ack_edge >= 0 && alone_seen.ack_edge <= alone_seen.reset_edge) return OUTCOME_DONE;
  if (alone_seen.done_edge >= 0 && alone_seen.done_edge <= alone_seen.reset_edge)
    return OUTCOME_DONE;
  before_reset = alone_seen.park_edge >= 0 && alone_seen.park_edge <= alone_seen.reset_edge;
  return before_reset ? OUTCOME_DONE_LATE : OUTCOME_PEER_TIMEOUT;
endfunction

function automatic bit [31:0] outcome_status(alone_outcome_e outcome);
  case (outcome)
    OUTCOME_PEER_TIMEOUT: return bit_mask(ST_CHG_ABORT) | bit_mask(ST_PEER_TIMEOUT);
    OUTCOME_DONE_LATE:    return bit_mask(ST_CHG_DONE) | bit_mask(ST_DONE_LATE);
    OUTCOME_DONE:         return bit_mask(ST_CHG_DONE);
    OUTCOME_LEADER_ABORT: return bit_mask(ST_CHG_ABORT);
    default:              return 32'h0;
  endcase
endfunction

function automatic lx_cause_e outcome_cause(alone_outcome_e outcome);
  case (outcome)
    OUTCOME_PEER_TIMEOUT: return CAUSE_PEER_TIMEOUT;
    OUTCOME_LEADER_ABORT: return CAUSE_PEER_ABORT;
    default:              return CAUSE_NONE;
  endcase
endfunction

function automatic bit outcome_completes(alone_outcome_e outcome);
  return outcome == OUTCOME_DONE || outcome == OUTCOME_DONE_LATE;
endfunction

// Result and timing of the leader's change when the follower was reset
function automatic void check_leader_result(alone_outcome_e outcome, string what);
  lx_dvfs_result_e result = outcome_completes(outcome) ? DVFS_DONE : DVFS_ABORTED;
  lx_cause_e       cause = outcome_cause(outcome);
  if (alone_result != int'(result) || alone_cause != int'(cause)) begin
    lx_error($sformatf(
             "%s: leader result %0d cause %0d, expected %0d and %0d",
             what,
             alone_result,
             alone_cause,
             result,
             cause
             ));
    return;
  end
  if (outcome == OUTCOME_PEER_TIMEOUT) begin
    longint waited = alone_seen.ack_edge - alone_seen.pde_edge;
    $display("dvfs_reset_one: %s: leader acknowledged %0d cycles after its PDE", what, waited);
    if (alone_seen.pde_edge < 0) lx_error($sformatf("%s: no leader PDE before the abort", what));
    else if (waited < 2 * RESET_ONE_TO_PEER - RESET_ONE_SLACK ||
             waited > 2 * RESET_ONE_TO_PEER + RESET_ONE_STEPS)
      lx_error($sformatf(
               "%s: abort acknowledged %0d cycles after the leader's PDE, two peer timeouts of %0d expected",
               what,
               waited,
               RESET_ONE_TO_PEER
               ));
  end
  if (outcome == OUTCOME_DONE_LATE) begin
    longint waited = alone_seen.ack_edge - alone_seen.go_edge;
    $display("dvfs_reset_one: %s: leader acknowledged %0d cycles after go", what, waited);
    if (waited < RESET_ONE_TO_PEER - RESET_ONE_SLACK ||
        waited > RESET_ONE_TO_PEER + RESET_ONE_LATE_MARGIN)
      lx_error($sformatf(
               "%s: change acknowledged %0d cycles after go, the peer timeout is %0d",
               what,
               waited,
               RESET_ONE_TO_PEER
               ));
  end
endfunction

// A follower that had parked leaves its park on the fall of peer_req and
// waits T_CKCKEH of its point before PDX. One cycle is allowed for its input
// register.
function automatic void check_park_exit(int point, string what);
  longint pdx_ps;
  real    wait_ps;
  pdx_ps = alone_seen.fall_ps < 0 ? -1 : follower_command_ps(CMD_PDX, alone_seen.fall_ps);
  if (pdx_ps < 0) begin
    lx_error($sformatf("%s: no follower PDX after the fall of peer_req", what));
    return;
  end
  wait_ps = real'(RESET_ONE_T_CKCKEH) * real'(TCK_PS[point]) - real'(CLK_PERIOD_PS[point]);
  $display("dvfs_reset_one: %s: follower PDX %0.2f cycles after peer_req fell", what,
           real'(pdx_ps - alone_seen.fall_ps) / real'(CLK_PERIOD_PS[point]));
  if (real'(pdx_ps - alone_seen.fall_ps) < wait_ps)
    lx_error($sformatf(
             "%s: follower PDX %0d ps after peer_req fell, T_CKCKEH of %0d CK not kept",
             what,
             pdx_ps - alone_seen.fall_ps,
             RESET_ONE_T_CKCKEH
             ));
endfunction

// Registers, pins, point and counters of the instance that was not reset
task automatic check_other(int other, alone_outcome_e outcome, int target, int from_point,
                           bit [31:0] changes_before, bit [31:0] aborts_before,
                           bit [31:0] dvfs_before, string what);
  bit [31:0] expected = outcome_status(outcome);
  bit [31:0] data;
  bit [ 7:0] dvfs_expected;
  int        point = outcome_completes(outcome) ? target : from_point;
  bit        aborted = outcome == OUTCOME_PEER_TIMEOUT || outcome == OUTCOME_LEADER_ABORT;

  // Sticky status and pins
  reg_read(other, REG_IRQ_STATUS, data);
  if (data != expected)
    lx_error($sformatf("%s: i%0d IRQ_STATUS %08h, expected %08h", what, other, data, expected));
  expect_pins(other, (expected & ST_EVENT_BITS) != 0, (expected & ST_ERROR_BITS) != 0, what);

  // Counters and the DVFS register
  reg_read(other, REG_CNT_CHANGE, data);
  if (data != changes_before + 32'(outcome_completes(outcome)))
    lx_error($sformatf("%s: i%0d CNT_CHANGE %0d, was %0d", what, other, data, changes_before));
  reg_read(other, REG_CNT_ABORT, data);
  if (data != aborts_before + 32'(aborted))
    lx_error($sformatf("%s: i%0d CNT_ABORT %0d, was %0d", what, other, data, aborts_before));
  reg_read(other, REG_DVFS, data);
  if (outcome == OUTCOME_NONE) dvfs_expected = dvfs_before[7:0];
  else
    dvfs_expected = {
      4'(outcome_cause(outcome)), aborted ? 2'(DVFS_ABORTED) : 2'(DVFS_DONE), 2'(target)
    };
  if (data[7:0] != dvfs_expected)
    lx_error($sformatf(
             "%s: i%0d DVFS %08h, expected %02h after %s",
             what,
             other,
             data,
             dvfs_expected,
             outcome.name()
             ));

  // DVFS acknowledge
  if (other == FOLLOWER && alone_seen.follower_acks != 0)
    lx_error($sformatf("%s: follower dvfs_ack_o high in %0d cycles", what, alone_seen.follower_acks
             ));
  if (outcome == OUTCOME_NONE && alone_seen.other_acks != 0)
    lx_error($sformatf("%s: i%0d dvfs_ack_o high with no change", what, other));

  check_point(1 << other, point, what);
endtask

// ---------------------------------------------------------------------------
// First accesses after the reset
// ---------------------------------------------------------------------------
lx_axi_txn alone_standing[$];

// A write and a read per port, presented from the middle of the reset so
// that they stand in the first cycle after INIT_DONE rises
task automatic present_standing(int victim);
  lx_traffic gen = new();
  lx_axi_txn txn;
  gen.random_strobe_pct = 0;
  alone_standing.delete();
  for (int port = 0; port < NUM_PORTS; port++) begin
    masters[victim][port].aw_idle_pct = 0;
    masters[victim][port].ar_idle_pct = 0;
    masters[victim][port].w_idle_pct  = 0;
    masters[victim][port].enabled     = 1'b1;
    for (int write = 0; write < 2; write++) begin
      txn       = new();
      txn.write = write != 0;
      txn.id    = AXI_ID_W'(port);
      txn.addr  = gen.block_address(90, 2 * port + write, 4);
      txn.size  = 3'd4;
      txn.len   = 8'd3;
      txn.burst = AXI_INCR;
      if (txn.write) gen.fill(txn);
      masters[victim][port].push(txn);
      alone_standing.push_back(txn);
    end
  end
endtask

// APB read data may lag STATE by a cycle, so an address taken at the edge
// that sampled a STATE without INIT_DONE is allowed. The first STATE read
// with INIT_DONE bounds the rise from above.
function automatic void check_standing(int victim, longint done_ps, string what);
  longint not_done_ps = fws[victim].not_done_time;
  foreach (alone_standing[i]) begin
    lx_axi_txn txn = alone_standing[i];
    string     kind = txn.write ? "AW" : "AR";
    if (txn.present_time < 0 || txn.present_time >= not_done_ps)
      lx_error($sformatf("%s: %s not standing before INIT_DONE: %s", what, kind, txn.describe()));
    else if (txn.accept_time < 0)
      lx_error($sformatf("%s: standing %s not accepted: %s", what, kind, txn.describe()));
    else if (txn.accept_time < not_done_ps)
      lx_error($sformatf(
               "%s: %s accepted at %0d ps, STATE read at %0d ps had no INIT_DONE",
               what,
               kind,
               txn.accept_time,
               not_done_ps
               ));
    else if (real'(txn.accept_time - done_ps) > period_ps)
      lx_error($sformatf(
               "%s: standing %s accepted %0.1f cycles after the STATE read that showed INIT_DONE",
               what,
               kind,
               real'(txn.accept_time - done_ps) / period_ps
               ));
  end
endfunction

// The APB setup phase falls in cycle 2, the first that is served
task automatic first_apb(int victim, string what);
  bit [31:0] data;
  wait_cycles(2);
  apbs[victim].read(REG_ID, data, 1'b0, 1'b1);
  if (data != ID_VALUE) lx_error($sformatf("%s: ID %08h in the first access", what, data));
  reg_read(victim, REG_STATE, data);
  if (data[0] || data[1] || data[8] || data[9] || data[10])
    lx_error($sformatf("%s: i%0d STATE %08h after its reset", what, victim, data));
  reg_read(victim, REG_IRQ_STATUS, data);
  if (data != 32'h0)
    lx_error($sformatf("%s: i%0d IRQ_STATUS %08h after its reset", what, victim, data));
endtask

// ---------------------------------------------------------------------------
// One case
// ---------------------------------------------------------------------------
int alone_cases;
int alone_failed;

// Both instances are reset and brought up at point 0 again
task automatic recover_pair();
  alone_cancel = 1'b1;
  while (alone_busy) @(posedge clk);
  alone_cancel = 1'b0;
  alone_watch  = 1'b0;
  alone_unload(LEADER);
  alone_unload(FOLLOWER);
  reset_dut();
  clear_plans();
  wait_cycles(4);
  bring_up(2'b11, 0);
  write_clock_wait(LEADER);
  write_clock_wait(FOLLOWER);
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
endtask

// Leader CHANGE_BUSY low, polled as firmware would before a follower bring-up
task automatic wait_leader_idle(string what, output bit idle);
  bit     [31:0] state;
  longint        begin_cycle = cycle;
  idle = 1'b0;
  while (cycle - begin_cycle <= RESET_ONE_CHANGE_BOUND) begin
    reg_read(LEADER, REG_STATE, state);
    if (!state[1]) begin
      idle = 1'b1;
      return;
    end
  end
  lx_error($sformatf(
           "%s: leader CHANGE_BUSY still set after %0d cycles", what, RESET_ONE_CHANGE_BOUND));
endtask

// Follower CHANGE_BUSY low after a reset of the leader
task automatic wait_follower_idle(string what, output bit idle);
  bit     [31:0] state;
  longint        begin_cycle = cycle;
  idle = 1'b0;
  while (cycle - begin_cycle <= RESET_ONE_RESUME_BOUND) begin
    reg_read(FOLLOWER, REG_STATE, state);
    if (!state[1]) begin
      idle = 1'b1;
      return;
    end
  end
  lx_error($sformatf(
           "%s: follower CHANGE_BUSY still set %0d cycles after the leader reset",
           what,
           RESET_ONE_RESUME_BOUND
           ));
endtask

task automatic reset_one_case(int victim, bit in_change, reset_step_e step, int row);
  int                    other = 1 - victim;
  string                 what;
  string                 role_name;
  lx_traffic             gen = alone_traffic();
  bit                    speed_up;
  bit                    hold;
  bit                    reached;
  bit                    idle;
  bit                    done;
  int                    target;
  int                    from_point;
  int                    hold_cycles;
  int                    errors_before = error_count;
  alone_outcome_e        outcome;
  alone_scan_t           scan;
  bit             [31:0] changes_before;
  bit             [31:0] aborts_before;
  bit             [31:0] dvfs_before;
  longint                begin_cycle;
  longint                done_ps;

  role_name = role_of(victim);
  what = in_change ? {role_name, " reset in ", step.name()} : {role_name, " reset with no change"};
  alone_cases++;

  // Both loaded at the starting point
  alone_load(LEADER, gen);
  alone_load(FOLLOWER, gen);
  wait_cycles(400);
  speed_up = in_change && (step == STEP_RAISE || step == STEP_CLOCK_UP);
  target   = 1;
  if (speed_up) begin
    pair_change(1, {what, ", slow-down before the case"}, done);
    if (!done) begin
      alone_failed++;
      recover_pair();
      return;
    end
    target = 0;
    wait_cycles(200);
  end
  from_point = clock_point();

  // Status cleared and counters noted
  reg_write(LEADER, REG_IRQ_STATUS, 32'hffff_ffff);
  reg_write(FOLLOWER, REG_IRQ_STATUS, 32'hffff_ffff);
  reg_read(other, REG_CNT_CHANGE, changes_before);
  reg_read(other, REG_CNT_ABORT, aborts_before);
  reg_read(other, REG_DVFS, dvfs_before);

  // A follower with write data held back cannot park, and a leader with
  // write data held back makes no handshake request.
  hold = in_change && (victim == FOLLOWER ? step < STEP_PARK : step < STEP_GO);
  if (hold) hold_write_data(victim, 1'b1);

  // Request and the step
  for (int inst = 0; inst < NUM_INST; inst++) trace[inst].delete();
  arm_watch(victim);
  scan    = '{default: 0};
  reached = 1'b1;
  if (in_change) begin
    fork
      alone_request(target);
    join_none
    begin_cycle = cycle;
    reached     = 1'b0;
    wait_cycles(2);
    while (cycle - begin_cycle <= RESET_ONE_CHANGE_BOUND) begin
      if (other_step_reached(victim, step, scan)) begin
        reached = 1'b1;
        break;
      end
      @(posedge clk);
    end
  end else begin
    wait_cycles($urandom_range(200, 800));
  end
  if (!reached) begin
    lx_error($sformatf("%s: step not reached in %0d cycles", what, RESET_ONE_CHANGE_BOUND));
    alone_failed++;
    recover_pair();
    return;
  end
  lx_cover({"reset_one_", role_name, "_", in_change ? step.name() : "idle"});

  // Reset of the victim at the next edge, with addresses presented from the
  // middle of it
  alone_stop[victim] = 1'b1;
  if (victim == LEADER) alone_cancel = 1'b1;
  hold_cycles = $urandom_range(4, 16);
  fork
    reset_one(victim, hold_cycles);
    begin
      wait_cycles(3);
      present_standing(victim);
    end
  join
  trace[victim].delete();
  first_apb(victim, what);
  if (victim == LEADER) begin
    while (alone_busy) @(posedge clk);
    alone_cancel = 1'b0;
  end
  if (alone_seen.handshake_edge >= 0 && alone_seen.handshake_edge <= alone_seen.reset_edge &&
      !(alone_seen.go_edge >= 0 && alone_seen.go_edge <= alone_seen.reset_edge) && victim == LEADER)
    lx_error($sformatf("%s: the leader had raised a handshake request before its reset", what));

  // Outcome on the other instance
  outcome = expected_outcome(victim, in_change);
  if (hold && victim == FOLLOWER && alone_seen.park_edge >= 0 && alone_seen.park_edge <= alone_seen.reset_edge)
    lx_error($sformatf("%s: follower parked with write data of an accepted AW held back", what));
  $display("dvfs_reset_one: %s (reset held %0d cycles): %s expected on the %s", what, hold_cycles,
           outcome.name(), role_of(other));
  idle = 1'b1;
  if (victim == FOLLOWER) begin
    if (in_change) begin
      while (alone_busy) @(posedge clk);
      idle = alone_result >= 0;
      if (idle) check_leader_result(outcome, what);
    end else begin
      wait_cycles(RESET_ONE_TO_PEER);
    end
  end else begin
    if (in_change) wait_follower_idle(what, idle);
    else wait_cycles(RESET_ONE_TO_PEER);
    if (outcome == OUTCOME_LEADER_ABORT && alone_seen.park_edge >= 0 &&
        alone_seen.park_edge <= alone_seen.reset_edge) begin
      lx_cover("reset_one_parked_follower_abort");
      check_park_exit(from_point, what);
    end
  end
  if (!idle) begin
    $display("dvfs_reset_one: %s: the other instance hung, both instances reset", what);
    alone_failed++;
    recover_pair();
    return;
  end
  check_other(other, outcome, target, from_point, changes_before, aborts_before, dvfs_before, what);
  alone_watch = 1'b0;

  // Every burst the other instance accepted completes
  alone_unload(other);
  wait_idle(1 << other, RESET_ONE_CHANGE_BOUND);

  // Bring-up at the point of the running clock, a follower only with no
  // change in progress on the leader
  if (victim == FOLLOWER) wait_leader_idle(what, idle);
  if (!idle) begin
    alone_failed++;
    recover_pair();
    return;
  end
  bring_up(1 << victim, clock_point());
  done_ps = apbs[victim].last_sample_time;
  check_standing(victim, done_ps, what);
  check_first_commands(victim, what);
  write_clock_wait(victim);
  set_backpressure(victim, 90, 10);
  wait_idle(1 << victim, RESET_ONE_CHANGE_BOUND);

  // A full change of the pair and back, then data read back
  alone_load(LEADER, gen);
  alone_load(FOLLOWER, gen);
  wait_cycles(600);
  pair_change(2, {what, ", change to point 2 afterwards"}, done);
  if (done) pair_change(0, {what, ", change to point 0 afterwards"}, done);
  alone_unload(LEADER);
  alone_unload(FOLLOWER);
  wait_idle(2'b11, RESET_ONE_CHANGE_BOUND);
  write_read_back(2'b11, row);

  if (error_count != errors_before) begin
    $display("dvfs_reset_one: %s failed with %0d errors, both instances reset", what,
             error_count - errors_before);
    alone_failed++;
    recover_pair();
  end
endtask

// ---------------------------------------------------------------------------
// dvfs_reset_one
// ---------------------------------------------------------------------------
task automatic test_dvfs_reset_one();
  int row = 60;
  start_pair(RESET_ONE_TO_HS, RESET_ONE_TO_PEER, RESET_ONE_TO_DRAIN);
  error_limit = 400;
  write_clock_wait(LEADER);
  write_clock_wait(FOLLOWER);
  set_backpressure(LEADER, 90, 10);
  set_backpressure(FOLLOWER, 90, 10);
  trace_on[LEADER]   = 1'b1;
  trace_on[FOLLOWER] = 1'b1;
  alone_cases        = 0;
  alone_failed       = 0;
  fork
    watch_pair();
  join_none

  for (int pass = 0; pass < NUM_INST; pass++) begin
    int victim = pass == 0 ? LEADER : FOLLOWER;
    reset_one_case(victim, 1'b0, STEP_DRAIN, row++);
    for (int index = int'(STEP_DRAIN); index <= int'(STEP_RESUME); index++) begin
      reset_step_e step = reset_step_e'(index);
      if (victim == LEADER && !leader_step_allowed(step)) begin
        $display(
            "dvfs_reset_one: leader reset in %s skipped, section 9.6 allows none from the first handshake request to go or abort",
            step.name());
        continue;
      end
      reset_one_case(victim, 1'b1, step, row++);
    end
  end
  trace_on[LEADER]   = 1'b0;
  trace_on[FOLLOWER] = 1'b0;
  $display("dvfs_reset_one: %0d cases, %0d failed", alone_cases, alone_failed);
endtask
