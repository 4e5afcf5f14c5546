// =============================================================================
// lx_fsc.sv : initialization and frequency change sequencer
// =============================================================================

module lx_fsc
  import lx_pkg::*;
  import lx_fsc_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_cfg_if.dst cfg,
    lx_seq_if.fsc seq,

    input logic [1:0] role_i,

    input  logic               dvfs_req_i,
    input  logic [POINT_W-1:0] dvfs_point_i,
    output logic               dvfs_ack_o,
    output logic [        5:0] dvfs_status_o,
    output logic               pmic_req_o,
    output logic [        7:0] pmic_vsel_o,
    input  logic               pmic_ack_i,
    input  logic               pmic_nack_i,
    output logic               clkc_req_o,
    output logic [        7:0] clkc_sel_o,
    input  logic               clkc_ack_i,
    input  logic               clkc_nack_i,
    output logic               peer_req_o,
    output logic [POINT_W-1:0] peer_point_o,
    output logic               peer_tag_o,
    output logic [        1:0] peer_cmd_o,
    output logic               peer_park_o,
    output logic               peer_done_o,
    input  logic               peer_req_i,
    input  logic [POINT_W-1:0] peer_point_i,
    input  logic               peer_tag_i,
    input  logic [        1:0] peer_cmd_i,
    input  logic               peer_park_i,
    input  logic               peer_done_i,

    output logic    dram_reset_n_o,
    output lx_evt_t evt_o
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int TIMER_W = 20;
  localparam logic [PRE_CNT_W-1:0] PRE_LIMIT = PRE_CNT_W'(PRE_MR_MAX);
  localparam logic [SW_CNT_W-1:0] SW_LIMIT = SW_CNT_W'(SW_MR_MAX);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic               dvfs_req;
  logic [POINT_W-1:0] dvfs_point;
  logic               pmic_ack;
  logic               pmic_nack;
  logic               clkc_ack;
  logic               clkc_nack;

  lx_sync #(
      .WIDTH(1 + POINT_W)
  ) u_sync_dvfs (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({dvfs_req_i, dvfs_point_i}),
      .q    ({dvfs_req, dvfs_point})
  );

  lx_sync #(
      .WIDTH(2)
  ) u_sync_pmic (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({pmic_ack_i, pmic_nack_i}),
      .q    ({pmic_ack, pmic_nack})
  );

  lx_sync #(
      .WIDTH(2)
  ) u_sync_clkc (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({clkc_ack_i, clkc_nack_i}),
      .q    ({clkc_ack, clkc_nack})
  );

  // ---------------------------------------------------------------------------
  // Shared signals
  // ---------------------------------------------------------------------------
  logic                                                  drained;
  logic                                                  acked;
  logic                     [             PRE_CNT_W-1:0] pre_count;
  logic                     [              SW_CNT_W-1:0] sw_count;
  logic                                                  init_active;
  logic                                                  init_busy;
  logic                                                  init_done;
  logic                                                  init_start;
  logic                                                  init_finish;
  logic                     [               POINT_W-1:0] boot_point;
  logic                                                  init_load_req;
  logic                                                  init_pm_block;
  logic                                                  init_pm_wake;
  logic                                                  mr_waiting;
  logic                                                  mr_finish;
  lx_fsc_pkg::lx_fsc_kind_e                              init_kind;
  logic                     [lx_fsc_pkg::LIST_IDX_W-1:0] init_index;
  logic                                                  init_cmd_load;
  logic                                                  init_wr_sel;
  logic                                                  init_op_sel;
  lx_fsc_pkg::lx_fsc_kind_e                              chg_kind;
  logic                     [lx_fsc_pkg::LIST_IDX_W-1:0] chg_index;
  logic                                                  chg_cmd_load;
  logic                                                  chg_wr_sel;
  logic                                                  chg_op_sel;
  logic                                                  chg_idle;
  logic                                                  chg_busy;
  logic                                                  chg_load_req;
  logic                                                  chg_pm_block;
  logic                                                  chg_pm_wake;
  logic                     [               POINT_W-1:0] target;
  logic                     [               POINT_W-1:0] cur_point;
  logic                                                  fsp_op;
  logic                                                  fatal;
  lx_evt_t                                               chg_evt;
  lx_evt_t                                               evt;

  assign drained   = seq.sched_empty && !(|seq.port_busy) && !seq.phy_busy;

  // List counts above their maximum are taken as the maximum
  assign pre_count = (seq.tab.pre_count > PRE_LIMIT) ? PRE_LIMIT : seq.tab.pre_count;
  assign sw_count  = (seq.tab.sw_count > SW_LIMIT) ? SW_LIMIT : seq.tab.sw_count;

  // The sequencer reads neither timings nor delay codes from the table view
  logic unused_tab;
  assign unused_tab = ^{seq.tab.timing, seq.tab.dly};

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  logic                          dvfs_pending;
  logic            [POINT_W-1:0] dvfs_target;
  logic                          dvfs_take;
  logic                          dvfs_respond;
  lx_dvfs_result_e               dvfs_result;
  lx_cause_e                     dvfs_cause;
  logic                          dvfs_reject;
  lx_cause_e                     dvfs_reject_cause;

  lx_fsc_dvfs u_dvfs (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_i         (dvfs_req),
      .point_i       (dvfs_point),
      .ack_o         (dvfs_ack_o),
      .status_o      (dvfs_status_o),
      .follower_i    (role_i == ROLE_FOLLOWER),
      .fatal_i       (fatal),
      .init_done_i   (init_done),
      .pending_o     (dvfs_pending),
      .point_o       (dvfs_target),
      .take_i        (dvfs_take),
      .respond_i     (dvfs_respond),
      .result_i      (dvfs_result),
      .cause_i       (dvfs_cause),
      .reject_o      (dvfs_reject),
      .reject_cause_o(dvfs_reject_cause)
  );

  // ---------------------------------------------------------------------------
  // Initialization and firmware commands
  // ---------------------------------------------------------------------------
  lx_fsc_init #(
      .TIMER_W(TIMER_W)
  ) u_init (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_req_i    (seq.fw_init_req),
      .boot_point_i  (seq.fw_boot_point),
      .init_t1_i     (cfg.gcfg.init_t1),
      .init_t3_i     (cfg.gcfg.init_t3),
      .init_t5_i     (cfg.gcfg.init_t5),
      .mr_req_i      (seq.fw_mr_req),
      .mr_read_i     (seq.fw_mr_read),
      .change_idle_i (chg_idle),
      .fsp_op_i      (fsp_op),
      .pre_count_i   (pre_count),
      .sw_count_i    (sw_count),
      .acked_i       (acked),
      .load_done_i   (seq.load_done),
      .pwr_state_i   (seq.pwr_state),
      .mrr_valid_i   (seq.mrr_valid),
      .mrr_data_i    (seq.mrr_data),
      .active_o      (init_active),
      .kind_o        (init_kind),
      .index_o       (init_index),
      .cmd_load_o    (init_cmd_load),
      .wr_sel_o      (init_wr_sel),
      .op_sel_o      (init_op_sel),
      .load_req_o    (init_load_req),
      .pm_block_o    (init_pm_block),
      .pm_wake_o     (init_pm_wake),
      .init_busy_o   (init_busy),
      .init_done_o   (init_done),
      .boot_point_o  (boot_point),
      .init_start_o  (init_start),
      .init_finish_o (init_finish),
      .mr_busy_o     (seq.fw_mr_busy),
      .mr_waiting_o  (mr_waiting),
      .mrr_data_o    (seq.fw_mrr_data),
      .mr_finish_o   (mr_finish),
      .dram_reset_n_o(dram_reset_n_o)
  );

  // ---------------------------------------------------------------------------
  // Frequency change
  // ---------------------------------------------------------------------------
  logic                 hs_pmic;
  logic                 hs_run;
  logic                 hs_next;
  logic                 hs_undo;
  logic           [7:0] old_pmic;
  logic           [7:0] old_clk;
  logic                 hs_clk_allow;
  logic                 hs_ack;
  logic                 hs_nack;
  logic                 hs_expire;
  logic                 hs_late_ack;
  logic                 hs_late_none;

  lx_chg_step_t         chg_step;
  lx_peer_view_t        peer_view;
  lx_clock_wait_t       clock_wait;
  logic                 chg_clock_acked;

  lx_fsc_chg #(
      .TIMER_W(TIMER_W)
  ) u_chg (
      .clk             (clk),
      .rst_n           (rst_n),
      .role_i          (role_i),
      .to_drain_i      (cfg.gcfg.to_drain),
      .t_fc_i          (cfg.timing.t_fc),
      .init_idle_i     (!init_active),
      .init_done_i     (init_done),
      .init_start_i    (init_start),
      .init_finish_i   (init_finish),
      .boot_point_i    (boot_point),
      .mr_waiting_i    (mr_waiting),
      .request_i       (dvfs_pending),
      .request_point_i (dvfs_target),
      .take_o          (dvfs_take),
      .drained_i       (drained),
      .pwr_state_i     (seq.pwr_state),
      .catchup_done_i  (seq.ref_catchup_done),
      .load_ca_done_i  (seq.load_ca_done),
      .load_done_i     (seq.load_done),
      .tab_tck_i       (seq.tab.tck_ps),
      .tab_pmic_i      (seq.tab.pmic_code),
      .tab_clk_i       (seq.tab.clk_sel),
      .pre_count_i     (pre_count),
      .sw_count_i      (sw_count),
      .acked_i         (acked),
      .kind_o          (chg_kind),
      .index_o         (chg_index),
      .cmd_load_o      (chg_cmd_load),
      .wr_sel_o        (chg_wr_sel),
      .op_sel_o        (chg_op_sel),
      .hs_pmic_o       (hs_pmic),
      .hs_run_o        (hs_run),
      .hs_next_o       (hs_next),
      .hs_undo_o       (hs_undo),
      .old_pmic_o      (old_pmic),
      .old_clk_o       (old_clk),
      .hs_ack_i        (hs_ack),
      .hs_nack_i       (hs_nack),
      .hs_expire_i     (hs_expire),
      .hs_late_ack_i   (hs_late_ack),
      .hs_late_none_i  (hs_late_none),
      .peer_point_i    (peer_point_i),
      .peer_i          (peer_view),
      .wait_i          (clock_wait),
      .step_o          (chg_step),
      .clock_acked_o   (chg_clock_acked),
      .idle_o          (chg_idle),
      .adm_stop_o      (seq.adm_stop),
      .pm_block_o      (chg_pm_block),
      .pm_wake_o       (chg_pm_wake),
      .ref_catchup_o   (seq.ref_catchup),
      .load_req_o      (chg_load_req),
      .counters_clear_o(seq.counters_clear),
      .ref_restart_o   (seq.ref_restart),
      .chg_busy_o      (chg_busy),
      .target_o        (target),
      .cur_point_o     (cur_point),
      .fsp_op_o        (fsp_op),
      .fsp_wr_o        (seq.fsp_wr),
      .fatal_o         (fatal)
  );

  lx_fsc_peer #(
      .TIMER_W(TIMER_W)
  ) u_peer (
      .clk         (clk),
      .rst_n       (rst_n),
      .role_i      (role_i),
      .to_peer_i   (cfg.gcfg.to_peer),
      .init_done_i (init_done),
      .step_i      (chg_step),
      .target_i    (target),
      .fatal_i     (fatal),
      .view_o      (peer_view),
      .peer_req_o  (peer_req_o),
      .peer_point_o(peer_point_o),
      .peer_tag_o  (peer_tag_o),
      .peer_cmd_o  (peer_cmd_o),
      .peer_park_o (peer_park_o),
      .peer_done_o (peer_done_o),
      .peer_req_i  (peer_req_i),
      .peer_tag_i  (peer_tag_i),
      .peer_cmd_i  (peer_cmd_i),
      .peer_park_i (peer_park_i),
      .peer_done_i (peer_done_i)
  );

  lx_fsc_clock u_clock (
      .clk          (clk),
      .rst_n        (rst_n),
      .is_leader_i  (role_i == ROLE_LEADER),
      .step_i       (chg_step),
      .clock_acked_i(chg_clock_acked),
      .undo_i       (hs_undo),
      .tab_ckelck_i (seq.tab.t_ckelck),
      .tab_ckckeh_i (seq.tab.t_ckckeh),
      .wait_o       (clock_wait),
      .clk_allow_o  (hs_clk_allow)
  );

  lx_fsc_result u_result (
      .clk            (clk),
      .rst_n          (rst_n),
      .role_i         (role_i),
      .step_i         (chg_step),
      .done_missed_i  (peer_view.done_missed),
      .target_i       (target),
      .reject_i       (dvfs_reject),
      .reject_cause_i (dvfs_reject_cause),
      .request_point_i(dvfs_target),
      .respond_o      (dvfs_respond),
      .result_o       (dvfs_result),
      .cause_o        (dvfs_cause),
      .last_result_o  (seq.last_result),
      .last_cause_o   (seq.last_cause),
      .last_target_o  (seq.last_target),
      .evt_o          (chg_evt)
  );

  lx_fsc_pwr #(
      .TIMER_W(TIMER_W)
  ) u_pwr (
      .clk        (clk),
      .rst_n      (rst_n),
      .pmic_i     (hs_pmic),
      .run_i      (hs_run),
      .next_i     (hs_next),
      .undo_i     (hs_undo),
      .new_pmic_i (seq.tab.pmic_code),
      .new_clk_i  (seq.tab.clk_sel),
      .old_pmic_i (old_pmic),
      .old_clk_i  (old_clk),
      .clk_allow_i(hs_clk_allow),
      .timeout_i  (cfg.gcfg.to_handshake),
      .ack_o      (hs_ack),
      .nack_o     (hs_nack),
      .expire_o   (hs_expire),
      .late_ack_o (hs_late_ack),
      .late_none_o(hs_late_none),
      .pmic_req_o (pmic_req_o),
      .pmic_vsel_o(pmic_vsel_o),
      .pmic_ack_i (pmic_ack),
      .pmic_nack_i(pmic_nack),
      .clkc_req_o (clkc_req_o),
      .clkc_sel_o (clkc_sel_o),
      .clkc_ack_i (clkc_ack),
      .clkc_nack_i(clkc_nack)
  );

  // ---------------------------------------------------------------------------
  // Sequence commands
  // ---------------------------------------------------------------------------
  lx_fsc_cmd u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_i       (init_cmd_load || chg_cmd_load),
      .kind_i       (init_active ? init_kind : chg_kind),
      .index_i      (init_active ? init_index : chg_index),
      .wr_sel_i     (init_active ? init_wr_sel : chg_wr_sel),
      .op_sel_i     (init_active ? init_op_sel : chg_op_sel),
      .op_now_i     (fsp_op),
      .pre_list_i   (seq.tab.pre_mr),
      .sw_list_i    (seq.tab.sw_mr),
      .sp_addr_i    (cfg.gcfg.sp_addr),
      .sp_wr_bit_i  (cfg.gcfg.sp_wr_bit),
      .sp_op_bit_i  (cfg.gcfg.sp_op_bit),
      .fw_read_i    (seq.fw_mr_read),
      .fw_addr_i    (seq.fw_mr_addr),
      .fw_data_i    (seq.fw_mr_data),
      .drained_i    (drained),
      .cmd_req_o    (seq.cmd_req),
      .cmd_o        (seq.cmd),
      .cmd_mr_addr_o(seq.cmd_mr_addr),
      .cmd_mr_data_o(seq.cmd_mr_data),
      .cmd_switch_o (seq.cmd_switch),
      .cmd_ack_i    (seq.cmd_ack),
      .acked_o      (acked)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    evt             = chg_evt;
    evt.init_done   = init_finish;
    evt.mr_done     = mr_finish;
    evt.dvfs_reject = dvfs_reject;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_o <= '0;
    end else begin
      evt_o <= evt;
    end
  end

  assign seq.traffic_en = init_done;
  assign seq.ref_enable = init_done;
  assign seq.pm_block   = init_pm_block || chg_pm_block;
  assign seq.pm_wake    = init_pm_wake || chg_pm_wake;
  assign seq.load_req   = init_load_req || chg_load_req;
  assign seq.load_point = init_busy ? boot_point : target;
  assign seq.tab_point  = chg_busy ? target : (init_busy ? boot_point : cur_point);
  assign seq.init_busy  = init_busy;
  assign seq.init_done  = init_done;
  assign seq.chg_busy   = chg_busy;
  assign seq.chg_target = target;
  assign seq.cur_point  = cur_point;
  assign seq.fsp_op     = fsp_op;
  assign seq.fatal      = fatal;

endmodule
