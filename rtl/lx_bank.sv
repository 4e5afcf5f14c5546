// =============================================================================
// lx_bank.sv : bank machines and phase-slot arbiter
// =============================================================================

module lx_bank
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_cfg_if.dst   cfg,
    lx_seq_if.bank  seq,
    lx_cand_if.bank cand,
    lx_ref_if.bank  refr,
    lx_cmd_if.bank  cmd
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // Cycles without commands after reset and after a counter clear, while the
  // gap tables follow the active set
  localparam int HOLD_CYCLES = 4;
  localparam int HOLD_W = 3;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic                    ref_active;
  logic                    pd_active;
  logic                    sr_active;
  logic                    wake_active;
  logic                    seq_close;
  logic    [NUM_BANKS-1:0] ref_target;
  lx_pwr_e                 pwr;

  assign ref_active = refr.ref_req && seq.ref_enable;
  assign wake_active = refr.wake_req && seq.ref_enable;
  assign pd_active = refr.pd_req && seq.ref_enable && !wake_active;
  assign sr_active = refr.sr_req && seq.ref_enable && !wake_active;

  assign seq_close = seq.cmd_req && (seq.cmd == CMD_REFAB || seq.cmd == CMD_SRE
                                     || seq.cmd == CMD_MRW || seq.cmd == CMD_MRR);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_target[b] = ref_active && (refr.ref_all || refr.ref_bank == BANK_W'($unsigned(b)));
    end
  end

  // ---------------------------------------------------------------------------
  // Hold-off after reset and counter clear
  // ---------------------------------------------------------------------------
  logic [HOLD_W-1:0] hold_count;
  logic              hold_off;

  always_ff @(posedge clk) begin
    if (!rst_n || seq.counters_clear) hold_count <= HOLD_W'(HOLD_CYCLES);
    else if (hold_count != '0) hold_count <= hold_count - HOLD_W'(1'b1);
  end

  assign hold_off = hold_count != '0;

  // ---------------------------------------------------------------------------
  // Bank machines
  // ---------------------------------------------------------------------------
  logic    [NUM_BANKS-1:0]                open;
  logic    [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row;
  logic    [NUM_BANKS-1:0]                want_long;
  logic    [NUM_BANKS-1:0]                want_pre;
  lx_cmd_t [NUM_BANKS-1:0]                long_cmd;
  logic    [NUM_BANKS-1:0][   QIDX_W-1:0] long_qidx;
  logic    [NUM_BANKS-1:0][   RANK_W-1:0] cand_rank;
  logic    [NUM_BANKS-1:0][          5:0] pre_reason;
  logic    [NUM_BANKS-1:0]                issue_act;
  logic    [NUM_BANKS-1:0]                issue_col;
  logic    [NUM_BANKS-1:0]                issue_close;
  logic    [          1:0]                recent_valid;
  logic    [          1:0][   QIDX_W-1:0] recent_qidx;
  lx_cmd_t                                bank_cmd_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign cand_rank[b] = cand.best[b].rank;

    lx_bank_machine #(
        .BANK(b)
    ) u_machine (
        .clk            (clk),
        .rst_n          (rst_n),
        .cand_valid     (cand.cand_valid[b]),
        .best           (cand.best[b]),
        .row_hit_pending(cand.row_hit_pending[b]),
        .recent_valid   (recent_valid),
        .recent_qidx    (recent_qidx),
        .page_idle      (cfg.gcfg.page_idle),
        .close_urgent   (ref_target[b] && refr.ref_urgent),
        .close_seq      (seq_close),
        .close_refresh  (ref_target[b] && !refr.ref_urgent),
        .close_power    (sr_active && pwr == PWR_ACTIVE),
        .hold_act       (ref_target[b] || seq.cmd_req || sr_active),
        .issue_act      (issue_act[b]),
        .issue_col      (issue_col[b]),
        .issue_close    (issue_close[b]),
        .issue_row      (bank_cmd_q.addr),
        .open           (open[b]),
        .open_row       (open_row[b]),
        .want_long      (want_long[b]),
        .want_pre       (want_pre[b]),
        .long_cmd       (long_cmd[b]),
        .long_qidx      (long_qidx[b]),
        .pre_reason     (pre_reason[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] act_now;
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] rd_now;
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] wr_now;
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] wrm_now;
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] pre_now;
  logic    [ NUM_BANKS-1:0][NUM_PHASES-1:0] refpb_now;
  logic    [NUM_PHASES-1:0]                 prea_now;
  logic    [NUM_PHASES-1:0]                 allbank_now;
  logic    [NUM_PHASES-1:0]                 mrr_now;
  logic    [NUM_PHASES-1:0]                 srx_now;
  logic    [NUM_PHASES-1:0]                 pde_now;
  logic    [NUM_PHASES-1:0]                 pdx_now;
  logic    [ NUM_BANKS-1:0]                 act_ready;
  logic    [ NUM_BANKS-1:0]                 rd_ready;
  logic    [ NUM_BANKS-1:0]                 wr_ready;
  logic    [ NUM_BANKS-1:0]                 wrm_ready;
  logic    [ NUM_BANKS-1:0]                 pre_ready;
  logic    [ NUM_BANKS-1:0]                 refpb_ready;
  logic                                     prea_ready;
  logic                                     allbank_ready;
  logic                                     mrr_ready;
  logic                                     srx_ready;
  logic                                     pde_ready;
  logic                                     pdx_ready;
  logic    [           1:0]                 pair_rrd;
  logic    [           1:0]                 pair_rpab;
  logic    [           1:0]                 pair_rfcpb;
  logic    [           1:0]                 pair_rfcab;

  logic                                     long_valid;
  logic    [NUM_PHASES-1:0]                 long_phase;
  logic                                     short_valid;
  logic    [NUM_PHASES-1:0]                 short_phase;
  logic                                     chosen_long_valid;
  lx_cmd_e                                  chosen_long_cmd;
  logic                                     chosen_long_bl32;
  logic                                     chosen_long_masked;
  logic                                     chosen_long_switch;
  logic                                     chosen_short_valid;
  lx_cmd_e                                  chosen_short_cmd;
  logic    [ NUM_BANKS-1:0]                 chosen_short_bank;
  logic    [   NUM_BANKS:0]                 long_win_q;
  logic    [   NUM_BANKS:0]                 short_win_q;

  lx_bank_timers u_timers (
      .clk             (clk),
      .rst_n           (rst_n),
      .timing          (cfg.timing),
      .clear           (seq.counters_clear),
      .long_valid      (long_valid),
      .long_cmd        (chosen_long_cmd),
      .long_bank       (long_win_q[NUM_BANKS-1:0]),
      .long_bl32       (chosen_long_bl32),
      .long_masked     (chosen_long_masked),
      .long_switch     (chosen_long_switch),
      .long_phase      (long_phase),
      .short_valid     (short_valid),
      .short_cmd       (chosen_short_cmd),
      .short_bank      (chosen_short_bank),
      .short_phase     (short_phase),
      .pend_long_valid (chosen_long_valid),
      .pend_long_cmd   (chosen_long_cmd),
      .pend_long_bank  (long_win_q[NUM_BANKS-1:0]),
      .pend_long_bl32  (chosen_long_bl32),
      .pend_long_masked(chosen_long_masked),
      .pend_long_switch(chosen_long_switch),
      .pend_short_valid(chosen_short_valid),
      .pend_short_cmd  (chosen_short_cmd),
      .pend_short_bank (chosen_short_bank),
      .act_now         (act_now),
      .rd_now          (rd_now),
      .wr_now          (wr_now),
      .wrm_now         (wrm_now),
      .pre_now         (pre_now),
      .refpb_now       (refpb_now),
      .prea_now        (prea_now),
      .allbank_now     (allbank_now),
      .mrr_now         (mrr_now),
      .srx_now         (srx_now),
      .pde_now         (pde_now),
      .pdx_now         (pdx_now),
      .act_ready       (act_ready),
      .rd_ready        (rd_ready),
      .wr_ready        (wr_ready),
      .wrm_ready       (wrm_ready),
      .pre_ready       (pre_ready),
      .refpb_ready     (refpb_ready),
      .prea_ready      (prea_ready),
      .allbank_ready   (allbank_ready),
      .mrr_ready       (mrr_ready),
      .srx_ready       (srx_ready),
      .pde_ready       (pde_ready),
      .pdx_ready       (pdx_ready),
      .pair_rrd        (pair_rrd),
      .pair_rpab       (pair_rpab),
      .pair_rfcpb      (pair_rfcpb),
      .pair_rfcab      (pair_rfcab)
  );

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------
  logic    [QIDX_W-1:0] bank_qidx_q;
  logic                 cand_live;
  lx_cmd_t              chan_long_q;
  logic                 chan_long_switch_q;
  lx_cmd_e              chan_short_cmd_q;
  logic    [      15:0] chan_short_hot_q;
  logic    [BANK_W-1:0] chan_short_bank_q;
  logic                 chan_short_seq_q;
  logic                 chan_short_ref_q;
  logic                 chan_short_pwr_q;
  logic                 short_priority_q;
  logic                 refreshed;

  lx_bank_pick u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .hold_off          (hold_off),
      .want_long         (want_long),
      .want_pre          (want_pre),
      .long_cmd          (long_cmd),
      .long_qidx         (long_qidx),
      .cand_rank         (cand_rank),
      .pre_reason        (pre_reason),
      .act_ready         (act_ready),
      .rd_ready          (rd_ready),
      .wr_ready          (wr_ready),
      .wrm_ready         (wrm_ready),
      .pre_ready         (pre_ready),
      .refpb_ready       (refpb_ready),
      .prea_ready        (prea_ready),
      .allbank_ready     (allbank_ready),
      .mrr_ready         (mrr_ready),
      .srx_ready         (srx_ready),
      .pde_ready         (pde_ready),
      .pdx_ready         (pdx_ready),
      .open              (open),
      .pwr               (pwr),
      .refreshed         (refreshed),
      .seq_req           (seq.cmd_req),
      .seq_cmd           (seq.cmd),
      .seq_mr_addr       (seq.cmd_mr_addr),
      .seq_mr_data       (seq.cmd_mr_data),
      .seq_switch        (seq.cmd_switch),
      .ref_active        (ref_active),
      .ref_all           (refr.ref_all),
      .ref_bank          (refr.ref_bank),
      .ref_urgent        (refr.ref_urgent),
      .pd_active         (pd_active),
      .sr_active         (sr_active),
      .wake_active       (wake_active),
      .bank_cmd_q        (bank_cmd_q),
      .bank_qidx_q       (bank_qidx_q),
      .long_win_q        (long_win_q),
      .short_win_q       (short_win_q),
      .chan_long_q       (chan_long_q),
      .chan_long_switch_q(chan_long_switch_q),
      .chan_short_cmd_q  (chan_short_cmd_q),
      .chan_short_hot_q  (chan_short_hot_q),
      .chan_short_bank_q (chan_short_bank_q),
      .chan_short_seq_q  (chan_short_seq_q),
      .chan_short_ref_q  (chan_short_ref_q),
      .chan_short_pwr_q  (chan_short_pwr_q),
      .short_priority_q  (short_priority_q)
  );

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic              seq_ack;
  logic              ref_ack;
  logic              col_valid;
  logic [QIDX_W-1:0] col_qidx;

  // A column command issues only while its entry is still the bank's
  // candidate, because the scheduler retires exactly the presented entry.
  // The candidates arrive late in the cycle, so every bank's is compared with
  // the chosen entry, and the comparison of the winning bank is taken last.
  // At most one bank wins.
  logic [NUM_BANKS-1:0] cand_same;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      cand_same[b] = cand.cand_valid[b] && cand.best[b].qidx == bank_qidx_q;
    end
  end

  assign cand_live = |(long_win_q[NUM_BANKS-1:0] & cand_same);

  lx_bank_issue u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_cmd_q        (bank_cmd_q),
      .bank_qidx_q       (bank_qidx_q),
      .cand_live         (cand_live),
      .long_win_q        (long_win_q),
      .short_win_q       (short_win_q),
      .chan_long_q       (chan_long_q),
      .chan_long_switch_q(chan_long_switch_q),
      .chan_short_cmd_q  (chan_short_cmd_q),
      .chan_short_hot_q  (chan_short_hot_q),
      .chan_short_bank_q (chan_short_bank_q),
      .chan_short_seq_q  (chan_short_seq_q),
      .chan_short_ref_q  (chan_short_ref_q),
      .chan_short_pwr_q  (chan_short_pwr_q),
      .short_priority_q  (short_priority_q),
      .seq_req           (seq.cmd_req),
      .seq_cmd           (seq.cmd),
      .seq_mr_addr       (seq.cmd_mr_addr),
      .seq_mr_data       (seq.cmd_mr_data),
      .seq_switch        (seq.cmd_switch),
      .ref_active        (ref_active),
      .pd_active         (pd_active),
      .sr_active         (sr_active),
      .wake_active       (wake_active),
      .act_now           (act_now),
      .rd_now            (rd_now),
      .wr_now            (wr_now),
      .wrm_now           (wrm_now),
      .pre_now           (pre_now),
      .refpb_now         (refpb_now),
      .prea_now          (prea_now),
      .allbank_now       (allbank_now),
      .mrr_now           (mrr_now),
      .srx_now           (srx_now),
      .pde_now           (pde_now),
      .pdx_now           (pdx_now),
      .pair_rrd          (pair_rrd),
      .pair_rpab         (pair_rpab),
      .pair_rfcpb        (pair_rfcpb),
      .pair_rfcab        (pair_rfcab),
      .open              (open),
      .chosen_long_valid (chosen_long_valid),
      .chosen_long_cmd   (chosen_long_cmd),
      .chosen_long_bl32  (chosen_long_bl32),
      .chosen_long_masked(chosen_long_masked),
      .chosen_long_switch(chosen_long_switch),
      .chosen_short_valid(chosen_short_valid),
      .chosen_short_cmd  (chosen_short_cmd),
      .chosen_short_bank (chosen_short_bank),
      .long_valid        (long_valid),
      .long_phase        (long_phase),
      .short_valid       (short_valid),
      .short_phase       (short_phase),
      .issue_act         (issue_act),
      .issue_col         (issue_col),
      .issue_close       (issue_close),
      .seq_ack           (seq_ack),
      .ref_ack           (ref_ack),
      .col_valid         (col_valid),
      .col_qidx          (col_qidx),
      .pwr               (pwr),
      .refreshed         (refreshed),
      .recent_valid      (recent_valid),
      .recent_qidx       (recent_qidx),
      .slot_q            (cmd.slot)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign seq.cmd_ack       = seq_ack;
  assign seq.pwr_state     = pwr;
  assign refr.ref_ack      = ref_ack;
  assign refr.bank_open    = open;
  assign refr.bank_pending = cand.bank_pending;
  assign cand.open_valid   = open;
  assign cand.open_row     = open_row;
  assign cand.issue_valid  = col_valid;
  assign cand.issue_qidx   = col_qidx;

endmodule
