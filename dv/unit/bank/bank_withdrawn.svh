// =============================================================================
// bank_withdrawn.svh : requests withdrawn or held back in their issue cycle
// =============================================================================

// ---------------------------------------------------------------------------
// Withdrawal settings
// ---------------------------------------------------------------------------
localparam int WITHDRAW_BANK = 2;
localparam int WITHDRAW_REF_BANK = 5;
localparam int WITHDRAW_OFFSETS = 6;
localparam int WITHDRAW_SETTLE = 80;
localparam int WITHDRAW_WINDOW = 60;

// A trial presents one read to the open bank WITHDRAW_BANK and raises a
// two-CK request some cycles later. Cycles count from the one in which the
// read is queued, and -1 stands for an event that did not come.
typedef struct {
  int     col;
  int     seq_ack;
  int     ref_ack;
  longint preas;
  longint refpbs;
  longint acts;
} withdraw_result_t;

bit [ROW_MAX_W-1:0] withdraw_row;

function automatic int withdraw_add(input int b, input bit [ROW_MAX_W-1:0] row);
  for (int i = 0; i < QDEPTH; i++) begin
    if (!entry[i].valid) begin
      entry[i]       = '{default: '0};
      entry[i].valid = 1'b1;
      entry[i].bank  = BANK_W'(b);
      entry[i].row   = row;
      entry[i].ccol  = CCOL_W'(i);
      entry[i].port  = PORT_W'(i % NUM_PORTS);
      entry[i].slot  = SLOT_W'(i % NUM_SLOTS);
      entry[i].born  = cycle;
      return i;
    end
  end
  return -1;
endfunction

// Every trial starts with the row open and every gap run out
task automatic withdraw_prepare();
  if (!m_open[WITHDRAW_BANK] || m_row[WITHDRAW_BANK] != withdraw_row) begin
    void'(withdraw_add(WITHDRAW_BANK, withdraw_row));
    drain();
  end
  wait_cycles(WITHDRAW_SETTLE);
endtask

