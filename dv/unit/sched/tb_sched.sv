// =============================================================================
// tb_sched.sv : unit testbench for the scheduler
// =============================================================================

module tb_sched;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int DEPTH = QDEPTH;
  localparam int SLOTS = NUM_SLOTS;
  localparam int MAX_ERRORS = 20;

  // Longest time the bank model needs to issue a presented candidate with no
  // refresh hold or stall: PRE, ACT, issue delay and the candidate pipeline
  localparam int ROW_CYCLES_MAX = 4;
  localparam int DELAY_MAX = 3;
  localparam int HOLD_MAX = 16;
  localparam int STALL_MAX = 4;
  localparam int SERVICE = 2 * ROW_CYCLES_MAX + DELAY_MAX + 6;
  localparam int AGED_READ_BOUND = 2 * SERVICE;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk0 ();
  lx_chunk_if chunk1 ();
  lx_chunk_if chunk2 ();
  lx_cand_if cand ();

  logic [NUM_PORTS-1:0] urgent = '0;

  lx_sched u_dut (
      .clk     (clk),
      .rst_in_n(rst_n),
      .cfg     (cfg),
      .seq     (seq),
      .chunk0  (chunk0),
      .chunk1  (chunk1),
      .chunk2  (chunk2),
      .cand    (cand),
      .urgent_i(urgent)
  );

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  logic [   QCNT_W-1:0]            wm_high = 6'd24;
  logic [   QCNT_W-1:0]            wm_low = 6'd8;
  logic [    AGE_W-1:0]            age_cap = 10'd256;
  logic [NUM_PORTS-1:0][QOS_W-1:0] qos = '0;

  always_comb begin
    cfg.timing       = '0;
    cfg.gcfg         = '0;
    cfg.gcfg.wm_high = wm_high;
    cfg.gcfg.wm_low  = wm_low;
    cfg.gcfg.age_cap = age_cap;
    cfg.gcfg.qos     = qos;
  end

  assign seq.adm_stop = 1'b0;

  // ---------------------------------------------------------------------------
  // Reference model of every chunk
  // ---------------------------------------------------------------------------
  // Requester r is port r/2, write when r is odd. A chunk is known by its
  // requester and buffer slot, which stays taken until its column command.
  typedef struct {
    bit        live;
    bit        presented;
    bit        admitted;
    bit        late;
    longint    seq;
    lx_chunk_t chunk;
    longint    t_present;
    longint    t_admit;
    int        limit;
  } record_t;

  record_t recs               [NUM_REQ][SLOTS];
  int      script             [NUM_REQ][    $];
  longint  admit_seq = 0;
  int      errors = 0;
  int      passed = 0;
  int      admitted_count = 0;
  int      issued_count = 0;
  int      lost_count = 0;
  longint  bounded_wait = 0;
  int      phase_errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  function automatic logic [BANK_W+ROW_MAX_W+BLOCK_W-1:0] block_key(lx_chunk_t chunk);
    return {chunk.bank, chunk.row, chunk.ccol[CCOL_W-1:1]};
  endfunction

  function automatic bit overlapping(lx_chunk_t a, lx_chunk_t b);
    return (block_key(a) == block_key(b)) && (a.write || b.write);
  endfunction

  function automatic int free_slot(int r);
    for (int s = 0; s < SLOTS; s++) begin
      if (!recs[r][s].live) return s;
    end
    return -1;
  endfunction

  function automatic int busy_slots(int r);
    int n = 0;
    for (int s = 0; s < SLOTS; s++) n += int'(recs[r][s].live);
    return n;
  endfunction

  // Queue a chunk on requester r, returns its slot or -1 when the buffer is full
  function automatic int add_chunk(int r, int bank, int row, int ccol, bit bl32, bit masked,
                                   int limit);
    int        s = free_slot(r);
    lx_chunk_t c;
    if (s < 0) return -1;
    c.write = r[0];
    c.bank = BANK_W'(bank);
    c.row = ROW_MAX_W'(row);
    c.ccol = bl32 ? CCOL_W'(ccol & ~1) : CCOL_W'(ccol);
    c.bl32 = bl32;
    c.masked = r[0] && !bl32 && masked;
    c.port = PORT_W'(r / 2);
    c.slot = SLOT_W'(s);
    recs[r][s] = '{
        live: 1'b1,
        presented: 1'b0,
        admitted: 1'b0,
        late: 1'b0,
        seq: 0,
        chunk: c,
        t_present: 0,
        t_admit: 0,
        limit: limit
    };
    script[r].push_back(s);
    return s;
  endfunction

  function automatic int live_count();
    int n = 0;
    for (int r = 0; r < NUM_REQ; r++) n += busy_slots(r);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  logic      [  NUM_REQ-1:0] req_valid;
  lx_chunk_t [  NUM_REQ-1:0] req_chunk;
  logic      [  NUM_REQ-1:0] req_ready;
  int                        req_slot    [NUM_REQ];
  int                        gap         [NUM_REQ];
  int                        gap_max = 0;
  logic      [NUM_PORTS-1:0] wbuf_full;

  assign chunk0.rd_valid = req_valid[0];
  assign chunk0.rd_chunk = req_chunk[0];
  assign chunk0.wr_valid = req_valid[1];
  assign chunk0.wr_chunk = req_chunk[1];
  assign chunk1.rd_valid = req_valid[2];
  assign chunk1.rd_chunk = req_chunk[2];
  assign chunk1.wr_valid = req_valid[3];
  assign chunk1.wr_chunk = req_chunk[3];
  assign chunk2.rd_valid = req_valid[4];
  assign chunk2.rd_chunk = req_chunk[4];
  assign chunk2.wr_valid = req_valid[5];
  assign chunk2.wr_chunk = req_chunk[5];
  assign req_ready = {
    chunk2.wr_ready,
    chunk2.rd_ready,
    chunk1.wr_ready,
    chunk1.rd_ready,
    chunk0.wr_ready,
    chunk0.rd_ready
  };
  assign chunk0.wbuf_full = wbuf_full[0];
  assign chunk1.wbuf_full = wbuf_full[1];
  assign chunk2.wbuf_full = wbuf_full[2];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) wbuf_full[p] = busy_slots(2 * p + 1) == SLOTS;
  end

  // ---------------------------------------------------------------------------
  // Bank model
  // ---------------------------------------------------------------------------
  // Like a bank machine it acts on the candidate shown in each cycle: PRE when
  // the open row misses, ACT of the candidate's row when closed, and the column
  // command a few cycles after a hit if the candidate is still shown, or at
  // once on an eager cycle. Refresh holds and stalls are random.
  logic   [NUM_BANKS-1:0]                open_valid;
  logic   [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row;
  logic   [NUM_BANKS-1:0][ROW_MAX_W-1:0] target_row;
  int                                    busy              [NUM_BANKS];
  int                                    delay             [NUM_BANKS];
  logic   [NUM_BANKS-1:0]                seen_valid;
  logic   [NUM_BANKS-1:0][   QIDX_W-1:0] seen_qidx;
  logic   [NUM_BANKS-1:0]                hold;
  int                                    hold_left         [NUM_BANKS];
  int                                    stall_left;
  int                                    hold_rate = 0;
  int                                    stall_rate = 0;
  int                                    row_cycles = 0;
  logic   [NUM_BANKS-1:0]                activating;
  logic   [NUM_BANKS-1:0]                manual = '0;
  logic   [NUM_BANKS-1:0]                eager;
  bit                                    eager_on = 1'b1;
  longint                                force_at = -1;
  int                                    turn_gap = 0;
  bit                                    last_write = 1'b0;
  longint                                last_column = 0;

  logic   [NUM_BANKS-1:0]                bank_ready;
  logic                                  issue_valid;
  logic   [   QIDX_W-1:0]                issue_qidx;
  int                                    issue_bank;
  int                                    issue_turn;

  // A column command of the other direction than the last one needs
  // turn_gap cycles without any column command
  function automatic bit turn_free(bit write);
    return (turn_gap == 0) || (write == last_write) || (cycle - last_column > turn_gap);
  endfunction

  assign cand.open_valid  = open_valid;
  assign cand.open_row    = open_row;
  assign cand.issue_valid = issue_valid;
  assign cand.issue_qidx  = issue_qidx;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (manual[b]) begin
        bank_ready[b] = cand.cand_valid[b] && (cycle == force_at);
      end else begin
        bank_ready[b] = cand.cand_valid[b] && !hold[b] && (busy[b] == 0) && open_valid[b] &&
            (open_row[b] == cand.best[b].row) && (stall_left == 0) && turn_free(
            cand.best[b].write) &&
            (eager[b] || (seen_valid[b] && (seen_qidx[b] == cand.best[b].qidx) && (delay[b] == 0)));
      end
    end

    issue_valid = 1'b0;
    issue_qidx  = '0;
    issue_bank  = 0;
    for (int n = 0; n < NUM_BANKS; n++) begin
      if (!issue_valid && bank_ready[(issue_turn+n)%NUM_BANKS]) begin
        issue_valid = 1'b1;
        issue_bank  = (issue_turn + n) % NUM_BANKS;
        issue_qidx  = cand.best[issue_bank].qidx;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= '0;
      activating <= '0;
      seen_valid <= '0;
      eager      <= '0;
      hold       <= '0;
      stall_left <= 0;
      issue_turn <= 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        busy[b]      <= 0;
        delay[b]     <= 0;
        hold_left[b] <= 0;
      end
    end else begin
      if (issue_valid) begin
        issue_turn  <= (issue_bank + 1) % NUM_BANKS;
        last_write  <= cand.best[issue_bank].write;
        last_column <= cycle;
      end
      for (int b = 0; b < NUM_BANKS; b++) eager[b] <= eager_on && ($urandom_range(3) == 0);

      if (stall_left > 0) stall_left <= stall_left - 1;
      else if ((stall_rate > 0) && ($urandom_range(999) < stall_rate))
        stall_left <= $urandom_range(STALL_MAX, 1);

      for (int b = 0; b < NUM_BANKS; b++) begin
        // Refresh hold closes the row
        if (hold[b]) begin
          open_valid[b] <= 1'b0;
          if (hold_left[b] <= 1) hold[b] <= 1'b0;
          hold_left[b] <= hold_left[b] - 1;
        end else if ((hold_rate > 0) && !manual[b] && ($urandom_range(9999) < hold_rate)) begin
          hold[b]      <= 1'b1;
          hold_left[b] <= $urandom_range(HOLD_MAX, 4);
        end

        if (issue_valid && (issue_bank == b)) begin
          seen_valid[b] <= 1'b0;
        end else if (busy[b] > 0) begin
          busy[b] <= busy[b] - 1;
          if ((busy[b] == 1) && activating[b]) begin
            open_valid[b] <= 1'b1;
            open_row[b]   <= target_row[b];
          end
        end else if (!hold[b] && cand.cand_valid[b]) begin
          if (open_valid[b] && (open_row[b] != cand.best[b].row)) begin
            open_valid[b] <= 1'b0;
            activating[b] <= 1'b0;
            busy[b]       <= (row_cycles > 0) ? row_cycles : $urandom_range(ROW_CYCLES_MAX, 1);
          end else if (!open_valid[b]) begin
            activating[b] <= 1'b1;
            target_row[b] <= cand.best[b].row;
            busy[b]       <= (row_cycles > 0) ? row_cycles : $urandom_range(ROW_CYCLES_MAX, 1);
          end else if (!seen_valid[b] || (seen_qidx[b] != cand.best[b].qidx)) begin
            seen_valid[b] <= 1'b1;
            seen_qidx[b]  <= cand.best[b].qidx;
            delay[b]      <= $urandom_range(DELAY_MAX, 0);
          end else if (delay[b] > 0) begin
            delay[b] <= delay[b] - 1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank progress
  // ---------------------------------------------------------------------------
  // Cycles each bank has shown a candidate since its last column command. The
  // bound is a PRE, an ACT, the issue delay and the rank pipeline, with room
  // for a refresh hold and a stall on either side and for every other bank
  // taking its turn first.
  localparam int BANK_GAP_MAX = SERVICE + 2 * (HOLD_MAX + STALL_MAX) + NUM_BANKS;

  int bank_gap           [NUM_BANKS];
  bit bank_late          [NUM_BANKS];
  int bank_gap_worst = 0;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n) begin
        bank_gap[b]  = 0;
        bank_late[b] = 1'b0;
      end else if (issue_valid && (issue_bank == b)) begin
        if (!bank_late[b]) passed++;
        bank_gap[b]  = 0;
        bank_late[b] = 1'b0;
      end else if (cand.cand_valid[b]) begin
        bank_gap[b]++;
        if (bank_gap[b] > bank_gap_worst) bank_gap_worst = bank_gap[b];
        if ((bank_gap[b] > BANK_GAP_MAX) && !bank_late[b]) begin
          bank_late[b] = 1'b1;
          fail($sformatf(
               "bank %0d showed candidates for %0d cycles without a column command", b, bank_gap[b]
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Handshakes, issue checks and presentation
  // ---------------------------------------------------------------------------
  longint phase_wait = 0;
  int     next_slot;
  bit     wbuf_full_seen = 1'b0;

  // Column command of the candidate shown for a bank
  function automatic void check_issue(int bank, lx_cand_t shown);
    int      r = int'(shown.port) * 2 + int'(shown.write);
    int      s = int'(shown.slot);
    record_t rec;
    longint  waited;
    bit      in_order;

    check((r < NUM_REQ) && recs[r][s].live && recs[r][s].admitted, $sformatf(
          "issue of a chunk not in the queue: r%0d s%0d", r, s));
    if ((r >= NUM_REQ) || !recs[r][s].live || !recs[r][s].admitted) return;
    rec    = recs[r][s];
    waited = cycle - rec.t_present;

    check(
        (int'(rec.chunk.bank) == bank) && (rec.chunk.row == shown.row) &&
          (rec.chunk.ccol == shown.ccol) && (rec.chunk.bl32 == shown.bl32) &&
          (rec.chunk.masked == shown.masked),
        $sformatf("candidate fields differ from chunk r%0d s%0d", r, s));

    in_order = 1'b1;
    for (int r2 = 0; r2 < NUM_REQ; r2++) begin
      for (int s2 = 0; s2 < SLOTS; s2++) begin
        record_t older = recs[r2][s2];
        if (older.live && older.admitted && (older.seq < rec.seq) && overlapping(
                older.chunk, rec.chunk
            )) begin
          in_order = 1'b0;
          fail($sformatf("r%0d s%0d issued before older overlapping r%0d s%0d", r, s, r2, s2));
        end
      end
    end
    if (in_order) passed++;

    // A wait already reported as late is not counted twice
    if (rec.limit > 0) begin
      if (waited <= rec.limit) passed++;
      else if (!rec.late)
        fail($sformatf("r%0d s%0d waited %0d, bound %0d", r, s, waited, rec.limit));
      if (waited > bounded_wait) bounded_wait = waited;
    end
    if (waited > phase_wait) phase_wait = waited;
    recs[r][s].live = 1'b0;
    issued_count++;
  endfunction

  always @(posedge clk) begin
    if (wbuf_full != '0) wbuf_full_seen = 1'b1;
    if (rst_n) begin
      if (issue_valid) check_issue(issue_bank, cand.best[issue_bank]);

      // Admission, one a cycle
      if (|(req_valid & req_ready))
        check($countones(req_valid & req_ready) == 1, "two chunks admitted in one cycle");
      for (int q = 0; q < NUM_REQ; q++) begin
        if (req_valid[q] && req_ready[q]) begin
          recs[q][req_slot[q]].admitted = 1'b1;
          recs[q][req_slot[q]].seq      = admit_seq++;
          recs[q][req_slot[q]].t_admit  = cycle;
          void'(script[q].pop_front());
          admitted_count++;
        end
      end

      // Waits past their bound are reported without waiting for the issue
      for (int r = 0; r < NUM_REQ; r++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (recs[r][s].live && recs[r][s].presented && (recs[r][s].limit > 0) &&
              (cycle - recs[r][s].t_present == longint'(recs[r][s].limit) + 1)) begin
            recs[r][s].late = 1'b1;
            fail($sformatf("r%0d s%0d still waiting after bound %0d", r, s, recs[r][s].limit));
          end
        end
      end
    end

    // Present the next chunk, holding it until taken
    for (int r = 0; r < NUM_REQ; r++) begin
      if (!rst_n) begin
        req_valid[r] <= 1'b0;
        gap[r] = 0;
      end else if (!req_valid[r] || req_ready[r]) begin
        if (req_valid[r] && (gap_max > 0)) gap[r] = $urandom_range(gap_max, 0);
        if (gap[r] > 0) begin
          gap[r]--;
          req_valid[r] <= 1'b0;
        end else if (script[r].size() > 0) begin
          next_slot = script[r][0];
          req_valid[r] <= 1'b1;
          req_chunk[r] <= recs[r][next_slot].chunk;
          req_slot[r]  <= next_slot;
          if (!recs[r][next_slot].presented) begin
            recs[r][next_slot].presented = 1'b1;
            recs[r][next_slot].t_present = cycle + 1;
          end
        end else begin
          req_valid[r] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  int                   gen_rate              [NUM_REQ];
  int                   gen_banks = NUM_BANKS;
  int                   gen_bank_base = 0;
  int                   gen_rows = 4;
  int                   gen_cols = 8;
  int                   gen_limit             [NUM_REQ];
  bit                   urgent_random = 1'b0;
  int                   urgent_left = 0;

  // Urgency of urgent_ports for urgent_on cycles in every urgent_on +
  // urgent_off, or drawn anew every cycle
  logic [NUM_PORTS-1:0] urgent_ports = '0;
  int                   urgent_on = 0;
  int                   urgent_off = 0;
  int                   urgent_phase = 0;
  bit                   urgent_flip = 1'b0;
  int                   gen_bank;
  int                   gen_row;
  int                   gen_col;
  bit                   gen_bl32;
  bit                   gen_mask;

  initial begin
    for (int r = 0; r < NUM_REQ; r++) begin
      gen_rate[r]  = 0;
      gen_limit[r] = 0;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_REQ; r++) begin
        if ((gen_rate[r] > 0) && (script[r].size() < 2) && ($urandom_range(99) < gen_rate[r])) begin
          gen_bank = gen_bank_base + $urandom_range(gen_banks - 1);
          gen_row  = $urandom_range(gen_rows - 1);
          gen_col  = $urandom_range(gen_cols - 1);
          gen_bl32 = $urandom_range(1);
          gen_mask = $urandom_range(1);
          void'(add_chunk(r, gen_bank, gen_row, gen_col, gen_bl32, gen_mask, gen_limit[r]));
        end
      end
      if (urgent_on > 0) begin
        urgent       = (urgent_phase < urgent_on) ? urgent_ports : '0;
        urgent_phase = (urgent_phase + 1) % (urgent_on + urgent_off);
      end else if (urgent_flip) begin
        urgent = NUM_PORTS'($urandom_range(7));
      end else if (urgent_random) begin
        if (urgent_left == 0) begin
          urgent      = ($urandom_range(3) == 0) ? NUM_PORTS'($urandom_range(7)) : '0;
          urgent_left = $urandom_range(400, 20);
        end else begin
          urgent_left--;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic stop_traffic();
    for (int r = 0; r < NUM_REQ; r++) gen_rate[r] = 0;
    urgent_random = 1'b0;
    urgent_on     = 0;
    urgent_flip   = 1'b0;
    urgent        = '0;
  endtask

  // Model loses every chunk in flight, as the DUT does
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      script[r].delete();
      for (int s = 0; s < SLOTS; s++) recs[r][s].live = 1'b0;
    end
    clocks(cycles);
    rst_n = 1'b1;
  endtask

  task automatic drain(string name, int timeout);
    longint start = cycle;
    while ((live_count() > 0) && (cycle - start < timeout)) clocks(1);
    check(live_count() == 0, $sformatf(
          "%s: %0d chunks not issued after %0d cycles", name, live_count(), timeout));
    if (live_count() > 0) begin
      lost_count += live_count();
      for (int r = 0; r < NUM_REQ; r++) begin
        for (int s = 0; s < SLOTS; s++) recs[r][s].live = 1'b0;
        script[r].delete();
      end
      apply_reset(4);
    end
    $display("%-36s cycle %6d, admitted %5d, issued %5d, longest wait %4d, bounded %4d, failed %0d",
             name, cycle, admitted_count, issued_count, phase_wait, bounded_wait,
             errors - phase_errors);
    phase_wait   = 0;
    bounded_wait = 0;
    phase_errors = errors;
  endtask

  // Returns once the chunk issues or has waited past its bound
  task automatic wait_issued(int r, int s, int timeout);
    longint start = cycle;
    while (recs[r][s].live && (cycle - start < timeout)) begin
      if (recs[r][s].presented && (cycle - recs[r][s].t_present > recs[r][s].limit)) break;
      clocks(1);
    end
  endtask

  task automatic wait_admitted(int r, int s, int timeout);
    longint start = cycle;
    while (recs[r][s].live && !recs[r][s].admitted && (cycle - start < timeout)) clocks(1);
    check(!recs[r][s].live || recs[r][s].admitted, $sformatf("r%0d s%0d not taken", r, s));
  endtask

  // R3: a chunk to block A is taken while the write to A issues k cycles later
  task automatic same_cycle_case(int k, int follower);
    int     bank = 5;
    int     row = 3;
    int     w0;
    int     f;
    longint t;
    manual[bank] = 1'b1;
    w0           = add_chunk(1, bank, row, 6, 1'b1, 1'b0, 0);
    wait_admitted(1, w0, 100);
    for (int n = 0; n < 100; n++) begin
      if (cand.cand_valid[bank] && (cand.best[bank].slot == SLOT_W'(w0)) && cand.best[bank].write)
        break;
      clocks(1);
    end
    f        = add_chunk(follower, bank, row, 7, 1'b0, 1'b0, 0);
    t        = cycle + 1;
    force_at = t + k;
    clocks(k + 2);
    check(!recs[1][w0].live, $sformatf("R3 k=%0d: write not issued in cycle %0d", k, force_at));
    check(recs[follower][f].admitted && (recs[follower][f].t_admit == t), $sformatf(
          "R3 k=%0d: follower not taken in cycle %0d", k, t));
    manual[bank] = 1'b0;
    force_at     = -1;
    drain($sformatf("R3 issue +%0d, follower r%0d", k, follower), 200);
  endtask

  // R2: read-modify-writes to blocks of one bank, optionally under a write
  // stream to another bank that holds the queue in write mode
  task automatic rmw_case(int pairs, bit background);
    int limit = (2 * pairs + DEPTH) * SERVICE;
    int bank = 3;
    if (background) begin
      gen_bank_base = 6;
      gen_banks     = 1;
      gen_rate[3]   = 100;
      clocks(100);
    end
    for (int n = 0; n < pairs; n++) begin
      int rd = add_chunk(0, bank, n % 2, 2 * n, 1'b1, 1'b0, limit);
      int wr;
      wait_admitted(0, rd, limit);
      wr = add_chunk(1, bank, n % 2, 2 * n, 1'b0, 1'b1, limit);
      wait_admitted(1, wr, limit);
    end
    for (int n = 0; (n < 2 * limit) && (busy_slots(0) + busy_slots(1) > 0); n++) clocks(1);
    stop_traffic();
    gen_bank_base = 0;
    gen_banks     = NUM_BANKS;
    drain($sformatf("R2 %0d pairs%s", pairs, background ? " under writes" : ""), 4 * limit);
  endtask

  // Entries over the age cap in one bank on different rows, with a fixed
  // precharge and activate time so the row changes race the rank pipeline
  task automatic aged_rows_case(int cycles);
    int limit = 8 * SERVICE;
    row_cycles = cycles;
    age_cap    = 10'd2;
    for (int n = 0; n < 6; n++) void'(add_chunk(2 * (n % 3), 4, n % 3, 2 * n, 1'b1, 1'b0, limit));
    drain($sformatf("aged rows, PRE and ACT in %0d", cycles), 4 * limit);
    row_cycles = 0;
  endtask

  // Two entries of one bank on different rows, the second of a port whose
  // urgency follows a fixed pattern. Each must issue within a few row cycles
  // whatever the pattern, the age cap and the QoS levels.
  task automatic urgency_case(int on, int off, int phase, bit aged, logic [QOS_W-1:0] qos_first,
                              logic [QOS_W-1:0] qos_second);
    int limit = 4 * SERVICE;
    int first;
    int second;
    age_cap      = aged ? 10'd2 : '1;
    qos          = {2'd0, qos_first, qos_second};
    row_cycles   = 2;
    eager_on     = 1'b0;
    urgent_ports = 3'b001;
    urgent_on    = on;
    urgent_off   = off;
    urgent_phase = phase;
    first        = add_chunk(2, 2, 1, 0, 1'b1, 1'b0, limit);
    second       = add_chunk(0, 2, 0, 0, 1'b1, 1'b0, limit);
    wait_issued(2, first, 2 * limit);
    wait_issued(0, second, 2 * limit);
    check(!recs[2][first].live && !recs[0][second].live, $sformatf(
          "urgency %0d on %0d off: bank 2 stalled", on, off));
    drain($sformatf(
          "urgency %0d/%0d+%0d%s, QoS %0d %0d",
          on,
          off,
          phase,
          aged ? " aged" : "",
          qos_first,
          qos_second
          ), 1000);
    stop_traffic();
    row_cycles = 0;
    eager_on   = 1'b1;
    qos        = '0;
  endtask

  // An entry of a low QoS port over the age cap, beside a stream of misses
  // from a high QoS port to the same bank that keeps older entries over the
  // cap. Entries over the cap are served oldest first.
  task automatic qos_aged_case();
    int limit;
    int lone;
    age_cap       = 10'd8;
    qos           = {2'd3, 2'd0, 2'd0};
    gen_bank_base = 1;
    gen_banks     = 1;
    gen_rows      = 4;
    gen_rate[4]   = 100;
    clocks(200);
    limit = int'(age_cap) + (NUM_SLOTS + 4) * SERVICE;
    lone  = add_chunk(0, 1, 0, 3, 1'b1, 1'b0, limit);
    wait_issued(0, lone, 2 * limit);
    stop_traffic();
    gen_bank_base = 0;
    gen_banks     = NUM_BANKS;
    drain("aged entry beside a high QoS stream", 4000);
    qos = '0;
  endtask

  // A lone chunk of one direction in bank 0 beside a stream of hits of the
  // other direction to the other banks, with a turnaround gap that the stream
  // never leaves. The lone write has a read of its block behind it.
  task automatic turnaround_case(bit lone_write);
    int    limit = int'(age_cap) + (DEPTH + NUM_REQ) * SERVICE;
    int    requester = lone_write ? 1 : 0;
    int    lone;
    int    after;
    string kind;
    if (lone_write) kind = "write";
    else kind = "read";
    turn_gap      = 3;
    gen_bank_base = 1;
    gen_banks     = NUM_BANKS - 1;
    gen_rows      = 1;
    gen_rate      = lone_write ? '{0, 0, 100, 0, 100, 0} : '{0, 0, 0, 100, 0, 100};
    clocks(200);

    lone = add_chunk(requester, 0, 0, 0, 1'b1, 1'b0, limit);
    wait_admitted(requester, lone, limit);
    if (lone_write) begin
      after = add_chunk(0, 0, 0, 0, 1'b1, 1'b0, limit);
      wait_issued(0, after, 2 * limit);
      check(!recs[0][after].live, "read behind the lone write not issued");
    end
    wait_issued(requester, lone, 2 * limit);
    check(!recs[requester][lone].live, $sformatf("lone %s not issued beside the stream", kind));

    stop_traffic();
    drain($sformatf("lone %s beside a turnaround", kind), 4000);
    turn_gap      = 0;
    gen_bank_base = 0;
    gen_banks     = NUM_BANKS;
    gen_rows      = 4;
  endtask

  function automatic bit oldest_admitted(longint seq);
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (recs[r][s].live && recs[r][s].admitted && (recs[r][s].seq < seq)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A read over the age cap beside two ports whose write buffers stay full,
  // their writes streaming to the other banks with a turnaround gap that the
  // stream never leaves. Older writes over the cap go first, then the read,
  // as the oldest entry over the cap, must issue within AGED_READ_BOUND
  // cycles while a buffer is still full.
  task automatic full_buffer_read_case(int bank, int rows);
    int limit = int'(age_cap) + DEPTH * SERVICE;
    int lone;
    int aged_cycles = 0;
    int full_cycles = 0;
    gen_bank_base = 1;
    gen_banks     = NUM_BANKS - 1;
    gen_rows      = rows;
    gen_rate      = '{0, 100, 0, 100, 0, 0};
    turn_gap      = 3;
    clocks(300);
    check(wbuf_full != '0, "full buffer: no write buffer full");
    lone = add_chunk(4, bank, 5, 1, 1'b1, 1'b0, limit);
    wait_admitted(4, lone, limit);
    while (recs[4][lone].live && (cycle - recs[4][lone].t_admit < 2 * limit)) begin
      if ((cycle - recs[4][lone].t_admit > longint'(age_cap)) && oldest_admitted(
              recs[4][lone].seq
          )) begin
        aged_cycles++;
        if (wbuf_full != '0) full_cycles++;
      end
      clocks(1);
    end
    check(!recs[4][lone].live, $sformatf("full buffer: read to bank %0d not issued", bank));
    check(full_cycles > 0, "full buffer: no buffer was full while the read was oldest");
    check(aged_cycles <= AGED_READ_BOUND, $sformatf(
          "full buffer: read to bank %0d oldest over the cap for %0d cycles, bound %0d",
          bank,
          aged_cycles,
          AGED_READ_BOUND
          ));
    stop_traffic();
    turn_gap      = 0;
    gen_bank_base = 0;
    gen_banks     = NUM_BANKS;
    gen_rows      = 4;
    drain($sformatf(
          "aged read, full buffers, bank %0d, %0d rows, %0d cycles oldest", bank, rows, aged_cycles
          ), 4000);
  endtask

  initial begin
    int               bound;
    int               lone;
    logic [QOS_W-1:0] qos_first;
    logic [QOS_W-1:0] qos_second;
    for (int r = 0; r < NUM_REQ; r++) begin
      script[r].delete();
      for (int s = 0; s < SLOTS; s++) recs[r][s].live = 1'b0;
    end
    apply_reset(5);
    clocks(5);

    // R3, every offset of the issue against the admission
    for (int k = 0; k < 4; k++) begin
      same_cycle_case(k, 2);
      same_cycle_case(k, 3);
    end

    // Aged entries on different rows of one bank
    for (int cycles = 1; cycles <= ROW_CYCLES_MAX; cycles++) aged_rows_case(cycles);

    // Urgency patterns against one bank, with the QoS levels both ways
    for (int aged = 0; aged < 2; aged++) begin
      for (int levels = 0; levels < 3; levels++) begin
        qos_first  = (levels == 1) ? 2'd3 : 2'd0;
        qos_second = (levels == 2) ? 2'd3 : 2'd0;
        urgency_case(1, 1, 0, aged[0], qos_first, qos_second);
        urgency_case(1, 1, 1, aged[0], qos_first, qos_second);
        urgency_case(1, 2, 0, aged[0], qos_first, qos_second);
        urgency_case(2, 1, 0, aged[0], qos_first, qos_second);
        urgency_case(2, 2, 0, aged[0], qos_first, qos_second);
        urgency_case(3, 3, 0, aged[0], qos_first, qos_second);
        urgency_case(5, 5, 0, aged[0], qos_first, qos_second);
        urgency_case(9, 9, 0, aged[0], qos_first, qos_second);
      end
    end

    // Urgency drawn anew every cycle under dense traffic to three banks
    age_cap     = 10'd32;
    eager_on    = 1'b0;
    gen_banks   = 3;
    gen_rows    = 4;
    urgent_flip = 1'b1;
    gen_rate    = '{70, 70, 70, 70, 70, 70};
    clocks(3000);
    stop_traffic();
    drain("urgency every cycle", 20000);
    eager_on  = 1'b1;
    gen_banks = NUM_BANKS;

    // QoS among entries over the age cap
    qos_aged_case();

    // Aged entries of the other direction than a stream that leaves no turn
    wm_high = 6'd20;
    wm_low  = 6'd8;
    age_cap = 10'd64;
    turnaround_case(1'b1);
    turnaround_case(1'b0);

    // Aged read beside a write buffer that stays full
    age_cap = 10'd32;
    full_buffer_read_case(0, 2);
    full_buffer_read_case(0, 3);
    full_buffer_read_case(0, 4);
    age_cap = 10'd64;

    // R2, watermarks low and the age cap out of reach
    wm_high = 6'd2;
    wm_low  = 6'd1;
    age_cap = '1;
    rmw_case(8, 1'b0);
    rmw_case(8, 1'b1);

    // R1, a full write buffer against two read streams
    wm_high        = 6'd20;
    wm_low         = 6'd8;
    age_cap        = 10'd64;
    bound          = int'(age_cap) + (DEPTH + NUM_REQ) * SERVICE;
    gen_limit      = '{bound, bound, bound, bound, bound, bound};
    gen_rate       = '{0, 100, 100, 0, 100, 0};
    wbuf_full_seen = 1'b0;
    clocks(3000);
    check(wbuf_full_seen, "R1 write port never filled its write buffer");
    stop_traffic();
    drain("R1 write port under reads", 2 * bound);

    // R1 again with the age cap out of reach, so only the full write buffer
    // can turn the mode
    age_cap   = '1;
    gen_limit = '{0, (DEPTH + NUM_REQ) * SERVICE, 0, 0, 0, 0};
    gen_rate  = '{0, 100, 100, 0, 100, 0};
    clocks(3000);
    stop_traffic();
    drain("R1 write port, no age cap", 4000);
    age_cap        = 10'd64;

    // R1, lone reads under two write streams to two banks
    gen_bank_base  = 0;
    gen_banks      = 2;
    gen_limit      = '{0, 0, 0, 0, 0, 0};
    gen_rate       = '{0, 0, 0, 100, 0, 100};
    wbuf_full_seen = 1'b0;
    clocks(200);
    for (int n = 0; n < 8; n++) begin
      lone = add_chunk(0, n % 3, 9, n, 1'b1, 1'b0, bound);
      wait_issued(0, lone, 4 * bound);
      clocks(20);
    end
    check(wbuf_full_seen, "R1 write streams never filled a write buffer");
    stop_traffic();
    gen_bank_base = 0;
    gen_banks     = NUM_BANKS;
    drain("R1 lone reads under writes", 4000);

    // Random traffic with refresh holds, stalls and a reset in mid-traffic
    wm_high    = 6'd24;
    wm_low     = 6'd8;
    age_cap    = 10'd256;
    qos        = {2'd1, 2'd0, 2'd2};
    hold_rate  = 30;
    stall_rate = 20;
    gap_max    = 3;
    bound      = int'(age_cap) + (DEPTH + NUM_REQ) * (SERVICE + HOLD_MAX + STALL_MAX);
    gen_limit  = '{bound, bound, bound, bound, bound, bound};
    gen_rate   = '{40, 40, 30, 30, 50, 20};
    clocks(2000 + $urandom_range(500));
    apply_reset(3);
    gen_rate = '{60, 60, 60, 60, 60, 60};
    gen_rows = 2;
    gen_cols = 4;
    clocks(3000);
    stop_traffic();
    drain("random", 20000);

    // Urgent ports may hold other chunks back for as long as they stay urgent
    gen_limit     = '{0, 0, 0, 0, 0, 0};

    // Urgent ports and dense collisions
    urgent_random = 1'b1;
    wm_high       = 6'($urandom_range(30, 4));
    wm_low        = 6'($urandom_range(int'(wm_high) - 1));
    age_cap       = 10'($urandom_range(300, 16));
    gen_banks     = 3;
    gen_rate      = '{70, 70, 70, 70, 70, 70};
    clocks(4000);
    apply_reset(2);
    urgent_random = 1'b1;
    gen_rate      = '{70, 70, 70, 70, 70, 70};
    clocks(2000);
    stop_traffic();
    drain("urgent", 20000);

    check(issued_count >= 5000, $sformatf("only %0d chunks issued", issued_count));
    $display("chunks admitted %0d, issued %0d, lost %0d, longest bank gap %0d", admitted_count,
             issued_count, lost_count, bank_gap_worst);
    $display("sched: %0d passed, %0d failed", passed, errors);
    if ((errors == 0) && (passed > 0)) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
