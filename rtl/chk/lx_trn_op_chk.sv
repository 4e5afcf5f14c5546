// =============================================================================
// lx_trn_op_chk.sv : engine command stream, data and read assertions
// =============================================================================

module lx_trn_op_chk
  import lx_pkg::*;
  import lx_trn_pkg::*;
#(
    parameter int TAG_DEPTH   = 16,
    parameter int TAG_COUNT_W = $clog2(TAG_DEPTH) + 1
) (
    input logic clk,
    input logic unit_rst_n,
    input logic grant,

    input lx_trn_cfg_t trn,

    // Operation requests
    input logic                       req,
    input lx_trn_op_e                 kind,
    input lx_trn_mrw_e                mrw,
    input logic        [ POINT_W-1:0] point,
    input logic        [REPEAT_W-1:0] repeats,
    input logic        [    MR_W-1:0] desc_addr,
    input logic                       stop,
    input logic                       done,
    input logic                       cbt,
    input logic                       idle,
    input logic                       cmp_valid,
    input logic                       cmp_first,
    input logic                       cmp_last,

    // Engine side of the switch
    input lx_cmd_e [NUM_PHASES-1:0]                   cmd,
    input logic    [NUM_PHASES-1:0][   ROW_MAX_W-1:0] cmd_addr,
    input logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_addr,
    input logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_data,
    input logic    [NUM_PHASES-1:0][      BANK_W-1:0] cmd_bank,
    input logic    [NUM_PHASES-1:0]                   cmd_bl32,
    input logic    [NUM_PHASES-1:0]                   cmd_masked,
    input logic    [NUM_PHASES-1:0][PHASE_DATA_W-1:0] wrdata,
    input logic    [NUM_PHASES-1:0]                   wrdata_en,
    input logic    [NUM_PHASES-1:0][PHASE_MASK_W-1:0] wrdata_mask,

    input logic                 dly_req,
    input logic                 dly_we,
    input logic [DLY_IDX_W-1:0] dly_idx,
    input logic [   CODE_W-1:0] dly_wdata,
    input logic                 dly_ack,
    input logic [   CODE_W-1:0] dly_rdata,

    // Read returns as the unit takes them: a whole burst, or a missing one
    // that fails every read still out
    input logic rd_whole,
    input logic rd_missing,
    input logic rd_failed,

    input logic                   tag_push,
    input logic                   tag_flush,
    input logic [TAG_COUNT_W-1:0] tag_count
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int NUM_KINDS_SEEN = 7;
  // Owed reads are bounded by the unit's tag queue and its pipeline
  localparam int READ_DEPTH = 64;
  localparam int WINDOW = 128;
  localparam int WIN_LEAD = PHY_CMD_LEAD * NUM_PHASES;

  // Command kinds as seen at the slots
  localparam int K_MRW = 0;
  localparam int K_MRR = 1;
  localparam int K_RDC = 2;
  localparam int K_WFF = 3;
  localparam int K_RFF = 4;
  localparam int K_OSC = 5;
  localparam int K_CBT = 6;
  localparam int K_NONE = 7;

  // ---------------------------------------------------------------------------
  // Table of the point in use
  // ---------------------------------------------------------------------------
  lx_trn_point_t tab;
  int            cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tab     <= '0;
      cycle_q <= 0;
    end else begin
      if (req) tab <= trn.point[point];
      cycle_q <= cycle_q + 1;
    end
  end

  function automatic bit is_read(int k);
    return (k == K_MRR) || (k == K_RDC) || (k == K_RFF) || (k == K_CBT);
  endfunction

  function automatic bit is_mpc(int k);
    return (k == K_RDC) || (k == K_WFF) || (k == K_RFF) || (k == K_OSC);
  endfunction

  function automatic int max_of(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Minimum CK from a command of kind x to a later one of kind y
  function automatic int rule(int x, int y, lx_trn_point_t t);
    int gap;
    int rd_to_wr;
    gap      = (x == K_CBT) ? 2 : 4;
    rd_to_wr = int'(t.rl) + 8 + int'(t.t_rtw) - int'(t.wl);
    if (x == K_MRW) gap = max_of(gap, int'(t.t_mrw));
    if (x == K_MRR) gap = max_of(gap, int'(t.t_mrr));
    if (is_mpc(x) && (y == K_MRW || y == K_CBT || y == K_OSC)) gap = max_of(gap, int'(t.t_mpc));
    if (x == K_OSC && y == K_MRR) gap = max_of(gap, int'(t.t_osc));
    if (x == K_OSC && is_mpc(y)) gap = max_of(gap, int'(t.t_mpc));
    if (x == K_CBT && (y == K_CBT || y == K_MRW)) gap = max_of(gap, int'(t.t_cbt));
    if (is_read(x) && (is_read(y) || y == K_WFF)) gap = max_of(gap, int'(t.t_ccd));
    if (is_read(x) && y == K_WFF) gap = max_of(gap, rd_to_wr);
    if (x == K_WFF && is_read(y)) gap = max_of(gap, int'(t.wl) + 8 + int'(t.t_wtr));
    if (x == K_WFF && y == K_WFF) gap = max_of(gap, int'(t.t_ccd));
    return gap;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot decode
  // ---------------------------------------------------------------------------
  int              seen_kind;
  int              seen_phase;
  int              seen_count;
  logic            fields_ok;
  logic            known_cmd;
  logic [MR_W-1:0] seen_addr;
  logic [MR_W-1:0] seen_value;

  always_comb begin
    seen_kind  = K_NONE;
    seen_phase = 0;
    seen_count = 0;
    fields_ok  = 1'b1;
    known_cmd  = 1'b1;
    seen_addr  = '0;
    seen_value = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (cmd[p] != CMD_NOP) begin
        seen_count++;
        seen_phase = p;
        seen_addr  = cmd_mr_addr[p];
        seen_value = cmd_mr_data[p];
        fields_ok  = fields_ok && (cmd_bank[p] == '0) && !cmd_bl32[p] && !cmd_masked[p];
        case (cmd[p])
          CMD_MRW: begin
            seen_kind = K_MRW;
            fields_ok = fields_ok && (cmd_addr[p] == '0);
          end
          CMD_MRR: begin
            seen_kind = K_MRR;
            fields_ok = fields_ok && (cmd_addr[p] == '0) && (cmd_mr_data[p] == '0);
          end
          CMD_CBT: begin
            seen_kind = K_CBT;
            fields_ok = fields_ok && (cmd_addr[p][ROW_MAX_W-1:CBT_PAT_W] == '0)
                && (cmd_mr_addr[p] == '0) && (cmd_mr_data[p] == '0);
          end
          CMD_MPC: begin
            fields_ok = fields_ok && (cmd_addr[p] == '0) && (cmd_mr_addr[p] == '0);
            if (cmd_mr_data[p] == trn.mpc[MPC_RDC]) seen_kind = K_RDC;
            else if (cmd_mr_data[p] == trn.mpc[MPC_WFF]) seen_kind = K_WFF;
            else if (cmd_mr_data[p] == trn.mpc[MPC_RFF]) seen_kind = K_RFF;
            else if (cmd_mr_data[p] == trn.mpc[MPC_OSC]) seen_kind = K_OSC;
            else known_cmd = 1'b0;
          end
          default: known_cmd = 1'b0;
        endcase
      end
    end
  end

  logic issued;
  int   issued_ck;

  assign issued    = seen_count != 0;
  assign issued_ck = 4 * cycle_q + seen_phase;

  a_slot_granted :
  assert property (@(posedge clk) disable iff (!rst_n) issued |-> grant)
  else $error("engine command while not granted");

  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) seen_count <= 1)
  else $error("%0d engine commands in one cycle", seen_count);

  a_slot_kind :
  assert property (@(posedge clk) disable iff (!rst_n) issued |-> known_cmd && fields_ok)
  else $error("engine command not MRW, MRR, MPC or CBT, or with a stray field");

  // ---------------------------------------------------------------------------
  // Timing rules
  // ---------------------------------------------------------------------------
  int   last_ck   [NUM_KINDS_SEEN];
  logic last_valid[NUM_KINDS_SEEN];
  logic gap_ok;
  int   gap_short;

  always_comb begin
    gap_ok    = 1'b1;
    gap_short = 0;
    if (issued && seen_kind != K_NONE) begin
      for (int x = 0; x < NUM_KINDS_SEEN; x++) begin
        if (last_valid[x] && (issued_ck - last_ck[x] < rule(x, seen_kind, tab))) begin
          gap_ok    = 1'b0;
          gap_short = x;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int x = 0; x < NUM_KINDS_SEEN; x++) begin
        last_ck[x]    <= 0;
        last_valid[x] <= 1'b0;
      end
    end else if (issued && seen_kind != K_NONE) begin
      last_ck[seen_kind]    <= issued_ck;
      last_valid[seen_kind] <= 1'b1;
    end
  end

  a_gap :
  assert property (@(posedge clk) disable iff (!rst_n) gap_ok)
  else
    $error(
        "command kind %0d at CK %0d breaks the gap from kind %0d", seen_kind, issued_ck, gap_short
    );

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  logic       active_q;
  logic       start;
  lx_trn_op_e op_kind_q;
  int         op_total_q;
  int         op_issued_q;
  int         op_records_q;
  logic       op_stopped_q;
  logic       op_failed_q;

  assign start = req && !active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      op_kind_q    <= OP_MRW;
      op_total_q   <= 0;
      op_issued_q  <= 0;
      op_records_q <= 0;
      op_stopped_q <= 1'b0;
      op_failed_q  <= 1'b0;
    end else begin
      active_q <= (active_q || req) && !done;
      if (start) begin
        op_kind_q    <= kind;
        op_total_q   <= (kind == OP_FIFO) ? 2 * max_of(1, int'(repeats)) : max_of(1, int'(repeats));
        op_issued_q  <= 0;
        op_records_q <= 0;
        op_stopped_q <= stop || !grant;
        op_failed_q  <= 1'b0;
      end else begin
        if (issued) op_issued_q <= op_issued_q + 1;
        if (cmp_valid) op_records_q <= op_records_q + 1;
        if (stop || !grant) op_stopped_q <= 1'b1;
        if (rd_missing) op_failed_q <= 1'b1;
      end
    end
  end

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) req && !done |=> req && $stable(
      kind
  ) && $stable(
      mrw
  ) && $stable(
      point
  ) && $stable(
      repeats
  ))
  else $error("operation request dropped or changed before done");

  a_done_req :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> active_q && req)
  else $error("done with no operation");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("done held for more than one cycle");

  logic repeat_op;

  assign repeat_op = (op_kind_q == OP_CBT) || (op_kind_q == OP_RDC) || (op_kind_q == OP_FIFO);

  a_cmp_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid |-> active_q && repeat_op && !op_stopped_q)
  else $error("compare record outside an operation or after its stop");

  a_cmp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid |-> (cmp_first == (op_records_q == 0))
      && (cmp_last == (op_records_q == op_total_q / ((op_kind_q == OP_FIFO) ? 2 : 1) - 1)))
  else $error("compare record %0d with first %0b last %0b", op_records_q, cmp_first, cmp_last);

  a_cmp_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && repeat_op && !op_stopped_q |-> op_records_q == op_total_q / ((op_kind_q == OP_FIFO) ? 2 : 1))
  else $error("operation done after %0d compare records", op_records_q);

  // Repeats issue back to back: once the first command of a repeat operation
  // is out, each next one is at the first CK its gaps allow
  int   next_kind;
  int   next_ck;
  logic flow_q;

  always_comb begin
    next_kind = K_RDC;
    if (op_kind_q == OP_CBT) next_kind = K_CBT;
    if (op_kind_q == OP_FIFO) next_kind = (op_issued_q % 2 == 0) ? K_WFF : K_RFF;
    next_ck = 0;
    for (int x = 0; x < NUM_KINDS_SEEN; x++) begin
      if (last_valid[x]) next_ck = max_of(next_ck, last_ck[x] + rule(x, next_kind, tab));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) flow_q <= 1'b0;
    else
      flow_q <= active_q && !start && repeat_op && !done && (op_issued_q > 0 || issued)
        && !stop && grant && !rd_failed && !op_stopped_q;
  end

  a_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_q && (op_issued_q < op_total_q) && grant && (next_ck < 4 * cycle_q + 4)
      |-> issued && (issued_ck == next_ck) && (seen_kind == next_kind))
  else $error("repeat due at CK %0d not issued there", next_ck);

  // ---------------------------------------------------------------------------
  // Command-bus training
  // ---------------------------------------------------------------------------
  logic                             training_q;
  logic                             training_now;
  logic                             enter_now;
  logic                             exit_now;
  logic [     MR_W-1:0]             desc_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] ca_phy_q;
  logic [NUM_LANES-1:0]             ca_known_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] ca_entry_q;
  logic                             stop_seen_q;

  assign enter_now = issued && (seen_kind == K_MRW) && !training_q && (seen_addr == desc_addr)
      && ((seen_value & trn.cbt_set) != '0);
  assign exit_now = issued && (seen_kind == K_MRW) && training_q && (seen_addr == desc_q)
      && ((seen_value & trn.cbt_set) == '0);
  assign training_now = enter_now || (training_q && !exit_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      training_q  <= 1'b0;
      desc_q      <= '0;
      ca_phy_q    <= '0;
      ca_known_q  <= '0;
      ca_entry_q  <= '0;
      stop_seen_q <= 1'b0;
    end else begin
      training_q <= training_now && grant;
      if (enter_now) begin
        desc_q     <= seen_addr;
        ca_entry_q <= ca_phy_q;
      end
      if (dly_req && dly_ack && dly_idx[KIND_W-1:0] == KIND_W'(unsigned'(DLY_CA))) begin
        ca_phy_q[dly_idx[DLY_IDX_W-1]]   <= dly_we ? dly_wdata : dly_rdata;
        ca_known_q[dly_idx[DLY_IDX_W-1]] <= 1'b1;
      end
      // The controller reloads every code after the grant falls
      if (!grant) ca_known_q <= '0;
      stop_seen_q <= (stop_seen_q || stop) && (training_now || active_q || stop);
    end
  end

  a_cbt_in_training :
  assert property (@(posedge clk) disable iff (!rst_n) issued && seen_kind == K_CBT |-> training_q)
  else $error("CBT outside command-bus training");

  a_training_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued && training_q |-> (seen_kind == K_CBT) || (seen_kind == K_MRW && seen_addr == desc_q))
  else $error("command other than CBT or a descriptor MRW in command-bus training");

  a_entry_codes :
  assert property (@(posedge clk) disable iff (!rst_n) enter_now |-> ca_known_q == '1)
  else $error("training entered with the CA codes of the window start not read");

  a_exit_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      exit_now |-> (ca_known_q == '1) && (ca_phy_q == ca_entry_q))
  else $error("training exit with CA codes %h, entry codes %h", ca_phy_q, ca_entry_q);

  a_cbt_flag :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> cbt == training_now)
  else $error("cbt flag %0b, DRAM in training %0b", cbt, training_now);

  a_done_out_of_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && op_stopped_q && grant |-> !training_now)
  else $error("stopped operation done in command-bus training");

  a_idle_out_of_training :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !training_now)
  else $error("idle in command-bus training");

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Bit k of the window is phase k counted from phase 0 of this cycle
  localparam int LFSR_SEEN_W = SEED_W;

  logic [     WINDOW-1:0] expect_en_q;
  logic [     WINDOW-1:0] placed;
  logic [LFSR_SEEN_W-1:0] lfsr_q;
  logic [LFSR_SEEN_W-1:0] lfsr_next;
  logic                   lfsr_known_q;
  logic                   lfsr_synced;
  logic                   lfsr_ok;

  always_comb begin
    placed = '0;
    if (issued && seen_kind == K_WFF) begin
      for (int k = 0; k < BURST_PHASES; k++) placed[WIN_LEAD+seen_phase+int'(tab.wl)+k] = 1'b1;
    end
  end

  // Each phase carries the LFSR state after one more step. A take-back that
  // cuts a burst short leaves the sequence to be picked up again.
  always_comb begin
    logic [LFSR_SEEN_W-1:0] state;
    state       = lfsr_q;
    lfsr_synced = lfsr_known_q;
    lfsr_ok     = 1'b1;
    for (int i = 0; i < NUM_PHASES; i++) begin
      if (wrdata_en[i]) begin
        if (lfsr_synced) begin
          state = {state[LFSR_SEEN_W-2:0], state[31] ^ state[21] ^ state[1] ^ state[0]};
          if (wrdata[i] != state) lfsr_ok = 1'b0;
        end else begin
          state       = wrdata[i];
          lfsr_synced = 1'b1;
        end
      end
    end
    lfsr_next = state;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !grant) expect_en_q <= '0;
    else expect_en_q <= (expect_en_q | placed) >> NUM_PHASES;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q       <= 1;
      lfsr_known_q <= 1'b0;
    end else if (start && kind == OP_MRW && mrw == MRW_LIST) begin
      lfsr_q       <= (trn.seed == '0) ? 1 : trn.seed;
      lfsr_known_q <= 1'b1;
    end else begin
      lfsr_q       <= lfsr_next;
      lfsr_known_q <= lfsr_synced && !(!grant && expect_en_q != '0);
    end
  end

  a_wrdata_en :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> wrdata_en == expect_en_q[NUM_PHASES-1:0])
  else $error("write data enables %b, expected %b", wrdata_en, expect_en_q[NUM_PHASES-1:0]);

  a_wrdata_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) (expect_en_q & placed) == '0)
  else $error("two write FIFO bursts on one data phase");

  a_wrdata_mask :
  assert property (@(posedge clk) disable iff (!rst_n) wrdata_mask == '0)
  else $error("write FIFO data with mask bits set");

  a_wrdata_lfsr :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_ok)
  else $error("write FIFO data off the LFSR sequence");

  // ---------------------------------------------------------------------------
  // Read deadlines
  // ---------------------------------------------------------------------------
  // A read stays owed until the unit takes it whole, or until its deadline
  // has passed once a missing burst has failed it
  int   read_deadline[READ_DEPTH];
  logic read_failed  [READ_DEPTH];
  int   read_wr_q;
  int   read_rd_q;
  int   owed;
  int   due_cycle;
  logic head_late;
  logic new_read;

  assign owed = read_wr_q - read_rd_q;
  assign new_read = issued && is_read(seen_kind);
  assign due_cycle = cycle_q + int'(tab.phy_rl) + (seen_phase + int'(tab.rl) + BURST_PHASES - 1) / 4
      + RD_WINDOW;
  assign head_late = (owed > 0) && !read_failed[read_rd_q%READ_DEPTH]
      && (cycle_q >= read_deadline[read_rd_q%READ_DEPTH] + 2);

  always_ff @(posedge clk) begin
    if (!rst_n || !grant) begin
      read_wr_q <= 0;
      read_rd_q <= 0;
    end else begin
      int rd;
      rd = read_rd_q;
      if (rd_whole && (owed > 0)) rd++;
      if (rd_missing) begin
        for (int i = rd; i < read_wr_q; i++) read_failed[i%READ_DEPTH] <= 1'b1;
      end
      if (rd < read_wr_q && read_failed[rd%READ_DEPTH] && cycle_q >= read_deadline[rd%READ_DEPTH] + 1)
        rd++;
      if (new_read) begin
        read_deadline[read_wr_q%READ_DEPTH] <= due_cycle;
        read_failed[read_wr_q%READ_DEPTH]   <= op_failed_q || rd_missing;
        read_wr_q                           <= read_wr_q + 1;
      end
      read_rd_q <= rd;
    end
  end

  a_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_whole || rd_missing |-> owed > 0)
  else $error("read return with no engine read owed");

  a_read_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) !head_late)
  else $error("engine read past its deadline neither whole nor failed");

  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_push && (tag_count == TAG_COUNT_W'(unsigned'(TAG_DEPTH))) |-> rd_whole || rd_missing || tag_flush)
  else $error("engine read tag queue overflow");

  a_done_reads_in :
  assert property (@(posedge clk) disable iff (!rst_n) done && grant |-> owed == 0)
  else $error("operation done with %0d reads owed", owed);

  a_idle_reads_in :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> owed == 0)
  else $error("idle with %0d reads owed", owed);

  a_idle_writes_out :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> expect_en_q == '0)
  else $error("idle with write FIFO data still to send");

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  logic dly_req_q;
  logic dly_ack_q;
  logic dly_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dly_req_q <= 1'b0;
      dly_ack_q <= 1'b0;
    end else begin
      dly_req_q <= dly_req;
      dly_ack_q <= dly_ack;
    end
  end

  assign dly_new = dly_req && (!dly_req_q || dly_ack_q);

  a_dly_held :
  assert property (@(posedge clk) disable iff (!rst_n) dly_req && !dly_ack |=> dly_req && $stable(
      dly_we
  ) && $stable(
      dly_idx
  ) && $stable(
      dly_wdata
  ))
  else $error("delay-code request changed before its acknowledge");

  a_dly_granted :
  assert property (@(posedge clk) disable iff (!rst_n) dly_new |-> $past(grant))
  else $error("delay-code request raised after the grant fell");

  // A code changes only once every return of the last one is in. The CA
  // write-back of a stop in training is the one exception.
  a_dly_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_new && dly_we && !(training_q && stop_seen_q) |-> owed == 0 && expect_en_q == '0)
  else $error("code written with %0d reads owed or write data in flight", owed);

  a_idle_dly :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !dly_req)
  else $error("idle with a delay-code request pending");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_rdc_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      issued && seen_kind == K_RDC && last_valid[K_RDC] && issued_ck - last_ck[K_RDC] == int'(tab.t_ccd));

  c_cbt_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      issued && seen_kind == K_CBT && last_valid[K_CBT]
      && issued_ck - last_ck[K_CBT] == rule(
      K_CBT, K_CBT, tab
  ));

  c_fifo_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
      issued && seen_kind == K_RFF && last_valid[K_WFF]
      && issued_ck - last_ck[K_WFF] == rule(
      K_WFF, K_RFF, tab
  ));

  c_missing :
  cover property (@(posedge clk) disable iff (!rst_n) rd_missing);

  c_stop_exit :
  cover property (@(posedge clk) disable iff (!rst_n) exit_now && stop_seen_q);

  c_take_back :
  cover property (@(posedge clk) disable iff (!rst_n) active_q && !grant);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) owed > 0 && read_failed[read_rd_q%READ_DEPTH]);

