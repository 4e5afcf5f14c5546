// =============================================================================
// bank_passturn.svh : slot arbiter pass turn under a starving stream
// =============================================================================

// ---------------------------------------------------------------------------
// Pass turn settings
// ---------------------------------------------------------------------------
localparam int PASS_LIMIT = 4;
localparam int TURN_ROUNDS = 3;
localparam int TURN_WARMUP = 200;
localparam int TURN_TIMEOUT = 3000;
localparam int TURN_STREAM_DEPTH = 2;
localparam string TURN_KNOWN_FILE = "dv/tests/cases/known_issues.txt";
localparam string TURN_KNOWN_NAME = "unit-bank/pass_turn";

// A candidate reaches the slots two cycles after it is first presented at
// the earliest, so a chance to issue counts only from then on. The case
// checks that no command comes sooner, because an earlier one would make
// the count miss losses.
localparam int TURN_SETTLE = 2;

// The arbiter registers its winner, so a bank may still lose once in the
// cycle after the turn has come free
localparam int TURN_GRACE = 1;

// tRRD and tFAW allow an ACT every fourth cycle and tCCD a BL16 column
// command every second one. The short row cycle keeps an ACT of some miss
// bank ready at nearly every chance.
function automatic lx_timing_t timing_turn();
  lx_timing_t t;
  t         = timing_3200();
  t.t_rcd   = 16;
  t.t_rp_pb = 16;
  t.t_ras   = 36;
  t.t_rtp   = 8;
  return t;
endfunction

// ---------------------------------------------------------------------------
// Losses of the four-CK slot
// ---------------------------------------------------------------------------
// A bank could issue its next four-CK command (ACT on a closed bank, the
// column command on its open row) in a cycle when its candidate has stood
// for TURN_SETTLE cycles and the command meets every timing rule and the CA
// bus in some slot of that cycle. It loses when another bank's four-CK
// command takes that cycle. The turn bounds the losses at PASS_LIMIT, and a
// further loss is allowed only while another bank that has lost PASS_LIMIT
// times can hold the turn. Losses to commands of the bank's own kind (ACT to
// ACT, column to column) are also counted alone. That count must meet the
// bound even while the case is listed as a known issue.
typedef enum int {
  WANT_NONE,
  WANT_ACT,
  WANT_COLUMN
} turn_want_e;

bit                         turn_watch;
bit                         turn_known;
turn_want_e                 turn_want        [NUM_BANKS];
bit         [ROW_MAX_W-1:0] turn_row         [NUM_BANKS];
bit         [   QIDX_W-1:0] turn_qidx        [NUM_BANKS];
bit                         turn_cand_valid  [NUM_BANKS];
lx_cand_t                   turn_cand        [NUM_BANKS];
longint                     turn_cand_since  [NUM_BANKS];
int                         turn_losses      [NUM_BANKS];
int                         turn_kind_losses [NUM_BANKS];
longint                     turn_first       [NUM_BANKS];
longint                     turn_limit_cycle [NUM_BANKS];
longint                     turn_kind_cycle  [NUM_BANKS];
longint                     turn_limit_last  [NUM_BANKS];
int                         turn_last_losses [NUM_BANKS];
longint                     turn_last_wait   [NUM_BANKS];
int                         turn_most_losses;
int                         turn_min_latency;
int                         turn_faults;
int                         turn_kind_faults;

function automatic lx_cmd_e turn_cmd(input int b);
  if (turn_want[b] == WANT_ACT) return CMD_ACT;
  return cand.best[b].write ? CMD_WR : CMD_RD;
endfunction

function automatic logic [ROW_MAX_W-1:0] turn_addr(input int b);
  if (turn_want[b] == WANT_ACT) return cand.best[b].row;
  return ROW_MAX_W'({cand.best[b].ccol, 4'b0000});
endfunction

// Against the commands of the cycles before
function automatic bit turn_could_issue(input int b);
  lx_cmd_e c;
  c = turn_cmd(b);
  for (int p = 0; p < NUM_PHASES; p++) begin
    longint t;
    bit     ok;
    t  = 4 * cycle + p;
    ok = t >= m_ca_free;
    foreach (history[i]) begin
      longint g;
      g = min_gap(history[i], c, b, cand.best[b].bl32, cand.best[b].masked);
      if (g >= 0 && t < history[i].t + g) ok = 0;
    end
    if (c == CMD_ACT && acts_in_faw(t) >= 4) ok = 0;
    if (ok) return 1;
  end
  return 0;
endfunction

function automatic bit turn_same(input int b);
  return cand.best[b].qidx == turn_cand[b].qidx && cand.best[b].write == turn_cand[b].write
        && cand.best[b].row == turn_cand[b].row && cand.best[b].ccol == turn_cand[b].ccol;
endfunction

function automatic bit turn_other_at_limit(input int b);
  for (int k = 0; k < NUM_BANKS; k++) begin
    if (k != b && turn_limit_last[k] >= cycle - TURN_GRACE) return 1;
  end
  return 0;
endfunction

