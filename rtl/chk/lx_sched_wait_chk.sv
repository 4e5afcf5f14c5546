// =============================================================================
// lx_sched_wait_chk.sv : scheduler wait bounds of the whole block
// =============================================================================

module lx_sched_wait_chk
  import lx_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic unit_rst_n,

    // Queue
    input logic      [    DEPTH-1:0]            entry_valid,
    input lx_chunk_t [    DEPTH-1:0]            entry,
    input logic      [    DEPTH-1:0][DEPTH-1:0] age,
    input logic      [    DEPTH-1:0][DEPTH-1:0] dep,
    input logic      [    DEPTH-1:0][AGE_W-1:0] wait_count,
    input logic      [NUM_PORTS-1:0]            urgent_q,
    input logic      [NUM_PORTS-1:0]            wbuf_full,

    // Candidates and issue
    input logic     [NUM_BANKS-1:0] cand_valid,
    input lx_cand_t [NUM_BANKS-1:0] best,
    input logic                     issue_valid,
    input logic     [   QIDX_W-1:0] issue_qidx,

    // Firmware command, active timing set and settings
    input logic       fw_mr_busy,
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // Slot arbiter and burst figures the bounds are built on. PASS_LIMIT is the
  // loss count of the arbiter's pass turn, BURST_CK the data time of BL32.
  localparam longint PASS_LIMIT = 4;
  localparam longint SLOT_TURNS = PASS_LIMIT + NUM_BANKS;
  localparam longint BURST_CK = 16;
  localparam longint SELECT_CYCLES = 6;
  localparam longint ISSUE_CYCLES = 2;
  localparam longint WAKE_CYCLES = 8;
  localparam longint MR_WRITES = SW_MR_MAX + 1;
  localparam longint MARGIN_SLACK_CK = 67;
  localparam longint MARGIN_EXTRA = 2;
  localparam longint MARGIN_MAX = 2 ** LIMIT_W - 1;

  // ---------------------------------------------------------------------------
  // Derived bounds
  // ---------------------------------------------------------------------------
  // Interface specification, section 5. Every term is in cycles of the
  // active timing set. A gap of x CK from a command in any slot to the next
  // costs at most ceil((x + 3) / 4) cycles.
  typedef struct {
    logic   valid;
    longint slot_act;
    longint slot_col;
    longint oldest;
    longint kept;
    longint hit;
    longint start;
    longint oldest_bound;
    longint read_bound;
    longint oldest_break;
    longint read_break;
  } bounds_t;

  function automatic longint cycles_of(longint ck);
    return (ck + 6) / 4;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint ceil_div(longint a, longint b);
    return (a + b - 1) / b;
  endfunction

  function automatic bounds_t derive(lx_timing_t t, lx_gcfg_t g);
    bounds_t b;
    longint  rrd;
    longint  burst_wr;
    longint  pre_wait;
    longint  col_wait;
    longint  act_cost;
    longint  slot_pre;
    longint  close_wait;
    longint  per_bank_block;
    longint  all_bank_block;
    longint  interval;
    longint  power;
    longint  sequence_ck;
    longint  margin;
    longint  ahead_units;
    longint  rrd_cost;
    longint  hits_oldest;
    longint  hits_read;
    longint  round;
    longint  share;
    longint  oldest_sum;
    longint  read_sum;

    // Slot waits: own losses, then one turn of every other bank
    rrd = longint'(t.t_rrd);
    b.slot_act = SLOT_TURNS * (1 + cycles_of(max2(rrd, longint'(t.t_faw) - 3 * rrd)));
    b.slot_col = SLOT_TURNS * (1 + cycles_of(max2(2 * longint'(t.t_ccd), longint'(t.t_ccdmw))));
    slot_pre = NUM_BANKS * (1 + cycles_of(longint'(t.t_ppd)));

    // Gaps before the PRE, the ACT and the column command of one entry
    burst_wr = longint'(t.wl) + BURST_CK + longint'(t.t_wr);
    pre_wait = max2(max2(longint'(t.t_ras) - longint'(t.t_rcd), burst_wr), longint'(t.t_rtp) + 8);
    col_wait = max2(
        longint'(t.wl) + BURST_CK + longint'(t.t_wtr),
        longint'(t.rl) + BURST_CK + longint'(t.t_rtw) - longint'(t.wl)
    );
    col_wait = max2(longint'(t.t_rcd), col_wait);
    act_cost = cycles_of(longint'(t.t_rp_pb)) + ISSUE_CYCLES + b.slot_act;

    // Oldest entry: select, PRE, ACT, column
    b.oldest = SELECT_CYCLES + cycles_of(pre_wait) + ISSUE_CYCLES + slot_pre + act_cost;
    b.oldest = b.oldest + cycles_of(col_wait) + ISSUE_CYCLES + b.slot_col;

    // Kept candidate of the same bank: ACT and column
    b.kept = act_cost + cycles_of(longint'(t.t_rcd)) + ISSUE_CYCLES + b.slot_col;

    // Refresh of the bank in use: close, refresh, then ACT and column again
    close_wait = cycles_of(max2(longint'(t.t_ras), burst_wr)) + ISSUE_CYCLES;
    per_bank_block = cycles_of(max2(longint'(t.t_rp_pb), longint'(t.t_pbr2pbr)));
    per_bank_block = per_bank_block + cycles_of(longint'(t.t_rfc_pb));
    all_bank_block = cycles_of(longint'(t.t_rp_ab)) + cycles_of(longint'(t.t_rfc_ab));
    b.hit = close_wait + max2(per_bank_block, all_bank_block) + ISSUE_CYCLES;
    b.hit = b.hit + b.slot_act + b.slot_col + cycles_of(longint'(t.t_rcd)) + 2 * ISSUE_CYCLES;

    // Wake from self-refresh or the end of a change
    b.start = cycles_of(longint'(t.t_xsr) + MR_WRITES * longint'(t.t_mrw) + longint'(t.t_fc));
    b.start = b.start + WAKE_CYCLES;

    // Refresh interval and urgency margin, as the refresh unit counts them
    case (g.ref_rate)
      RATE_QUARTER: interval = longint'(t.t_refi) >> 1;
      RATE_HALF:    interval = longint'(t.t_refi) >> 2;
      RATE_ONE:     interval = longint'(t.t_refi) >> 3;
      RATE_TWO:     interval = longint'(t.t_refi) >> 4;
      default:      interval = longint'(t.t_refi) >> 5;
    endcase
    sequence_ck = max2(max2(longint'(t.t_rfc_ab), longint'(t.t_rfc_pb)), longint'(t.t_pbr2pbr)) +
        longint'(t.t_ras) + longint'(t.t_rp_ab) + longint'(t.wl) + longint'(t.t_wr) +
        longint'(t.t_cke) + longint'(t.t_xp) + longint'(t.t_xsr) + longint'(t.t_fc) +
        longint'(t.t_mrw) + longint'(t.t_mrr);
    power = 1;
    while (power * 2 <= interval) power = power * 2;
    margin = ((sequence_ck + MARGIN_SLACK_CK) / 4) / power + MARGIN_EXTRA;
    if (margin > MARGIN_MAX) margin = MARGIN_MAX;

    // Refresh hits. Urgent refresh can run M + 2 units ahead of the interval,
    // and every REFPB delays an ACT of another bank by tRRD.
    ahead_units = margin + 2;
    hits_oldest = 2 + ceil_div(ahead_units, NUM_BANKS);
    hits_read   = hits_oldest;
    rrd_cost    = 0;
    if (!g.ref_all_bank) begin
      hits_oldest = hits_oldest + DEPTH;
      hits_read   = hits_read + 1;
      rrd_cost    = cycles_of(rrd);
    end

    // A refresh round of eight units must outlast one hit and the tRRD of
    // its REFPB, or no bound follows from these terms
    round = NUM_BANKS * interval;
    share = round - b.hit - NUM_BANKS * rrd_cost;
    b.valid = share > 0;

    oldest_sum = DEPTH * b.oldest + NUM_BANKS * b.kept + hits_oldest * b.hit + b.start +
        (longint'(g.ref_postpone) + longint'(g.ref_pullin) + 2) * rrd_cost;
    read_sum = b.oldest + b.kept + hits_read * b.hit + b.start +
        (longint'(g.ref_postpone) + longint'(g.ref_pullin) + 2) * rrd_cost;

    if (b.valid) begin
      b.oldest_bound = ceil_div(oldest_sum * round, share);
      b.read_bound   = ceil_div(read_sum * round, share);
      b.oldest_break = ceil_div((b.oldest + NUM_BANKS * b.kept) * round, share);
      b.read_break   = ceil_div((b.oldest + b.kept) * round, share);
    end else begin
      b.oldest_bound = 0;
      b.read_bound   = 0;
      b.oldest_break = 0;
      b.read_break   = 0;
    end
    return b;
  endfunction

  bounds_t bounds;

  always_comb bounds = derive(timing, gcfg);

  // ---------------------------------------------------------------------------
  // Counted cycles
  // ---------------------------------------------------------------------------
  // A cycle counts unless a queued chunk is of an urgent port or a firmware
  // MR command is in progress. Each such interval that ends during a wait adds
  // one break term to its bound.
  logic [2**PORT_W-1:0] urgent_code;
  logic                 urgent_queued;
  logic                 paused;
  logic                 paused_q;
  logic                 resumed;

  always_comb begin
    urgent_code                = '0;
    urgent_code[NUM_PORTS-1:0] = urgent_q;
    urgent_queued              = 1'b0;
    for (int k = 0; k < DEPTH; k++) begin
      if (entry_valid[k] && urgent_code[entry[k].port]) urgent_queued = 1'b1;
    end
  end

  assign paused = urgent_queued || fw_mr_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) paused_q <= 1'b0;
    else paused_q <= paused;
  end

  assign resumed = paused_q && !paused;

  // ---------------------------------------------------------------------------
  // Bank without a column command
  // ---------------------------------------------------------------------------
  logic   [NUM_BANKS-1:0] issuing;
  longint                 stall_count [NUM_BANKS];
  longint                 stall_breaks[NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      issuing[b] = issue_valid && cand_valid[b] && (best[b].qidx == issue_qidx);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n || issuing[b]) begin
        stall_count[b]  <= 0;
        stall_breaks[b] <= 0;
      end else begin
        if (cand_valid[b] && !paused) stall_count[b] <= stall_count[b] + 1;
        if (resumed && (stall_count[b] != 0)) stall_breaks[b] <= stall_breaks[b] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest entry of each bank over the age cap
  // ---------------------------------------------------------------------------
  logic   [NUM_BANKS-1:0]             bank_has_entry;
  logic   [NUM_BANKS-1:0][QIDX_W-1:0] bank_oldest;
  logic   [NUM_BANKS-1:0]             bank_aged;
  logic   [NUM_BANKS-1:0]             bank_leaving;
  longint                             aged_count     [NUM_BANKS];
  longint                             aged_breaks    [NUM_BANKS];

  always_comb begin
    bank_has_entry = '0;
    bank_oldest    = '0;
    for (int i = 0; i < DEPTH; i++) begin
      logic older_in_bank;
      older_in_bank = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        if (entry_valid[j] && age[i][j] && (entry[j].bank == entry[i].bank)) older_in_bank = 1'b1;
      end
      if (entry_valid[i] && !older_in_bank) begin
        bank_has_entry[entry[i].bank] = 1'b1;
        bank_oldest[entry[i].bank]    = i[QIDX_W-1:0];
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_aged[b]    = bank_has_entry[b] && (wait_count[bank_oldest[b]] >= gcfg.age_cap);
      bank_leaving[b] = issue_valid && (issue_qidx == bank_oldest[b]);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n || !bank_has_entry[b] || bank_leaving[b]) begin
        aged_count[b]  <= 0;
        aged_breaks[b] <= 0;
      end else if (bank_aged[b]) begin
        if (!paused) aged_count[b] <= aged_count[b] + 1;
        if (resumed) aged_breaks[b] <= aged_breaks[b] + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest ready read over the age cap beside a full write buffer
  // ---------------------------------------------------------------------------
  logic   [ DEPTH-1:0] aged_ready;
  logic                oldest_found;
  logic   [QIDX_W-1:0] oldest_idx;
  logic   [QIDX_W-1:0] read_idx_q;
  longint              read_count;
  longint              read_breaks;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      aged_ready[i] = entry_valid[i] && (dep[i] == '0) && (wait_count[i] >= gcfg.age_cap);
    end
    oldest_found = 1'b0;
    oldest_idx   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (aged_ready[i] && !(|(age[i] & aged_ready))) begin
        oldest_found = 1'b1;
        oldest_idx   = i[QIDX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !oldest_found || entry[oldest_idx].write ||
        (issue_valid && (issue_qidx == oldest_idx)) || (oldest_idx != read_idx_q)) begin
      read_count  <= 0;
      read_breaks <= 0;
      read_idx_q  <= oldest_idx;
    end else begin
      if (|wbuf_full && !paused) read_count <= read_count + 1;
      if (resumed) read_breaks <= read_breaks + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bounds and longest waits
  // ---------------------------------------------------------------------------
  longint stall_bound[NUM_BANKS];
  longint aged_bound [NUM_BANKS];
  longint read_bound;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      aged_bound[b] = bounds.oldest_bound + aged_breaks[b] * bounds.oldest_break;
      stall_bound[b] = longint'(gcfg.age_cap) + bounds.oldest_bound +
          stall_breaks[b] * bounds.oldest_break;
    end
    read_bound = bounds.read_bound + read_breaks * bounds.read_break;
  end

  // Kept across resets, so the report covers the whole test. Waits counted
  // while the settings give no bound are kept apart.
  longint stall_worst = 0;
  longint aged_worst = 0;
  longint read_worst = 0;
  longint stall_worst_bound = 0;
  longint aged_worst_bound = 0;
  longint read_worst_bound = 0;
  longint stall_free_worst = 0;
  longint aged_free_worst = 0;
  longint read_free_worst = 0;
  longint unbounded_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && bounds.valid) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (stall_count[b] > stall_worst) begin
          stall_worst       = stall_count[b];
          stall_worst_bound = stall_bound[b];
        end
        if (aged_count[b] > aged_worst) begin
          aged_worst       = aged_count[b];
          aged_worst_bound = aged_bound[b];
        end
      end
      if (read_count > read_worst) begin
        read_worst       = read_count;
        read_worst_bound = read_bound;
      end
    end else if (rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (stall_count[b] > stall_free_worst) stall_free_worst = stall_count[b];
        if (aged_count[b] > aged_free_worst) aged_free_worst = aged_count[b];
      end
      if (read_count > read_free_worst) read_free_worst = read_count;
      if (|entry_valid) unbounded_cycles++;
    end
  end

  final begin
    $display("%m: longest waits %0d of %0d, %0d of %0d and %0d of %0d cycles", stall_worst,
             stall_worst_bound, aged_worst, aged_worst_bound, read_worst, read_worst_bound);
    if (unbounded_cycles != 0)
      $display(
          "%m: with no bound for %0d cycles, longest waits %0d, %0d and %0d cycles",
          unbounded_cycles,
          stall_free_worst,
          aged_free_worst,
          read_free_worst
      );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_bank_progress :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bounds.valid || (stall_count[b] <= stall_bound[b]));

    a_bank_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bounds.valid || (aged_count[b] <= aged_bound[b]));
  end

  a_aged_read_beside_full_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) !bounds.valid || (read_count <= read_bound));

endmodule

bind lx_dmc lx_sched_wait_chk u_wait_chk (
    .clk        (clk),
    .unit_rst_n (u_sched.rst_n),
    .entry_valid(u_sched.entry_valid),
    .entry      (u_sched.entry),
    .age        (u_sched.age),
    .dep        (u_sched.dep),
    .wait_count (u_sched.wait_count),
    .urgent_q   (u_sched.urgent_q),
    .wbuf_full  (u_sched.wbuf_full),
    .cand_valid (cand.cand_valid),
    .best       (cand.best),
    .issue_valid(cand.issue_valid),
    .issue_qidx (cand.issue_qidx),
    .fw_mr_busy (seq.fw_mr_busy),
    .timing     (cfg.timing),
    .gcfg       (cfg.gcfg)
);