endmodule

bind lx_trn_op lx_trn_op_chk #(
    .TAG_DEPTH(lx_trn_op_pkg::TAG_DEPTH)
) u_lx_trn_op_chk (
    .clk        (clk),
    .unit_rst_n (rst_n),
    .grant      (grant_i),
    .trn        (cfg.trn),
    .req        (op.req),
    .kind       (op.kind),
    .mrw        (op.mrw),
    .point      (op.point),
    .repeats    (op.repeats),
    .desc_addr  (op.mr_addr),
    .stop       (op.stop),
    .done       (op.done),
    .cbt        (op.cbt),
    .idle       (op.idle),
    .cmp_valid  (cmp.valid),
    .cmp_first  (cmp.first),
    .cmp_last   (cmp.last),
    .cmd        (phy.cmd),
    .cmd_addr   (phy.cmd_addr),
    .cmd_mr_addr(phy.cmd_mr_addr),
    .cmd_mr_data(phy.cmd_mr_data),
    .cmd_bank   (phy.cmd_bank),
    .cmd_bl32   (phy.cmd_bl32),
    .cmd_masked (phy.cmd_masked),
    .wrdata     (phy.wrdata),
    .wrdata_en  (phy.wrdata_en),
    .wrdata_mask(phy.wrdata_mask),
    .dly_req    (phy.dly_req),
    .dly_we     (phy.dly_we),
    .dly_idx    (phy.dly_idx),
    .dly_wdata  (phy.dly_wdata),
    .dly_ack    (phy.dly_ack),
    .dly_rdata  (phy.dly_rdata),
    .rd_whole   (u_rd.head_done),
    .rd_missing (u_rd.head_miss),
    .rd_failed  (rd_failed),
    .tag_push   (u_rd.push_q),
    .tag_flush  (u_rd.flush || u_rd.head_miss || u_rd.discard_q),
    .tag_count  (u_rd.tag_count_q)
);
