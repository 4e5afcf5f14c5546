// =============================================================================
// lx_fsc_flat.sv : lx_fsc with flat ports for layout
// =============================================================================

module lx_fsc_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer interface
    output logic                            traffic_en,
    output logic                            adm_stop,
    input  logic            [NUM_PORTS-1:0] port_busy,
    input  logic            [NUM_PORTS-1:0] port_req,
    input  logic                            sched_empty,
    input  logic                            phy_busy,
    output logic                            cmd_req,
    output lx_cmd_e                         cmd,
    output logic            [     MR_W-1:0] cmd_mr_addr,
    output logic            [     MR_W-1:0] cmd_mr_data,
    output logic                            cmd_switch,
    input  logic                            cmd_ack,
    output logic                            counters_clear,
    input  lx_pwr_e                         pwr_state,
    input  logic                            mrr_valid,
    input  logic            [     MR_W-1:0] mrr_data,
    output logic                            ref_enable,
    output logic                            ref_restart,
    output logic                            ref_catchup,
    input  logic                            ref_catchup_done,
    output logic                            pm_block,
    output logic                            pm_wake,
    output logic                            load_req,
    output logic            [  POINT_W-1:0] load_point,
    input  logic                            load_done,
    output logic            [  POINT_W-1:0] tab_point,
    input  lx_point_t                       tab,
    input  logic                            fw_init_req,
    input  logic            [  POINT_W-1:0] fw_boot_point,
    input  logic                            fw_mr_req,
    input  logic                            fw_mr_read,
    input  logic            [     MR_W-1:0] fw_mr_addr,
    input  logic            [     MR_W-1:0] fw_mr_data,
    output logic                            init_busy,
    output logic                            init_done,
    output logic                            fw_mr_busy,
    output logic            [     MR_W-1:0] fw_mrr_data,
    output logic                            chg_busy,
    output logic            [  POINT_W-1:0] chg_target,
    output logic            [  POINT_W-1:0] cur_point,
    output logic                            fsp_op,
    output logic                            fsp_wr,
    output logic                            fatal,
    output lx_dvfs_result_e                 last_result,
    output lx_cause_e                       last_cause,
    output logic            [  POINT_W-1:0] last_target,
    input  logic                            load_ca_done,
    output logic                            trn_stop,
    output logic                            trn_hold,
    input  logic                            trn_quiet,
    output logic                            trn_grant,
    output logic                            ref_hold,
    output logic                            ref_payoff,
    input  logic                            ref_paid,
    input  logic                            ref_revoke,
    output logic                            dly_reload_ca,
    output logic                            dly_reload_rest,
    output logic                            dly_hold,
    input  logic                            dly_busy,

    input logic [1:0] role_i,

    // Frequency change request
    input  logic               dvfs_req_i,
    input  logic [POINT_W-1:0] dvfs_point_i,
    output logic               dvfs_ack_o,
    output logic [        5:0] dvfs_status_o,

    // PMIC
    output logic       pmic_req_o,
    output logic [7:0] pmic_vsel_o,
    input  logic       pmic_ack_i,
    input  logic       pmic_nack_i,

    // Clock controller
    output logic       clkc_req_o,
    output logic [7:0] clkc_sel_o,
    input  logic       clkc_ack_i,
    input  logic       clkc_nack_i,

    // Peer instance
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

    // Training engine
    input  logic            trn_req_i,
    output logic            trn_grant_o,
    output logic            trn_revoke_o,
    output logic            trn_change_o,
    output logic [MR_W-1:0] trn_desc_value_o,

    output logic    dram_reset_n_o,
    output lx_evt_t evt_o
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();

  assign cfg.timing           = timing;
  assign cfg.gcfg             = gcfg;

  assign traffic_en           = seq.traffic_en;
  assign adm_stop             = seq.adm_stop;
  assign seq.port_busy        = port_busy;
  assign seq.port_req         = port_req;
  assign seq.sched_empty      = sched_empty;
  assign seq.phy_busy         = phy_busy;
  assign cmd_req              = seq.cmd_req;
  assign cmd                  = seq.cmd;
  assign cmd_mr_addr          = seq.cmd_mr_addr;
  assign cmd_mr_data          = seq.cmd_mr_data;
  assign cmd_switch           = seq.cmd_switch;
  assign seq.cmd_ack          = cmd_ack;
  assign counters_clear       = seq.counters_clear;
  assign seq.pwr_state        = pwr_state;
  assign seq.mrr_valid        = mrr_valid;
  assign seq.mrr_data         = mrr_data;
  assign ref_enable           = seq.ref_enable;
  assign ref_restart          = seq.ref_restart;
  assign ref_catchup          = seq.ref_catchup;
  assign seq.ref_catchup_done = ref_catchup_done;
  assign pm_block             = seq.pm_block;
  assign pm_wake              = seq.pm_wake;
  assign load_req             = seq.load_req;
  assign load_point           = seq.load_point;
  assign seq.load_done        = load_done;
  assign tab_point            = seq.tab_point;
  assign seq.tab              = tab;
  assign seq.fw_init_req      = fw_init_req;
  assign seq.fw_boot_point    = fw_boot_point;
  assign seq.fw_mr_req        = fw_mr_req;
  assign seq.fw_mr_read       = fw_mr_read;
  assign seq.fw_mr_addr       = fw_mr_addr;
  assign seq.fw_mr_data       = fw_mr_data;
  assign init_busy            = seq.init_busy;
  assign init_done            = seq.init_done;
  assign fw_mr_busy           = seq.fw_mr_busy;
  assign fw_mrr_data          = seq.fw_mrr_data;
  assign chg_busy             = seq.chg_busy;
  assign chg_target           = seq.chg_target;
  assign cur_point            = seq.cur_point;
  assign fsp_op               = seq.fsp_op;
  assign fsp_wr               = seq.fsp_wr;
  assign fatal                = seq.fatal;
  assign last_result          = seq.last_result;
  assign last_cause           = seq.last_cause;
  assign last_target          = seq.last_target;
  assign seq.load_ca_done     = load_ca_done;
  assign trn_stop             = seq.trn_stop;
  assign trn_hold             = seq.trn_hold;
  assign seq.trn_quiet        = trn_quiet;
  assign trn_grant            = seq.trn_grant;
  assign ref_hold             = seq.ref_hold;
  assign ref_payoff           = seq.ref_payoff;
  assign seq.ref_paid         = ref_paid;
  assign seq.ref_revoke       = ref_revoke;
  assign dly_reload_ca        = seq.dly_reload_ca;
  assign dly_reload_rest      = seq.dly_reload_rest;
  assign dly_hold             = seq.dly_hold;
  assign seq.dly_busy         = dly_busy;

  lx_fsc u_fsc (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .role_i          (role_i),
      .dvfs_req_i      (dvfs_req_i),
      .dvfs_point_i    (dvfs_point_i),
      .dvfs_ack_o      (dvfs_ack_o),
      .dvfs_status_o   (dvfs_status_o),
      .pmic_req_o      (pmic_req_o),
      .pmic_vsel_o     (pmic_vsel_o),
      .pmic_ack_i      (pmic_ack_i),
      .pmic_nack_i     (pmic_nack_i),
      .clkc_req_o      (clkc_req_o),
      .clkc_sel_o      (clkc_sel_o),
      .clkc_ack_i      (clkc_ack_i),
      .clkc_nack_i     (clkc_nack_i),
      .peer_req_o      (peer_req_o),
      .peer_point_o    (peer_point_o),
      .peer_tag_o      (peer_tag_o),
      .peer_cmd_o      (peer_cmd_o),
      .peer_park_o     (peer_park_o),
      .peer_done_o     (peer_done_o),
      .peer_req_i      (peer_req_i),
      .peer_point_i    (peer_point_i),
      .peer_tag_i      (peer_tag_i),
      .peer_cmd_i      (peer_cmd_i),
      .peer_park_i     (peer_park_i),
      .peer_done_i     (peer_done_i),
      .trn_req_i       (trn_req_i),
      .trn_grant_o     (trn_grant_o),
      .trn_revoke_o    (trn_revoke_o),
      .trn_change_o    (trn_change_o),
      .trn_desc_value_o(trn_desc_value_o),
      .dram_reset_n_o  (dram_reset_n_o),
      .evt_o           (evt_o)
  );

endmodule
