// =============================================================================
// lx_bank_pick.sv : choice of next cycle's two commands
// =============================================================================

module lx_bank_pick
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic hold_off,

    // Queued work is held, sequence, refresh and power commands are not
    input logic queue_hold,

    // Bank proposals
    input logic    [NUM_BANKS-1:0]             want_long,
    input logic    [NUM_BANKS-1:0]             want_pre,
    input lx_cmd_t [NUM_BANKS-1:0]             long_cmd,
    input logic    [NUM_BANKS-1:0][QIDX_W-1:0] long_qidx,
    input logic    [NUM_BANKS-1:0][RANK_W-1:0] cand_rank,
    input logic    [NUM_BANKS-1:0][       5:0] pre_reason,

    // Readiness in the next cycle
    input logic [NUM_BANKS-1:0] act_ready,
    input logic [NUM_BANKS-1:0] rd_ready,
    input logic [NUM_BANKS-1:0] wr_ready,
    input logic [NUM_BANKS-1:0] wrm_ready,
    input logic [NUM_BANKS-1:0] pre_ready,
    input logic [NUM_BANKS-1:0] refpb_ready,
    input logic                 prea_ready,
    input logic                 allbank_ready,
    input logic                 mrr_ready,
    input logic                 srx_ready,
    input logic                 pde_ready,
    input logic                 pdx_ready,

    // Channel state
    input logic    [NUM_BANKS-1:0] open,
    input lx_pwr_e                 pwr,
    input logic                    refreshed,

    // Requests
    input logic                 seq_req,
    input lx_cmd_e              seq_cmd,
    input logic    [  MR_W-1:0] seq_mr_addr,
    input logic    [  MR_W-1:0] seq_mr_data,
    input logic                 seq_switch,
    input logic                 ref_active,
    input logic                 ref_all,
    input logic    [BANK_W-1:0] ref_bank,
    input logic                 ref_urgent,
    input logic                 pd_active,
    input logic                 sr_active,
    input logic                 wake_active,

    // Choice, registered
    output lx_cmd_t               bank_cmd_q,
    output logic    [ QIDX_W-1:0] bank_qidx_q,
    output logic    [NUM_BANKS:0] long_win_q,
    output logic    [NUM_BANKS:0] short_win_q,
    output lx_cmd_t               chan_long_q,
    output logic                  chan_long_switch_q,
    output lx_cmd_e               chan_short_cmd_q,
    output logic    [       15:0] chan_short_hot_q,
    output logic    [ BANK_W-1:0] chan_short_bank_q,
    output logic                  chan_short_seq_q,
    output logic                  chan_short_ref_q,
    output logic                  chan_short_pwr_q,
    output logic                  short_priority_q
);

  localparam int CHAN = NUM_BANKS;
  localparam int LEVEL_W = 3;

  // Priority levels of two-CK commands, lowest value first
  localparam logic [LEVEL_W-1:0] LVL_URGENT = 3'd0;
  localparam logic [LEVEL_W-1:0] LVL_SEQ = 3'd1;
  localparam logic [LEVEL_W-1:0] LVL_CAND = 3'd2;
  localparam logic [LEVEL_W-1:0] LVL_REFRESH = 3'd3;
  localparam logic [LEVEL_W-1:0] LVL_IDLE = 3'd4;
  localparam logic [LEVEL_W-1:0] LVL_POWER = 3'd5;
  localparam logic [LEVEL_W-1:0] LVL_NONE = 3'd7;

  // PRE reason bits from the bank machines
  localparam int WHY_URGENT = 5;
  localparam int WHY_SEQ = 4;
  localparam int WHY_CAND = 3;
  localparam int WHY_REFRESH = 2;
  localparam int WHY_IDLE = 1;

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------
  logic pwr_active;
  logic all_closed;
  logic many_open;
  logic ref_target_closed;

  assign pwr_active        = pwr == PWR_ACTIVE;
  assign all_closed        = ~|open;
  assign many_open         = |(open & (open - NUM_BANKS'(1'b1)));
  assign ref_target_closed = !open[ref_bank];

  // ---------------------------------------------------------------------------
  // Channel proposals
  // ---------------------------------------------------------------------------
  // One two-CK channel command in fixed order: urgent refresh, sequence,
  // wake, refresh, idle self-refresh and power-down. An item that still waits
  // for its banks to close lets the next one through. SRE also waits until
  // every bank has been refreshed since the last SRX.
  logic                  chan_short_want;
  lx_cmd_e               chan_short_cmd;
  logic    [ BANK_W-1:0] chan_short_bank;
  logic    [LEVEL_W-1:0] chan_short_level;
  logic                  chan_short_seq;
  logic                  chan_short_ref;
  logic                  chan_short_pwr;
  logic                  chan_long_want;
  lx_cmd_t               chan_long_cmd;

  logic                  ref_has_cmd;
  lx_cmd_e               ref_cmd;
  logic                  seq_has_short;
  logic                  seq_has_long;
  lx_cmd_e               seq_short_cmd;
  logic                  seq_short_close;

  always_comb begin
    ref_has_cmd = 1'b0;
    ref_cmd     = CMD_NOP;
    if (ref_active && pwr_active) begin
      if (!ref_all && ref_target_closed) begin
        ref_has_cmd = 1'b1;
        ref_cmd     = CMD_REFPB;
      end else if (ref_all && all_closed) begin
        ref_has_cmd = 1'b1;
        ref_cmd     = CMD_REFAB;
      end else if (ref_all && many_open) begin
        ref_has_cmd = 1'b1;
        ref_cmd     = CMD_PREA;
      end
    end
  end

  always_comb begin
    seq_has_short   = 1'b0;
    seq_has_long    = 1'b0;
    seq_short_cmd   = CMD_NOP;
    seq_short_close = 1'b0;
    if (seq_req) begin
      case (seq_cmd)
        CMD_PREA: begin
          seq_has_short = pwr_active;
          seq_short_cmd = CMD_PREA;
        end
        CMD_REFAB, CMD_SRE, CMD_MRW, CMD_MRR: begin
          if (pwr_active && all_closed) begin
            seq_has_long  = seq_cmd == CMD_MRW || seq_cmd == CMD_MRR;
            seq_has_short = seq_cmd == CMD_REFAB || (seq_cmd == CMD_SRE && refreshed);
            seq_short_cmd = seq_cmd;
          end else if (pwr_active && many_open) begin
            seq_has_short   = 1'b1;
            seq_short_cmd   = CMD_PREA;
            seq_short_close = 1'b1;
          end
        end
        CMD_PDE: begin
          seq_has_short = pwr == PWR_ACTIVE || pwr == PWR_SR;
          seq_short_cmd = CMD_PDE;
        end
        CMD_PDX: begin
          seq_has_short = pwr == PWR_PD || pwr == PWR_SRPD;
          seq_short_cmd = CMD_PDX;
        end
        CMD_SRX: begin
          seq_has_short = pwr == PWR_SR;
          seq_short_cmd = CMD_SRX;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    chan_short_want  = 1'b1;
    chan_short_cmd   = CMD_NOP;
    chan_short_bank  = ref_bank;
    chan_short_level = LVL_NONE;
    chan_short_seq   = 1'b0;
    chan_short_ref   = 1'b0;
    chan_short_pwr   = 1'b0;

    if (ref_has_cmd && ref_urgent) begin
      chan_short_cmd   = ref_cmd;
      chan_short_level = LVL_URGENT;
      chan_short_ref   = ref_cmd != CMD_PREA;
    end else if (seq_has_short) begin
      chan_short_cmd   = seq_short_cmd;
      chan_short_level = LVL_SEQ;
      chan_short_seq   = !seq_short_close;
    end else if (wake_active && (pwr == PWR_PD || pwr == PWR_SRPD)) begin
      chan_short_cmd   = CMD_PDX;
      chan_short_level = LVL_SEQ;
      chan_short_pwr   = 1'b1;
    end else if (wake_active && pwr == PWR_SR) begin
      chan_short_cmd   = CMD_SRX;
      chan_short_level = LVL_SEQ;
      chan_short_pwr   = 1'b1;
    end else if (ref_has_cmd) begin
      chan_short_cmd   = ref_cmd;
      chan_short_level = LVL_REFRESH;
      chan_short_ref   = ref_cmd != CMD_PREA;
    end else if (sr_active && pwr_active && all_closed && refreshed) begin
      chan_short_cmd   = CMD_SRE;
      chan_short_level = LVL_POWER;
      chan_short_pwr   = 1'b1;
    end else if (sr_active && pwr_active && many_open) begin
      chan_short_cmd   = CMD_PREA;
      chan_short_level = LVL_POWER;
    end else if (sr_active && pwr == PWR_PD) begin
      // Self-refresh asked for in power-down is entered through PDX
      chan_short_cmd   = CMD_PDX;
      chan_short_level = LVL_POWER;
      chan_short_pwr   = 1'b1;
    end else if (pd_active && !(sr_active && pwr_active)
                 && (pwr == PWR_ACTIVE || pwr == PWR_SR)) begin
      chan_short_cmd   = CMD_PDE;
      chan_short_level = LVL_POWER;
      chan_short_pwr   = 1'b1;
    end else begin
      chan_short_want = 1'b0;
    end
  end

  always_comb begin
    chan_long_want        = seq_has_long;
    chan_long_cmd         = '0;
    chan_long_cmd.cmd     = seq_cmd;
    chan_long_cmd.mr_addr = seq_mr_addr;
    chan_long_cmd.mr_data = seq_mr_data;
  end

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------
  // The banks of the commands chosen last cycle are left out, because those
  // commands may issue now. A two-CK channel command changes the state of
  // every bank or the power state, so it leaves out every bank.
  logic [NUM_BANKS-1:0] busy_bank;
  logic                 busy_all;
  logic                 busy_chan;
  logic [  NUM_BANKS:0] long_ready;
  logic [  NUM_BANKS:0] short_ready;
  logic                 chan_short_ready;
  logic                 chan_long_ready;

  assign busy_all  = short_win_q[CHAN] && !chan_short_hot_q[CMD_REFPB];
  assign busy_chan = long_win_q[CHAN] || short_win_q[CHAN];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      busy_bank[b] = long_win_q[b] || short_win_q[b] || busy_all
                     || (short_win_q[CHAN] && chan_short_bank_q == BANK_W'($unsigned(b)));
    end
  end

  always_comb begin
    case (chan_short_cmd)
      CMD_PREA:  chan_short_ready = prea_ready;
      CMD_REFPB: chan_short_ready = refpb_ready[chan_short_bank];
      CMD_REFAB: chan_short_ready = allbank_ready;
      CMD_SRE:   chan_short_ready = allbank_ready;
      CMD_SRX:   chan_short_ready = srx_ready;
      CMD_PDE:   chan_short_ready = pde_ready;
      CMD_PDX:   chan_short_ready = pdx_ready;
      default:   chan_short_ready = 1'b0;
    endcase
    chan_long_ready = (seq_cmd == CMD_MRR) ? mrr_ready : allbank_ready;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      case (long_cmd[b].cmd)
        CMD_ACT: long_ready[b] = act_ready[b];
        CMD_RD:  long_ready[b] = rd_ready[b];
        default: long_ready[b] = long_cmd[b].masked ? wrm_ready[b] : wr_ready[b];
      endcase
      long_ready[b] = long_ready[b] && want_long[b] && !busy_bank[b] && pwr_active && !hold_off
          && !queue_hold;
      short_ready[b] = want_pre[b] && pre_ready[b] && !busy_bank[b] && pwr_active && !hold_off;
    end
    long_ready[CHAN]  = chan_long_want && chan_long_ready && !busy_chan && !hold_off;
    short_ready[CHAN] = chan_short_want && chan_short_ready && !busy_chan && !hold_off;
  end

  // ---------------------------------------------------------------------------
  // Pass turn
  // ---------------------------------------------------------------------------
  // A bank whose four-CK command lost the slot PASS_LIMIT times while ready is
  // passed over. One passed-over bank at a time, round robin, holds the turn
  // until its command wins or is withdrawn. Without the turn, a stream of
  // column commands and the shared round-robin pointer can keep one bank's
  // ACT losing for as long as the stream lasts.
  localparam int PASS_LIMIT = 4;
  localparam int PASS_W = 3;

  logic [NUM_BANKS-1:0][PASS_W-1:0] pass_count;
  logic [NUM_BANKS-1:0]             passed_over;
  logic                             turn_valid;
  logic [   BANK_W-1:0]             turn_bank;
  logic [   BANK_W-1:0]             turn_next;
  logic [NUM_BANKS-1:0]             turn_hot;
  logic                             turn_found;
  logic [   BANK_W-1:0]             turn_pick;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      passed_over[b] = pass_count[b] == PASS_W'($unsigned(PASS_LIMIT));
      turn_hot[b]    = turn_valid && (turn_bank == BANK_W'($unsigned(b)));
    end

    turn_found = 1'b0;
    turn_pick  = '0;
    for (int n = NUM_BANKS - 1; n >= 0; n--) begin
      if (passed_over[BANK_W'($unsigned(n))+turn_next]) begin
        turn_found = 1'b1;
        turn_pick  = BANK_W'($unsigned(n)) + turn_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Priority
  // ---------------------------------------------------------------------------
  logic [   BANK_W-1:0]                long_next_bank;
  logic [   BANK_W-1:0]                short_next_bank;
  logic [NUM_BANKS-1:0][  LEVEL_W-1:0] pre_level;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] long_beats;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] short_beats;
  logic [NUM_BANKS-1:0]                chan_beats;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pre_reason[b][WHY_URGENT]) pre_level[b] = LVL_URGENT;
      else if (pre_reason[b][WHY_SEQ]) pre_level[b] = LVL_SEQ;
      else if (pre_reason[b][WHY_CAND]) pre_level[b] = LVL_CAND;
      else if (pre_reason[b][WHY_REFRESH]) pre_level[b] = LVL_REFRESH;
      else if (pre_reason[b][WHY_IDLE]) pre_level[b] = LVL_IDLE;
      else pre_level[b] = LVL_POWER;
    end
  end

  // The bank holding the pass turn first, then column commands before ACTs,
  // then the candidate rank. Ties go to the bank nearest after the last
  // winner.
  always_comb begin
    for (int i = 0; i < NUM_BANKS; i++) begin
      for (int j = 0; j < NUM_BANKS; j++) begin
        logic i_col;
        logic j_col;
        logic rank_gt;
        logic rank_eq;
        logic long_turn;
        logic short_turn;
        i_col = long_cmd[i].cmd != CMD_ACT;
        j_col = long_cmd[j].cmd != CMD_ACT;
        rank_gt = cand_rank[i] > cand_rank[j];
        rank_eq = cand_rank[i] == cand_rank[j];
        long_turn = BANK_W'($unsigned(i)) - long_next_bank < BANK_W'($unsigned(j)) - long_next_bank;
        short_turn = BANK_W'($unsigned(i)) - short_next_bank <
            BANK_W'($unsigned(j)) - short_next_bank;

        long_beats[i][j] = turn_hot[i] || (!turn_hot[j] && ((i_col && !j_col)
                           || (i_col == j_col && (rank_gt || (rank_eq && long_turn)))));

        if (pre_level[i] != pre_level[j]) short_beats[i][j] = pre_level[i] < pre_level[j];
        else if (pre_level[i] == LVL_CAND) short_beats[i][j] = rank_gt || (rank_eq && short_turn);
        else short_beats[i][j] = short_turn;
      end
      chan_beats[i] = chan_short_level <= pre_level[i];
    end
  end

  logic [NUM_BANKS:0] long_win;
  logic [NUM_BANKS:0] short_win;

  always_comb begin
    long_win[CHAN]  = long_ready[CHAN];
    short_win[CHAN] = short_ready[CHAN];
    for (int i = 0; i < NUM_BANKS; i++) begin
      long_win[i]  = long_ready[i] && !long_ready[CHAN];
      short_win[i] = short_ready[i] && !(short_ready[CHAN] && chan_beats[i]);
      if (short_ready[i] && !chan_beats[i]) short_win[CHAN] = 1'b0;
      for (int j = 0; j < NUM_BANKS; j++) begin
        if (j != i) begin
          long_win[i]  = long_win[i] && (!long_ready[j] || long_beats[i][j]);
          short_win[i] = short_win[i] && (!short_ready[j] || short_beats[i][j]);
        end
      end
    end
  end

  // Pass counts and turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_count <= '0;
      turn_valid <= 1'b0;
      turn_bank  <= '0;
      turn_next  <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!want_long[b] || long_win[b]) pass_count[b] <= '0;
        else if (long_ready[b] && !passed_over[b]) pass_count[b] <= pass_count[b] + PASS_W'(1'b1);
      end

      // No turn goes to a bank whose command wins in the cycle it is found.
      // Its count clears, and the turn would otherwise stay with the column
      // command that follows its ACT.
      if (turn_valid) begin
        if (!(|(turn_hot & want_long)) || |(turn_hot & long_win[NUM_BANKS-1:0])) begin
          turn_valid <= 1'b0;
          turn_next  <= turn_bank + BANK_W'(1'b1);
        end
      end else if (turn_found && !long_win[{1'b0, turn_pick}]) begin
        turn_valid <= 1'b1;
        turn_bank  <= turn_pick;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Choice registers
  // ---------------------------------------------------------------------------
  logic               short_priority;
  logic [LEVEL_W-1:0] short_win_level;

  always_comb begin
    short_win_level = short_win[CHAN] ? chan_short_level : LVL_NONE;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (short_win[b]) short_win_level = pre_level[b];
    end
  end

  assign short_priority = short_win_level <= LVL_SEQ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_win_q        <= '0;
      short_win_q       <= '0;
      chan_short_cmd_q  <= CMD_NOP;
      chan_short_hot_q  <= '0;
      chan_short_bank_q <= '0;
      chan_short_seq_q  <= 1'b0;
      chan_short_ref_q  <= 1'b0;
      chan_short_pwr_q  <= 1'b0;
      short_priority_q  <= 1'b0;
      long_next_bank    <= '0;
      short_next_bank   <= '0;
    end else begin
      long_win_q        <= long_win;
      short_win_q       <= short_win;
      chan_short_cmd_q  <= chan_short_cmd;
      chan_short_hot_q  <= 16'(1'b1) << chan_short_cmd;
      chan_short_bank_q <= chan_short_bank;
      chan_short_seq_q  <= chan_short_seq;
      chan_short_ref_q  <= chan_short_ref;
      chan_short_pwr_q  <= chan_short_pwr;
      short_priority_q  <= short_priority;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (long_win[b]) long_next_bank <= BANK_W'($unsigned(b + 1));
        if (short_win[b]) short_next_bank <= BANK_W'($unsigned(b + 1));
      end
    end
  end

  // Only the winning bank's proposal is kept, because no other is read. The
  // issue stage reads it without a valid bit, so it is reset to zero.
  lx_cmd_t              win_cmd;
  logic    [QIDX_W-1:0] win_qidx;

  always_comb begin
    win_cmd  = '0;
    win_qidx = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (long_win[b]) begin
        win_cmd  = win_cmd | long_cmd[b];
        win_qidx = win_qidx | long_qidx[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_cmd_q  <= '0;
      bank_qidx_q <= '0;
    end else begin
      bank_cmd_q  <= win_cmd;
      bank_qidx_q <= win_qidx;
    end
  end

  always_ff @(posedge clk) begin
    chan_long_q        <= chan_long_cmd;
    chan_long_switch_q <= seq_switch;
  end

endmodule
