// =============================================================================
// lx_bank_issue.sv : phase placement and issue of the chosen commands
// =============================================================================

module lx_bank_issue
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Choice from the last cycle
    input lx_cmd_t               bank_cmd_q,
    input logic    [ QIDX_W-1:0] bank_qidx_q,
    input logic                  cand_live,
    input logic    [NUM_BANKS:0] long_win_q,
    input logic    [NUM_BANKS:0] short_win_q,
    input lx_cmd_t               chan_long_q,
    input logic                  chan_long_switch_q,
    input lx_cmd_e               chan_short_cmd_q,
    input logic    [       15:0] chan_short_hot_q,
    input logic    [ BANK_W-1:0] chan_short_bank_q,
    input logic                  chan_short_seq_q,
    input logic                  chan_short_ref_q,
    input logic                  chan_short_pwr_q,
    input logic                  short_priority_q,

    // Requests in this cycle
    input logic               seq_req,
    input lx_cmd_e            seq_cmd,
    input logic    [MR_W-1:0] seq_mr_addr,
    input logic    [MR_W-1:0] seq_mr_data,
    input logic               seq_switch,
    input logic               ref_active,
    input logic               pd_active,
    input logic               sr_active,
    input logic               wake_active,

    // Allowed phases in this cycle
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] act_now,
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] rd_now,
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] wr_now,
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] wrm_now,
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] pre_now,
    input logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] refpb_now,
    input logic [NUM_PHASES-1:0]                 prea_now,
    input logic [NUM_PHASES-1:0]                 allbank_now,
    input logic [NUM_PHASES-1:0]                 mrr_now,
    input logic [NUM_PHASES-1:0]                 srx_now,
    input logic [NUM_PHASES-1:0]                 pde_now,
    input logic [NUM_PHASES-1:0]                 pdx_now,
    input logic [           1:0]                 pair_rrd,
    input logic [           1:0]                 pair_rpab,
    input logic [           1:0]                 pair_rfcpb,
    input logic [           1:0]                 pair_rfcab,

    input logic [NUM_BANKS-1:0] open,

    // Chosen commands, for readiness
    output logic                    chosen_long_valid,
    output lx_cmd_e                 chosen_long_cmd,
    output logic                    chosen_long_bl32,
    output logic                    chosen_long_masked,
    output logic                    chosen_long_switch,
    output logic                    chosen_short_valid,
    output lx_cmd_e                 chosen_short_cmd,
    output logic    [NUM_BANKS-1:0] chosen_short_bank,

    // Decided commands
    output logic                  long_valid,
    output logic [NUM_PHASES-1:0] long_phase,
    output logic                  short_valid,
    output logic [NUM_PHASES-1:0] short_phase,
    output logic [ NUM_BANKS-1:0] issue_act,
    output logic [ NUM_BANKS-1:0] issue_col,
    output logic [ NUM_BANKS-1:0] issue_close,

    output logic              seq_ack,
    output logic              ref_ack,
    output logic              col_valid,
    output logic [QIDX_W-1:0] col_qidx,

    output lx_pwr_e                              pwr,
    output logic                                 refreshed,
    output logic    [           1:0]             recent_valid,
    output logic    [           1:0][QIDX_W-1:0] recent_qidx,
    output lx_cmd_t [NUM_PHASES-1:0]             slot_q
);

  localparam int CHAN = NUM_BANKS;

  // ---------------------------------------------------------------------------
  // Chosen commands
  // ---------------------------------------------------------------------------
  lx_cmd_t                 long_fields;
  logic    [   QIDX_W-1:0] long_qidx;
  lx_cmd_t                 short_fields;
  logic    [NUM_BANKS-1:0] chan_bank_hot;

  // The bank command register is zero when no bank won
  always_comb begin
    long_fields = bank_cmd_q;
    if (long_win_q[CHAN]) long_fields = long_fields | chan_long_q;
  end

  assign long_qidx = bank_qidx_q;

  always_comb begin
    chan_bank_hot                    = '0;
    chan_bank_hot[chan_short_bank_q] = chan_short_hot_q[CMD_REFPB];

    short_fields                     = '0;
    if (short_win_q[CHAN]) begin
      short_fields.cmd  = chan_short_cmd_q;
      short_fields.bank = chan_short_hot_q[CMD_REFPB] ? chan_short_bank_q : '0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (short_win_q[b]) begin
        short_fields.cmd  = CMD_PRE;
        short_fields.bank = BANK_W'($unsigned(b));
      end
    end
  end

  // Codes of four-CK commands and NOP never reach the two-CK channel slot
  logic unused_codes;
  assign unused_codes = ^{chan_short_hot_q[15:14], chan_short_hot_q[9:8], chan_short_hot_q[4:0]};

  assign chosen_long_valid = |long_win_q;
  assign chosen_long_cmd = long_fields.cmd;
  assign chosen_long_bl32 = long_fields.bl32;
  assign chosen_long_masked = long_fields.masked;
  assign chosen_long_switch = long_win_q[CHAN] && chan_long_switch_q;
  assign chosen_short_valid = |short_win_q;
  assign chosen_short_cmd = short_fields.cmd;
  assign chosen_short_bank = short_win_q[NUM_BANKS-1:0] | (short_win_q[CHAN] ? chan_bank_hot : '0);

  // ---------------------------------------------------------------------------
  // Checks against the current state
  // ---------------------------------------------------------------------------
  logic                    all_closed;
  logic                    long_is_act;
  logic                    long_is_col;
  logic                    long_is_mr;
  logic                    long_state_ok;
  logic                    short_state_ok;
  logic                    short_pwr_ok;
  lx_pwr_e                 pwr_state;
  logic    [NUM_BANKS-1:0] refreshed_bank;

  assign all_closed  = ~|open;
  assign long_is_act = long_fields.cmd == CMD_ACT;
  assign long_is_col = long_fields.cmd == CMD_RD || long_fields.cmd == CMD_WR;
  assign long_is_mr  = long_win_q[CHAN];

  // A sequence, refresh or power-state command issues only while its request
  // still stands unchanged, because those requests may be withdrawn. A
  // refresh request never changes while it stands.
  logic chan_long_live;
  logic chan_short_live;

  assign chan_long_live = seq_req && seq_cmd == chan_long_q.cmd && seq_mr_addr == chan_long_q.mr_addr
                          && (chan_long_q.cmd == CMD_MRR || seq_mr_data == chan_long_q.mr_data)
                          && seq_switch == chan_long_switch_q;

  always_comb begin
    chan_short_live = 1'b1;
    if (chan_short_seq_q) chan_short_live = seq_req && seq_cmd == chan_short_cmd_q;
    else if (chan_short_ref_q) chan_short_live = ref_active;
    else if (chan_short_pwr_q) begin
      if (chan_short_hot_q[CMD_PDE]) chan_short_live = pd_active;
      else if (chan_short_hot_q[CMD_SRE]) chan_short_live = sr_active;
      else if (chan_short_hot_q[CMD_PDX]) chan_short_live = wake_active || sr_active;
      else chan_short_live = wake_active;
    end
  end

  // The requests and candidates of this cycle come from other units late in
  // the cycle, so the state checks leave them out and the decisions below
  // take them last. At most one of the bank bits and the channel bit of each
  // choice is set. The kept nets stop synthesis from merging the request
  // checks back into the state checks.
  (* keep *) logic long_live;
  (* keep *) logic short_live;

  assign long_live  = long_win_q[CHAN] ? chan_long_live : !long_is_col || cand_live;
  assign short_live = !short_win_q[CHAN] || chan_short_live;

  always_comb begin
    long_state_ok = long_win_q[CHAN] && all_closed;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (long_win_q[b]) long_state_ok = long_is_act ? !open[b] : open[b];
    end
  end

  always_comb begin
    short_state_ok = 1'b1;
    short_pwr_ok   = pwr_state == PWR_ACTIVE;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (short_win_q[b]) short_state_ok = open[b];
    end
    if (short_win_q[CHAN]) begin
      if (chan_short_hot_q[CMD_REFPB]) short_state_ok = !open[chan_short_bank_q];
      else if (chan_short_hot_q[CMD_REFAB] || chan_short_hot_q[CMD_SRE]) begin
        short_state_ok = all_closed;
      end else short_state_ok = 1'b1;

      if (chan_short_hot_q[CMD_PDE]) short_pwr_ok = pwr_state == PWR_ACTIVE || pwr_state == PWR_SR;
      else if (chan_short_hot_q[CMD_PDX])
        short_pwr_ok = pwr_state == PWR_PD || pwr_state == PWR_SRPD;
      else if (chan_short_hot_q[CMD_SRX]) short_pwr_ok = pwr_state == PWR_SR;
      else short_pwr_ok = pwr_state == PWR_ACTIVE;
    end
  end

  // ---------------------------------------------------------------------------
  // Allowed phases
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] long_mask;
  logic [NUM_PHASES-1:0] short_mask;

  always_comb begin
    long_mask = '0;
    if (long_win_q[CHAN]) long_mask = (chan_long_q.cmd == CMD_MRR) ? mrr_now : allbank_now;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (long_win_q[b]) begin
        case (bank_cmd_q.cmd)
          CMD_ACT: long_mask = act_now[b];
          CMD_RD:  long_mask = rd_now[b];
          default: long_mask = bank_cmd_q.masked ? wrm_now[b] : wr_now[b];
        endcase
      end
    end
  end

  always_comb begin
    short_mask = '0;
    if (short_win_q[CHAN]) begin
      short_mask = ({NUM_PHASES{chan_short_hot_q[CMD_PREA]}} & prea_now)
                   | ({NUM_PHASES{chan_short_hot_q[CMD_REFPB]}} & refpb_now[chan_short_bank_q])
                   | ({NUM_PHASES{chan_short_hot_q[CMD_REFAB] | chan_short_hot_q[CMD_SRE]}} & allbank_now)
                   | ({NUM_PHASES{chan_short_hot_q[CMD_SRX]}} & srx_now)
                   | ({NUM_PHASES{chan_short_hot_q[CMD_PDE]}} & pde_now)
                   | ({NUM_PHASES{chan_short_hot_q[CMD_PDX]}} & pdx_now);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (short_win_q[b]) short_mask = pre_now[b];
    end
  end

  // The gates only turn on later in a cycle, so phase 3 says whether a
  // command can issue at all and the lowest set bit is its phase. These
  // leave out this cycle's requests.
  logic                  long_can;
  logic                  short_can;
  logic [NUM_PHASES-1:0] long_at;
  logic [NUM_PHASES-1:0] short_at;

  assign long_can  = long_state_ok && pwr_state == PWR_ACTIVE && long_mask[NUM_PHASES-1];
  assign short_can = |short_win_q && short_state_ok && short_pwr_ok && short_mask[NUM_PHASES-1];

  assign long_at   = long_mask & ~(long_mask << 1);
  assign short_at  = short_mask & ~(short_mask << 1);

  // ---------------------------------------------------------------------------
  // Same-cycle pair
  // ---------------------------------------------------------------------------
  // A pair fits only with the two-CK command first, two or three CK ahead.
  // Bit 0 of pair_ok says a gap of two CK meets every rule between the two,
  // bit 1 a gap of three.
  logic [           1:0] pair_ok;
  logic                  same_bank;
  logic [NUM_PHASES-1:0] fit_mask;
  logic [NUM_PHASES-1:0] long_fit;
  logic [NUM_PHASES-1:0] long_fit_at;
  logic                  pair_fits;
  logic                  short_leads;

  assign same_bank = |(long_win_q[NUM_BANKS-1:0] & chosen_short_bank);

  always_comb begin
    if (same_bank) pair_ok = 2'b00;
    else if (!short_win_q[CHAN]) pair_ok = 2'b11;
    else begin
      if (chan_short_hot_q[CMD_PREA]) pair_ok = long_is_col ? 2'b00 : pair_rpab;
      else if (chan_short_hot_q[CMD_REFPB])
        pair_ok = long_is_act ? pair_rrd : (long_is_mr ? pair_rfcpb : 2'b11);
      else if (chan_short_hot_q[CMD_REFAB]) pair_ok = pair_rfcab;
      else pair_ok = 2'b00;
    end
  end

  // Phases where the four-CK command may follow the two-CK one
  always_comb begin
    fit_mask = '0;
    if (short_at[0]) fit_mask = {pair_ok[1], pair_ok[0], 2'b00};
    else if (short_at[1]) fit_mask = {pair_ok[0], 3'b000};
  end

  assign long_fit    = long_mask & fit_mask;
  assign long_fit_at = long_fit & ~(long_fit << 1);
  assign pair_fits   = |(long_at & fit_mask);

  // On a clash the four-CK command keeps its slot, except against urgent
  // refresh and sequence commands, which move it later in the cycle or out.
  // Each command's decision is formed for both outcomes of the other's
  // request check, alone when the other cannot issue and paired when it can,
  // and the request checks choose last.
  (* keep *) logic long_alone;
  (* keep *) logic long_paired;
  (* keep *) logic short_alone;
  (* keep *) logic short_paired;

  assign long_alone   = long_can;
  assign long_paired  = long_can && (!short_can || !short_priority_q || |long_fit);
  assign short_alone  = short_can;
  assign short_paired = short_can && (!long_can || short_priority_q || pair_fits);

  assign short_leads  = short_live && short_can && short_priority_q;
  assign long_valid   = long_live && (short_live ? long_paired : long_alone);
  assign short_valid  = short_live && (long_live ? short_paired : short_alone);
  assign long_phase   = short_leads ? long_fit_at : long_at;
  assign short_phase  = short_at;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      issue_act[b] = long_valid && long_win_q[b] && long_is_act;
      issue_col[b] = long_valid && long_win_q[b] && long_is_col;
      issue_close[b] = short_valid
                       && (short_win_q[b] || (short_win_q[CHAN] && chan_short_hot_q[CMD_PREA]));
    end
  end

  // The acknowledgements and the column issue leave the unit in this cycle,
  // so each is chosen from its four outcomes by the two request checks.
  logic long_seq;
  logic short_seq;
  logic short_ref;
  logic long_col;

  assign long_seq  = long_win_q[CHAN];
  assign short_seq = short_win_q[CHAN] && chan_short_seq_q;
  assign short_ref = short_win_q[CHAN] && chan_short_ref_q;
  assign long_col  = long_is_col && !long_win_q[CHAN];

  always_comb begin
    case ({long_live, short_live})
      2'b11: begin
        seq_ack   = (long_seq && long_paired) || (short_seq && short_paired);
        ref_ack   = short_ref && short_paired;
        col_valid = long_col && long_paired;
      end
      2'b10: begin
        seq_ack   = long_seq && long_alone;
        ref_ack   = 1'b0;
        col_valid = long_col && long_alone;
      end
      2'b01: begin
        seq_ack   = short_seq && short_alone;
        ref_ack   = short_ref && short_alone;
        col_valid = 1'b0;
      end
      default: begin
        seq_ack   = 1'b0;
        ref_ack   = 1'b0;
        col_valid = 1'b0;
      end
    endcase
  end

  assign col_qidx = long_qidx;

  // ---------------------------------------------------------------------------
  // Power state and refresh since self-refresh exit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_state      <= PWR_PD;
      refreshed_bank <= '1;
    end else if (short_valid) begin
      case (short_fields.cmd)
        CMD_PDE: pwr_state <= (pwr_state == PWR_SR) ? PWR_SRPD : PWR_PD;
        CMD_PDX: pwr_state <= (pwr_state == PWR_SRPD) ? PWR_SR : PWR_ACTIVE;
        CMD_SRE: pwr_state <= PWR_SR;
        CMD_SRX: pwr_state <= PWR_ACTIVE;
        default: ;
      endcase
      case (short_fields.cmd)
        CMD_SRX:   refreshed_bank <= '0;
        CMD_REFAB: refreshed_bank <= '1;
        CMD_REFPB: refreshed_bank <= refreshed_bank | chosen_short_bank;
        default:   ;
      endcase
    end
  end

  assign refreshed = &refreshed_bank;
  assign pwr       = pwr_state;

  // ---------------------------------------------------------------------------
  // Column history and command slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
      recent_qidx  <= '0;
      slot_q       <= '0;
    end else begin
      recent_valid <= {recent_valid[0], col_valid};
      recent_qidx  <= {recent_qidx[0], col_qidx};
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (long_valid && long_phase[p]) slot_q[p] <= long_fields;
        else if (short_valid && short_at[p]) slot_q[p] <= short_fields;
        else slot_q[p] <= '0;
      end
    end
  end

endmodule