// A case listed in the known issues reports its faults without failing
function automatic bit turn_listed();
  int    fd;
  string line;
  string name;
  bit    found;
  found = 0;
  fd    = $fopen(TURN_KNOWN_FILE, "r");
  if (fd == 0) return 0;
  forever begin
    if ($fgets(line, fd) == 0) break;
    if ($sscanf(line, "known: %s", name) == 1 && name == TURN_KNOWN_NAME) found = 1;
  end
  $fclose(fd);
  return found;
endfunction

task automatic turn_fault(input string msg);
  turn_faults++;
  if (turn_known) $display("KNOWN ISSUE cycle %0d: %s", cycle, msg);
  else fail(msg);
endtask

task automatic turn_reset();
  for (int b = 0; b < NUM_BANKS; b++) begin
    turn_want[b]        = WANT_NONE;
    turn_cand_valid[b]  = 0;
    turn_cand_since[b]  = cycle;
    turn_losses[b]      = 0;
    turn_kind_losses[b] = 0;
    turn_first[b]       = -1;
    turn_limit_cycle[b] = -1;
    turn_kind_cycle[b]  = -1;
    turn_limit_last[b]  = -1000;
    turn_last_losses[b] = -1;
    turn_last_wait[b]   = -1;
  end
endtask

// Runs between the edges, when the slots show this cycle's commands and
// the history holds those of the cycles before
always @(negedge clk) begin
  if (rst_n && turn_watch) begin
    int                         long_bank;
    lx_cmd_e                    long_cmd;
    logic       [ROW_MAX_W-1:0] long_addr;
    turn_want_e                 want;
    bit                         issued;
    bit                         chance;
    bit                         past_limit;
    bit                         past_kind_limit;
    lx_cmd_e                    loser;
    lx_cmd_e                    winner;

    long_bank = -1;
    long_cmd  = CMD_NOP;
    long_addr = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (is_long(cmd.slot[p].cmd)) begin
        long_bank = int'(cmd.slot[p].bank);
        long_cmd  = cmd.slot[p].cmd;
        long_addr = cmd.slot[p].addr;
      end
    end

    // A bank waits for the turn until its command issues
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (turn_losses[b] >= PASS_LIMIT && turn_want[b] != WANT_NONE) turn_limit_last[b] = cycle;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      // Candidate age, which a change of rank alone does not restart
      if (cand.cand_valid[b] != turn_cand_valid[b] || (cand.cand_valid[b] && !turn_same(b))) begin
        turn_cand_valid[b] = cand.cand_valid[b];
        turn_cand[b]       = cand.best[b];
        turn_cand_since[b] = cycle;
      end

      // Next four-CK command, counted afresh when it changes
      want = WANT_NONE;
      if (cand.cand_valid[b]) begin
        if (!m_open[b]) want = WANT_ACT;
        else if (m_row[b] == cand.best[b].row) want = WANT_COLUMN;
      end
      if (want != turn_want[b] || (want == WANT_ACT && turn_row[b] != cand.best[b].row)
            || (want == WANT_COLUMN && turn_qidx[b] != cand.best[b].qidx)) begin
        turn_want[b]        = want;
        turn_row[b]         = cand.best[b].row;
        turn_qidx[b]        = cand.best[b].qidx;
        turn_losses[b]      = 0;
        turn_kind_losses[b] = 0;
        turn_first[b]       = cycle;
        turn_limit_cycle[b] = -1;
        turn_kind_cycle[b]  = -1;
      end
      if (want == WANT_NONE) continue;

      // Issued, won for an earlier candidate, or lost
      issued = long_bank == b && long_cmd == turn_cmd(b) && long_addr == turn_addr(b);
      chance = long_bank >= 0 && long_bank != b && cycle - turn_cand_since[b] >= TURN_SETTLE;
      if (issued) begin
        if (cycle - turn_cand_since[b] < turn_min_latency) begin
          turn_min_latency = int'(cycle - turn_cand_since[b]);
        end
        turn_last_losses[b] = turn_losses[b];
        turn_last_wait[b]   = cycle - turn_first[b];
        if (turn_losses[b] > turn_most_losses) turn_most_losses = turn_losses[b];
        turn_want[b] = WANT_NONE;
      end else if (chance && turn_could_issue(b)) begin
        loser  = turn_cmd(b);
        winner = long_cmd;
        turn_losses[b]++;
        if ((winner == CMD_ACT) == (loser == CMD_ACT)) turn_kind_losses[b]++;
        past_limit      = turn_limit_cycle[b] >= 0 && cycle > turn_limit_cycle[b] + TURN_GRACE;
        past_kind_limit = turn_kind_cycle[b] >= 0 && cycle > turn_kind_cycle[b] + TURN_GRACE;
        if (past_kind_limit && !turn_other_at_limit(b)) begin
          turn_faults++;
          turn_kind_faults++;
          fail($sformatf(
               "bank %0d %s lost the slot %0d times to commands of its own kind, the last to bank %0d",
               b,
               loser.name(),
               turn_kind_losses[b],
               long_bank
               ));
        end else if (past_limit && !turn_other_at_limit(b)) begin
          turn_fault($sformatf(
                     "bank %0d %s lost the slot %0d times, the last to bank %0d %s",
                     b,
                     loser.name(),
                     turn_losses[b],
                     long_bank,
                     winner.name()
                     ));
        end
        if (turn_losses[b] == PASS_LIMIT) turn_limit_cycle[b] = cycle;
        if (turn_kind_losses[b] == PASS_LIMIT && turn_kind_cycle[b] < 0) turn_kind_cycle[b] = cycle;
      end
    end
  end
