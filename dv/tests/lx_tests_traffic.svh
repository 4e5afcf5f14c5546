// =============================================================================
// lx_tests_traffic.svh : traffic and ordering tests
// =============================================================================

// Bursts per port, scaled by +COUNT
function automatic int burst_count(int default_count);
  int count;
  if ($value$plusargs("COUNT=%d", count)) return count;
  return default_count;
endfunction

task automatic run_ports(int inst, lx_traffic gen, int count, int window = 16);
  fork
    traffic(inst, 0, gen, count, window);
    traffic(inst, 1, gen, count, window);
    traffic(inst, 2, gen, count, window);
  join
endtask

// The random tests load both instances, each with its own stream
task automatic run_both(lx_traffic gen, int count, int window = 16);
  fork
    run_ports(LEADER, gen, count, window);
    run_ports(FOLLOWER, gen, count, window);
  join
endtask

task automatic start_both(int ready_pct, int idle_pct);
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b11);
  set_backpressure(LEADER, ready_pct, idle_pct);
  set_backpressure(FOLLOWER, ready_pct, idle_pct);
endtask

// ---------------------------------------------------------------------------
// random
// ---------------------------------------------------------------------------
task automatic test_random();
  lx_traffic gen = new();
  start_both(70, 15);
  gen.row_count   = 16;
  gen.block_count = 8;
  run_both(gen, burst_count(500));
  wait_idle(2'b11);
endtask

// ---------------------------------------------------------------------------
// same_address: four blocks shared by every port
// ---------------------------------------------------------------------------
task automatic test_same_address();
  lx_traffic gen = new();
  start_both(80, 10);
  gen.row_count   = 1;
  gen.bank_mask   = 8'b0000_0011;
  gen.block_count = 2;
  gen.max_len     = 3;
  gen.narrow_pct  = 25;
  gen.beyond_pct  = 0;
  run_both(gen, burst_count(400), 8);
  wait_idle(2'b11);
endtask

// ---------------------------------------------------------------------------
// id_order: long bursts, many per ID
// ---------------------------------------------------------------------------
task automatic test_id_order();
  lx_traffic gen = new();
  start_both(85, 5);
  gen.read_pct    = 70;
  gen.row_count   = 8;
  gen.block_count = 32;
  gen.max_len     = 63;
  gen.long_pct    = 25;
  gen.fixed_pct   = 5;
  gen.beyond_pct  = 1;
  run_both(gen, burst_count(80), 24);
  wait_idle(2'b11);
endtask

// ---------------------------------------------------------------------------
// rmw_one_bank: a read and a dependent write to each block, one bank
// ---------------------------------------------------------------------------
task automatic rmw_pairs(int port, lx_traffic gen, int count);
  lx_axi_master master = masters[LEADER][port];
  lx_axi_txn    read_txn;
  lx_axi_txn    write_txn;
  for (int n = 0; n < count; n++) begin
    while (master.pending() >= 12) @(posedge clk);
    read_txn        = gen.make(1'b0);
    write_txn       = gen.make(1'b1);
    write_txn.addr  = read_txn.addr;
    write_txn.len   = read_txn.len;
    write_txn.size  = read_txn.size;
    write_txn.burst = read_txn.burst;
    gen.fill(write_txn);
    master.push(read_txn);
    master.push(write_txn);
  end
endtask

task automatic test_rmw_one_bank();
  lx_traffic gen = new();
  fws[LEADER].wm_high = 2;
  fws[LEADER].wm_low  = 1;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 90, 5);
  gen.bank_mask         = 8'b0000_1000;
  gen.row_count         = 4;
  gen.block_count       = 8;
  gen.block_64          = 1'b1;
  gen.beyond_pct        = 0;
  gen.lock_pct          = 0;
  gen.random_strobe_pct = 40;
  fork
    rmw_pairs(0, gen, burst_count(150));
    rmw_pairs(1, gen, burst_count(150));
    rmw_pairs(2, gen, burst_count(150));
  join
  wait_idle(2'b01);
endtask

// ---------------------------------------------------------------------------
// starve: latency bound under one-sided load
// ---------------------------------------------------------------------------
// An entry over the age cap issues in either mode, behind at most the queue
// and the port's own buffer, one row cycle each, plus two all-bank refreshes.
localparam int STARVE_AGE_CAP = 128;

function automatic int row_cycle_clk();
  int write_ck;
  int read_ck;
  write_ck = tim_reg(0, TIX_RCD) + tim_reg(0, TIX_WL) + 16 + tim_reg(0, TIX_WR) +
      tim_reg(0, TIX_RP_PB);
  read_ck = tim_reg(0, TIX_RAS) + tim_reg(0, TIX_RP_PB);
  return ((write_ck > read_ck ? write_ck : read_ck) + NUM_PHASES - 1) / NUM_PHASES;
endfunction

function automatic int starve_bound();
  return STARVE_AGE_CAP + (QDEPTH + NUM_SLOTS) * row_cycle_clk() +
      2 * ((tim_reg(0, TIX_RFC_AB) + NUM_PHASES - 1) / NUM_PHASES) + 64;
endfunction

bit stream_stop;
lx_axi_txn stream_log[NUM_INST][NUM_PORTS][$];

task automatic stream(int inst, int port, lx_traffic gen, bit write, int window);
  lx_axi_master master = masters[inst][port];
  lx_axi_txn    txn;
  while (!stream_stop) begin
    if (master.pending() >= window) begin
      @(posedge clk);
      continue;
    end
    txn = gen.make(write);
    master.push(txn);
    stream_log[inst][port].push_back(txn);
  end
endtask

// Random bursts, reads and writes by the generator's mix
task automatic mixed_stream(int inst, int port, lx_traffic gen, int window);
  lx_axi_master master = masters[inst][port];
  while (!stream_stop) begin
    if (master.pending() >= window) begin
      @(posedge clk);
      continue;
    end
    master.push(gen.make($urandom_range(99) >= gen.read_pct));
  end
endtask

task automatic count_written(int port, int count);
  while (masters[LEADER][port].writes_done < count) @(posedge clk);
  stream_stop = 1'b1;
endtask

function automatic void check_latency(string what, lx_axi_txn log[$], int bound);
  longint worst = 0;
  longint cycles;
  foreach (log[i]) begin
    if (log[i].done_time < 0 || log[i].accept_time < 0) continue;
    cycles = (log[i].done_time - log[i].accept_time) / CLK_PERIOD_PS[0];
    if (cycles > worst) worst = cycles;
    if (cycles > bound)
      lx_error($sformatf("%s took %0d cycles, bound %0d: %s", what, cycles, bound, log[i].describe()
               ));
  end
  $display("%s: %0d bursts, worst %0d cycles, bound %0d", what, log.size(), worst, bound);
  if (log.size() == 0) lx_error($sformatf("%s: no bursts", what));
endfunction

task automatic test_starve();
  lx_traffic reads = new();
  lx_traffic writes = new();
  lx_axi_txn read_log       [$];
  fws[LEADER].age_cap   = STARVE_AGE_CAP;
  fws[FOLLOWER].age_cap = STARVE_AGE_CAP;
  start_both(100, 0);
  reads.block_64           = 1'b1;
  reads.bank_mask          = 8'b0000_1111;
  reads.row_count          = 4;
  reads.block_count        = 32;
  reads.beyond_pct         = 0;
  writes.block_64          = 1'b1;
  writes.bank_mask         = 8'b0000_1111;
  writes.row_base          = 8;
  writes.row_count         = 4;
  writes.block_count       = 32;
  writes.beyond_pct        = 0;
  writes.random_strobe_pct = 0;

  // One writer against two readers
  for (int inst = 0; inst < NUM_INST; inst++)
  for (int port = 0; port < NUM_PORTS; port++) stream_log[inst][port].delete();
  stream_stop = 1'b0;
  fork
    stream(LEADER, 0, writes, 1'b1, 16);
    stream(LEADER, 1, reads, 1'b0, 16);
    stream(LEADER, 2, reads, 1'b0, 16);
    stream(FOLLOWER, 0, writes, 1'b1, 16);
    stream(FOLLOWER, 1, reads, 1'b0, 16);
    stream(FOLLOWER, 2, reads, 1'b0, 16);
    count_written(0, burst_count(300));
  join
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    read_log = {stream_log[inst][1], stream_log[inst][2]};
    check_latency($sformatf("i%0d write under two read streams", inst), stream_log[inst][0],
                  starve_bound());
    check_latency($sformatf("i%0d reads beside one write stream", inst), read_log,
                  starve_bound());
  end

  // One lone reader against two writers
  for (int inst = 0; inst < NUM_INST; inst++)
  for (int port = 0; port < NUM_PORTS; port++) stream_log[inst][port].delete();
  stream_stop = 1'b0;
  fork
    stream(LEADER, 1, writes, 1'b1, 16);
    stream(LEADER, 2, writes, 1'b1, 16);
    stream(FOLLOWER, 1, writes, 1'b1, 16);
    stream(FOLLOWER, 2, writes, 1'b1, 16);
    begin
      fork
        lone_reader(LEADER, reads, burst_count(300) / 6);
        lone_reader(FOLLOWER, reads, burst_count(300) / 6);
      join
      stream_stop = 1'b1;
    end
  join
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++)
  check_latency($sformatf("i%0d lone read under two write streams", inst), stream_log[inst][0],
                starve_bound());
endtask

task automatic lone_reader(int inst, lx_traffic reads, int count);
  for (int n = 0; n < count; n++) begin
    lx_axi_txn txn = reads.make(1'b0);
    masters[inst][0].push(txn);
    stream_log[inst][0].push_back(txn);
    while (!masters[inst][0].idle()) @(posedge clk);
    wait_cycles($urandom_range(20, 60));
  end
endtask

// ---------------------------------------------------------------------------
// same_cycle: one block on three ports at once
// ---------------------------------------------------------------------------
task automatic test_same_cycle();
  lx_traffic                  gen = new();
  lx_axi_txn                  txn         [NUM_PORTS];
  int                         delay       [NUM_PORTS];
  int                         offset;
  bit        [AXI_ADDR_W-1:0] block;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 100, 0);
  gen.row_count   = 2;
  gen.bank_mask   = 8'b0001_0001;
  gen.block_count = 2;
  gen.beyond_pct  = 0;
  gen.lock_pct    = 0;
  for (int round = 0; round < burst_count(300); round++) begin
    block = gen.pick_block();
    for (int port = 0; port < NUM_PORTS; port++) begin
      txn[port]       = new();
      txn[port].write = $urandom_range(1);
      txn[port].id    = AXI_ID_W'($urandom_range(AXI_IDS - 1));
      txn[port].size  = ($urandom_range(3) == 0) ? 3'($urandom_range(3)) : 3'd4;
      txn[port].burst = AXI_INCR;
      offset          = ($urandom_range(63) >> txn[port].size) << txn[port].size;
      txn[port].addr  = block + AXI_ADDR_W'(offset);
      txn[port].len   = 8'($urandom_range(3));

      // The burst stays inside the block
      while ((offset >> txn[port].size) + int'(txn[port].len) >= (64 >> txn[port].size)) begin
        txn[port].len--;
      end
      if (txn[port].write) gen.fill(txn[port]);
      delay[port] = ($urandom_range(2) == 0) ? $urandom_range(1, 3) : 0;
    end
    for (int step = 0; step <= 3; step++) begin
      for (int port = 0; port < NUM_PORTS; port++)
      if (delay[port] == step) masters[LEADER][port].push(txn[port]);
      @(posedge clk);
    end
    wait_idle(2'b01);
  end
endtask

// ---------------------------------------------------------------------------
// refresh_reads: 64-byte reads with per-bank refresh at four times the rate
// ---------------------------------------------------------------------------
task automatic test_refresh_reads();
  lx_traffic gen = new();
  longint    refpb_before [NUM_INST];
  longint    refpb;
  longint    pairs        [NUM_INST];
  longint    begin_cycle;
  fws[LEADER].ref_rate   = RATE_FOUR;
  fws[FOLLOWER].ref_rate = RATE_FOUR;
  start_both(100, 0);
  gen.block_64          = 1'b1;
  gen.row_count         = 4;
  gen.block_count       = 8;
  gen.beyond_pct        = 0;
  gen.random_strobe_pct = 0;

  // Fill the blocks, then read them at random
  gen.read_pct          = 0;
  run_both(gen, 90);
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    refpb_before[inst] = cmd_count[inst][CMD_REFPB];
    pairs[inst]        = pair_cycles[inst];
  end
  begin_cycle  = cycle;
  gen.read_pct = 100;
  run_both(gen, burst_count(1500), 24);
  wait_idle(2'b11);
  for (int inst = 0; inst < NUM_INST; inst++) begin
    refpb       = cmd_count[inst][CMD_REFPB] - refpb_before[inst];
    pairs[inst] = pair_cycles[inst] - pairs[inst];
    $display("refresh_reads i%0d: %0d REFPB and %0d cycles with two commands in %0d cycles", inst,
             refpb, pairs[inst], cycle - begin_cycle);
    if (refpb < (cycle - begin_cycle) / (2 * (tim_reg(0, TIX_REFI) >> 5)))
      lx_error($sformatf(
               "i%0d only %0d REFPB in %0d cycles at four times the rate",
               inst,
               refpb,
               cycle - begin_cycle
               ));
    if (pairs[inst] == 0) lx_error($sformatf("i%0d no cycle carried two commands", inst));
  end
endtask

// ---------------------------------------------------------------------------
// strobes: zero and sparse strobes in random traffic
// ---------------------------------------------------------------------------
task automatic test_strobes();
  lx_traffic gen = new();
  start_both(75, 10);
  gen.row_count         = 4;
  gen.block_count       = 8;
  gen.read_pct          = 45;
  gen.zero_strobe_pct   = 20;
  gen.sparse_strobe_pct = 30;
  gen.random_strobe_pct = 20;
  run_both(gen, burst_count(400));
  wait_idle(2'b11);
endtask

// ---------------------------------------------------------------------------
// urgency_toggle: port 0's urgency flips every cycle against two read streams
// ---------------------------------------------------------------------------
localparam int TOGGLE_AGE_CAP = 128;
localparam int TOGGLE_CYCLES = 20000;

// The starvation bound with its queue term counted twice. Port 0 keeps one
// burst open at a time, so at most one of its urgent chunks can pass a
// waiting entry for each entry that entry waits for.
function automatic int toggle_bound();
  return TOGGLE_AGE_CAP + 2 * (QDEPTH + NUM_SLOTS) * row_cycle_clk() +
      2 * ((tim_reg(0, TIX_RFC_AB) + NUM_PHASES - 1) / NUM_PHASES) + 64;
endfunction

task automatic toggle_urgency(int inst, int port);
  while (!stream_stop) begin
    @(posedge clk);
    urgent[inst][port] <= ~urgent[inst][port];
  end
  urgent[inst][port] <= 1'b0;
endtask

task automatic test_urgency_toggle();
  lx_traffic others = new();
  lx_traffic toggled = new();
  lx_axi_txn other_log[$];
  longint    done_before;
  fws[LEADER].age_cap = TOGGLE_AGE_CAP;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 100, 0);

  // Every burst goes to bank 2, the toggled port to rows the others never use
  others.block_64     = 1'b1;
  others.bank_mask    = 8'b0000_0100;
  others.row_count    = 4;
  others.block_count  = 32;
  others.beyond_pct   = 0;
  others.lock_pct     = 0;
  toggled.block_64    = 1'b1;
  toggled.bank_mask   = 8'b0000_0100;
  toggled.row_base    = 4;
  toggled.row_count   = 4;
  toggled.block_count = 32;
  toggled.beyond_pct  = 0;
  toggled.lock_pct    = 0;

  for (int port = 0; port < NUM_PORTS; port++) stream_log[LEADER][port].delete();
  done_before = masters[LEADER][1].reads_done + masters[LEADER][2].reads_done;
  stream_stop = 1'b0;
  fork
    stream(LEADER, 0, toggled, 1'b0, 1);
    stream(LEADER, 1, others, 1'b0, 16);
    stream(LEADER, 2, others, 1'b0, 16);
    toggle_urgency(LEADER, 0);
    begin
      wait_cycles(TOGGLE_CYCLES);
      stream_stop = 1'b1;
    end
  join
  $display("urgency_toggle: %0d reads of ports 1 and 2 and %0d of port 0 done in %0d cycles",
           masters[LEADER][1].reads_done + masters[LEADER][2].reads_done - done_before,
           masters[LEADER][0].reads_done, TOGGLE_CYCLES);
  wait_idle(2'b01);
  other_log = {stream_log[LEADER][1], stream_log[LEADER][2]};
  check_latency("toggled port", stream_log[LEADER][0], toggle_bound());
  check_latency("ports beside the toggled one", other_log, toggle_bound());
endtask
