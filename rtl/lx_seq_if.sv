// =============================================================================
// lx_seq_if.sv : sequencer control, drain status and firmware commands
// =============================================================================

interface lx_seq_if;
  import lx_pkg::*;

  // Admission
  logic                            traffic_en;
  logic                            adm_stop;

  // Drain and wake status
  logic            [NUM_PORTS-1:0] port_busy;
  logic            [NUM_PORTS-1:0] port_req;
  logic                            sched_empty;
  logic                            phy_busy;

  // Sequence commands to the slot arbiter
  logic                            cmd_req;
  lx_cmd_e                         cmd;
  logic            [     MR_W-1:0] cmd_mr_addr;
  logic            [     MR_W-1:0] cmd_mr_data;
  // Set with the MRW that changes the operating select, which holds every
  // command for tFC
  logic                            cmd_switch;
  logic                            cmd_ack;
  logic                            counters_clear;
  lx_pwr_e                         pwr_state;

  // Mode-register read data
  logic                            mrr_valid;
  logic            [     MR_W-1:0] mrr_data;

  // Refresh control
  logic                            ref_enable;
  logic                            ref_restart;
  logic                            ref_catchup;
  logic                            ref_catchup_done;
  logic                            pm_block;
  logic                            pm_wake;

  // Table load: load_req is a one-cycle pulse with load_point valid in that
  // cycle. load_ca_done pulses once the timing set is active and the CA codes
  // are written, and load_done once all eight delay codes are written.
  logic                            load_req;
  logic            [  POINT_W-1:0] load_point;
  logic                            load_ca_done;
  logic                            load_done;

  // Shadow table of tab_point, read by the sequencer
  logic            [  POINT_W-1:0] tab_point;
  lx_point_t                       tab;

  // Firmware requests from the registers: fw_init_req and fw_mr_req are
  // one-cycle pulses, and the fields stay stable while fw_mr_busy is high
  logic                            fw_init_req;
  logic            [  POINT_W-1:0] fw_boot_point;
  logic                            fw_mr_req;
  logic                            fw_mr_read;
  logic            [     MR_W-1:0] fw_mr_addr;
  logic            [     MR_W-1:0] fw_mr_data;

  // Sequencer state for the registers
  logic                            init_busy;
  logic                            init_done;
  logic                            fw_mr_busy;
  logic            [     MR_W-1:0] fw_mrr_data;
  logic                            chg_busy;
  logic            [  POINT_W-1:0] chg_target;
  logic            [  POINT_W-1:0] cur_point;
  logic                            fsp_op;
  logic                            fsp_wr;
  logic                            fatal;
  lx_dvfs_result_e                 last_result;
  lx_cause_e                       last_cause;
  logic            [  POINT_W-1:0] last_target;

  // Training window. trn_stop keeps the bank unit from issuing queued work,
  // trn_hold keeps it from issuing anything, and trn_quiet says that every
  // timing rule allowed any command at the first CK of the last cycle.
  logic                            trn_stop;
  logic                            trn_hold;
  logic                            trn_quiet;
  logic                            trn_grant;

  // Refresh in a window: ref_payoff pays the debt down to the grant level,
  // ref_hold raises no refresh, and ref_revoke says the debt is at or above
  // the revoke level
  logic                            ref_hold;
  logic                            ref_payoff;
  logic                            ref_paid;
  logic                            ref_revoke;

  // Delay codes after a window: the CA pair, then the other six, each a
  // one-cycle pulse. dly_hold keeps firmware accesses waiting.
  logic                            dly_reload_ca;
  logic                            dly_reload_rest;
  logic                            dly_hold;
  logic                            dly_busy;

  modport fsc(
      output traffic_en,
      output adm_stop,
      input port_busy,
      input port_req,
      input sched_empty,
      input phy_busy,
      output cmd_req,
      output cmd,
      output cmd_mr_addr,
      output cmd_mr_data,
      output cmd_switch,
      input cmd_ack,
      output counters_clear,
      input pwr_state,
      input mrr_valid,
      input mrr_data,
      output ref_enable,
      output ref_restart,
      output ref_catchup,
      input ref_catchup_done,
      output pm_block,
      output pm_wake,
      output load_req,
      output load_point,
      input load_ca_done,
      input load_done,
      output tab_point,
      input tab,
      input fw_init_req,
      input fw_boot_point,
      input fw_mr_req,
      input fw_mr_read,
      input fw_mr_addr,
      input fw_mr_data,
      output init_busy,
      output init_done,
      output fw_mr_busy,
      output fw_mrr_data,
      output chg_busy,
      output chg_target,
      output cur_point,
      output fsp_op,
      output fsp_wr,
      output fatal,
      output last_result,
      output last_cause,
      output last_target,
      output trn_stop,
      output trn_hold,
      input trn_quiet,
      output trn_grant,
      output ref_hold,
      output ref_payoff,
      input ref_paid,
      input ref_revoke,
      output dly_reload_ca,
      output dly_reload_rest,
      output dly_hold,
      input dly_busy
  );

  modport port(input traffic_en, input adm_stop);

  modport sched(output sched_empty, input adm_stop);

  modport bank(
      input cmd_req,
      input cmd,
      input cmd_mr_addr,
      input cmd_mr_data,
      input cmd_switch,
      output cmd_ack,
      input counters_clear,
      output pwr_state,
      input ref_enable,
      input trn_stop,
      input trn_hold,
      output trn_quiet
  );

  modport phyif(output phy_busy, output mrr_valid, output mrr_data);

  modport refresh(
      input port_busy,
      input port_req,
      input sched_empty,
      input phy_busy,
      input pwr_state,
      input ref_enable,
      input ref_restart,
      input ref_catchup,
      output ref_catchup_done,
      input pm_block,
      input pm_wake,
      input cmd_req,
      input ref_hold,
      input ref_payoff,
      output ref_paid,
      output ref_revoke
  );

  modport optab(
      input load_req,
      input load_point,
      output load_ca_done,
      output load_done,
      input tab_point,
      output tab,
      output fw_init_req,
      output fw_boot_point,
      output fw_mr_req,
      output fw_mr_read,
      output fw_mr_addr,
      output fw_mr_data,
      input init_busy,
      input init_done,
      input fw_mr_busy,
      input fw_mrr_data,
      input chg_busy,
      input chg_target,
      input cur_point,
      input fsp_op,
      input fsp_wr,
      input fatal,
      input last_result,
      input last_cause,
      input last_target,
      input pwr_state,
      input trn_grant,
      input dly_reload_ca,
      input dly_reload_rest,
      input dly_hold,
      output dly_busy
  );
endinterface