end

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------
bit [ROW_MAX_W-1:0] turn_miss_row   [NUM_BANKS];
bit [   CCOL_W-1:0] turn_stream_col;

function automatic int turn_count(input int b);
  int n;
  n = 0;
  for (int i = 0; i < QDEPTH; i++) if (entry[i].valid && entry[i].bank == BANK_W'(b)) n++;
  return n;
endfunction

task automatic turn_add(input int b, input bit [ROW_MAX_W-1:0] row, input bit [CCOL_W-1:0] ccol);
  for (int i = 0; i < QDEPTH; i++) begin
    if (!entry[i].valid) begin
      entry[i]       = '{default: '0};
      entry[i].valid = 1'b1;
      entry[i].bank  = BANK_W'(b);
      entry[i].row   = row;
      entry[i].ccol  = ccol;
      entry[i].port  = PORT_W'(b % NUM_PORTS);
      entry[i].slot  = SLOT_W'(i % NUM_SLOTS);
      entry[i].born  = cycle;
      return;
    end
  end
endtask

// BL16 row hits to the stream bank, and one read to a new row at a time
// on every other bank but the victim
task automatic turn_feed(input int victim, input int stream);
  for (int n = turn_count(stream); n < TURN_STREAM_DEPTH; n++) begin
    turn_add(stream, turn_miss_row[stream], turn_stream_col);
    turn_stream_col = turn_stream_col + CCOL_W'(1);
  end
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (b == victim || b == stream || turn_count(b) > 0) continue;
    turn_miss_row[b] = turn_miss_row[b] + 1'b1;
    turn_add(b, turn_miss_row[b], '0);
  end
endtask

// The stream bank follows the victim, so after each of its column
// commands the round-robin pointer puts every miss bank ahead of the
// victim's ACT
task automatic phase_pass_turn();
  int     starved;
  int     victim_most;
  longint victim_wait;
  $display("phase: pass turn against a column stream and misses on the other banks");
  set_mixed();
  shuffle_pct        = 0;
  cfg.gcfg.page_idle = 16'd0;
  do_reset(timing_turn());
  traffic_on       = 0;
  refresh_on       = 0;
  turn_known       = turn_listed();
  turn_faults      = 0;
  turn_kind_faults = 0;
  turn_most_losses = 0;
  turn_min_latency = TURN_TIMEOUT;
  starved          = 0;
  victim_most      = 0;
  victim_wait      = 0;

  for (int round = 0; round < TURN_ROUNDS * NUM_BANKS; round++) begin
    int victim;
    int stream;
    int n;
    victim = round % NUM_BANKS;
    stream = (victim + 1) % NUM_BANKS;
    for (int b = 0; b < NUM_BANKS; b++) turn_miss_row[b] = ROW_MAX_W'($urandom_range(65535));
    turn_stream_col = '0;
    turn_reset();
    turn_watch = 1;

    // Streams first, then the victim's read to a closed bank
    for (n = 0; n < TURN_WARMUP; n++) begin
      turn_feed(victim, stream);
      @(negedge clk);
    end
    turn_add(victim, turn_miss_row[victim], '0);
    for (; n < TURN_TIMEOUT; n++) begin
      if (turn_count(victim) == 0) break;
      turn_feed(victim, stream);
      @(negedge clk);
    end
    `FAIL_IF(turn_count(victim) > 0, $sformatf(
             "victim bank %0d still waiting after %0d cycles", victim, TURN_TIMEOUT))

    if (turn_last_losses[victim] >= PASS_LIMIT) starved++;
    if (turn_last_losses[victim] > victim_most) victim_most = turn_last_losses[victim];
    if (turn_last_wait[victim] > victim_wait) victim_wait = turn_last_wait[victim];
    turn_watch = 0;
    drain();
    wait_cycles(20);
  end

  $display(
      "  victim held back %0d times in %0d of %0d rounds, most victim losses %0d, longest victim wait %0d cycles",
      PASS_LIMIT, starved, TURN_ROUNDS * NUM_BANKS, victim_most, victim_wait);
  $display("  most losses of any bank %0d, quickest command %0d cycles after its candidate",
           turn_most_losses, turn_min_latency);
  $display("  %0d losses past the limit, %0d of them also past it when counted by kind%s",
           turn_faults, turn_kind_faults, turn_known ? ", the others listed as a known issue" : "");
  `FAIL_IF(starved == 0, $sformatf("no victim lost the slot %0d times", PASS_LIMIT))
  `FAIL_IF(turn_min_latency < TURN_SETTLE,
           $sformatf("a command issued %0d cycles after its candidate, before the settle time",
                     turn_min_latency))
endtask