// The two-CK request is a sequence PREA, or a REFPB that is not urgent when
// refpb is set. It is raised at offset and stands from the next cycle. The
// PREA is withdrawn from cycle withdraw_at on, and the read's candidate is
// dropped in cycle drop_at alone.
task automatic withdraw_trial(input bit refpb, input int offset, input int withdraw_at,
                              input int drop_at, output withdraw_result_t r);
  longint preas;
  longint refpbs;
  longint acts;
  int     q;

  withdraw_prepare();
  r      = '{col: -1, seq_ack: -1, ref_ack: -1, default: 0};
  preas  = n_cmd[CMD_PREA];
  refpbs = n_cmd[CMD_REFPB];
  acts   = n_cmd[CMD_ACT];
  q      = withdraw_add(WITHDRAW_BANK, withdraw_row);

  for (int n = 0; n < WITHDRAW_WINDOW; n++) begin
    if (n == offset) begin
      if (refpb) begin
        ref_wanted_bank   = BANK_W'(WITHDRAW_REF_BANK);
        ref_wanted_urgent = 0;
        ref_bank_wanted   = 1;
      end else push_seq(CMD_PREA);
    end
    if (n + 1 == withdraw_at && r.seq_ack < 0) seq_withdraw = 1;
    cand_drop[WITHDRAW_BANK] = n + 1 == drop_at;
    @(negedge clk);

    if (cand.issue_valid && cand.issue_qidx == QIDX_W'(q) && r.col < 0) r.col = n + 1;
    if (seq.cmd_ack && r.seq_ack < 0) r.seq_ack = n + 1;
    if (refr.ref_ack && r.ref_ack < 0) r.ref_ack = n + 1;
  end

  r.preas  = n_cmd[CMD_PREA] - preas;
  r.refpbs = n_cmd[CMD_REFPB] - refpbs;
  r.acts   = n_cmd[CMD_ACT] - acts;
  `FAIL_IF(r.col < 0 || entry[q].valid, $sformatf("offset %0d: read to bank %0d never issued",
                                                  offset, WITHDRAW_BANK))
endtask

// ---------------------------------------------------------------------------
// Sequence PREA withdrawn against a column command
// ---------------------------------------------------------------------------
// PREA never pairs with a column command and takes the cycle from it. A PREA
// withdrawn in the cycle it would issue must not be acknowledged or issued.
// Where the column command lost that cycle to it, the column command must
// take the cycle with its entry, which the generic column checks verify.
task automatic withdraw_prea_case(output int pairs);
  withdraw_result_t alone;
  withdraw_result_t withdrawn;
  pairs = 0;
  for (int offset = 0; offset < WITHDRAW_OFFSETS; offset++) begin
    withdraw_trial(0, offset, -1, -1, alone);
    `FAIL_IF(alone.seq_ack < 0 || alone.preas != 1, $sformatf(
             "offset %0d: PREA not issued with nothing withdrawn", offset))

    withdraw_trial(0, offset, alone.seq_ack, -1, withdrawn);
    `FAIL_IF(withdrawn.seq_ack >= 0 || withdrawn.preas != 0, $sformatf(
             "offset %0d: PREA withdrawn from cycle %0d was acknowledged or issued",
             offset,
             alone.seq_ack
             ))
    `FAIL_IF(withdrawn.acts != 0, $sformatf(
             "offset %0d: row opened again although the PREA was withdrawn", offset))
    if (withdrawn.col == alone.seq_ack && alone.col != alone.seq_ack) pairs++;
  end
endtask

// ---------------------------------------------------------------------------
// Candidate dropped against a REFPB
// ---------------------------------------------------------------------------
// The read's candidate drops in the cycle its column command would issue. The
// column command must wait for the candidate to return, and a REFPB chosen
// with it issues in that cycle.
task automatic withdraw_candidate_case(output int pairs);
  withdraw_result_t alone;
  withdraw_result_t dropped;
  pairs = 0;
  for (int offset = 0; offset < WITHDRAW_OFFSETS; offset++) begin
    withdraw_trial(1, offset, -1, -1, alone);
    `FAIL_IF(alone.ref_ack < 0 || alone.refpbs != 1, $sformatf(
             "offset %0d: REFPB not issued with nothing dropped", offset))

    withdraw_trial(1, offset, -1, alone.col, dropped);
    `FAIL_IF(dropped.col == alone.col, $sformatf(
             "offset %0d: column command issued in cycle %0d with its candidate dropped",
             offset,
             alone.col
             ))
    `FAIL_IF(dropped.ref_ack < 0 || dropped.refpbs != 1, $sformatf(
             "offset %0d: REFPB not issued once with the candidate dropped", offset))
    if (dropped.ref_ack == alone.col) pairs++;
  end
endtask

// ---------------------------------------------------------------------------
// Urgent REFPB and MRW released together
// ---------------------------------------------------------------------------
// Both wait out tRFCab after a sequence REFAB. The urgent REFPB takes the
// cycle, and tRFCpb keeps the MRW out of it, so the MRW must not be
// acknowledged before the cycle in which it issues. Cycles count from the
// REFAB's acknowledge.
task automatic mrw_yield_trial(input bit refpb, output int mrw_ack, output int ref_ack);
  int     refab_ack;
  int     seq_acks;
  longint mrws;
  longint refpbs;

  wait_cycles(WITHDRAW_SETTLE);
  refab_ack        = -1;
  mrw_ack          = -1;
  ref_ack          = -1;
  seq_acks         = 0;
  mrws             = n_cmd[CMD_MRW];
  refpbs           = n_cmd[CMD_REFPB];
  seq_back_to_back = 1;
  push_seq(CMD_REFAB);
  push_seq(CMD_MRW);

  for (int n = 0; n < WITHDRAW_WINDOW; n++) begin
    @(negedge clk);
    if (refr.ref_ack && ref_ack < 0) ref_ack = n - refab_ack;
    if (seq.cmd_ack) begin
      seq_acks++;
      if (seq_acks == 2) mrw_ack = n - refab_ack;
      if (seq_acks == 1) refab_ack = n;
      if (seq_acks == 1 && refpb) begin
        ref_wanted_bank   = BANK_W'(WITHDRAW_REF_BANK);
        ref_wanted_urgent = 1;
        ref_bank_wanted   = 1;
      end
    end
  end
  seq_back_to_back = 0;

  `FAIL_IF(mrw_ack < 0 || n_cmd[CMD_MRW] != mrws + 1, "MRW after REFAB not issued once")
  `FAIL_IF(refpb && (ref_ack < 0 || n_cmd[CMD_REFPB] != refpbs + 1),
           "urgent REFPB after REFAB not issued once")
endtask

task automatic mrw_yield_case();
  int mrw_alone;
  int mrw_ack;
  int ref_ack;
  int no_ref;
  mrw_yield_trial(0, mrw_alone, no_ref);
  mrw_yield_trial(1, mrw_ack, ref_ack);
  $display("  after REFAB: MRW alone in cycle %0d, urgent REFPB in cycle %0d and MRW in %0d",
           mrw_alone, ref_ack, mrw_ack);
  `FAIL_IF(ref_ack != mrw_alone,
           $sformatf("urgent REFPB issued in cycle %0d, the MRW alone in cycle %0d", ref_ack,
                     mrw_alone))
  `FAIL_IF(mrw_ack <= ref_ack,
           $sformatf("MRW acknowledged in cycle %0d, not after the urgent REFPB in cycle %0d",
                     mrw_ack, ref_ack))
endtask

// ---------------------------------------------------------------------------
// Phase
// ---------------------------------------------------------------------------
task automatic phase_withdrawn();
  int prea_pairs;
  int cand_pairs;
  $display("phase: requests withdrawn in the cycle they would issue");
  set_mixed();
  shuffle_pct        = 0;
  cfg.gcfg.page_idle = 16'd0;
  withdraw_row       = ROW_MAX_W'($urandom_range(65535));

  for (int k = 0; k < 2; k++) begin
    do_reset((k == 0) ? timing_a() : timing_b());
    traffic_on = 0;
    refresh_on = 0;
    ref_manual = 1;
    withdraw_prea_case(prea_pairs);
    withdraw_candidate_case(cand_pairs);
    mrw_yield_case();
    ref_manual = 0;
    $display(
        "  set %s: PREA withdrawn against a column in %0d offsets, candidate dropped against a REFPB in %0d",
        (k == 0) ? "A" : "B", prea_pairs, cand_pairs);
    `FAIL_IF(prea_pairs == 0, "no offset put the withdrawn PREA and the column in one cycle")
    `FAIL_IF(cand_pairs == 0, "no offset put the dropped candidate and the REFPB in one cycle")
  end
endtask
