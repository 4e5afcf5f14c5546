// =============================================================================
// lx_bank_flat.sv : lx_bank with flat ports for layout
// =============================================================================

module lx_bank_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer
    input  logic               cmd_req,
    input  lx_cmd_e            cmd,
    input  logic    [MR_W-1:0] cmd_mr_addr,
    input  logic    [MR_W-1:0] cmd_mr_data,
    input  logic               cmd_switch,
    output logic               cmd_ack,
    input  logic               counters_clear,
    output lx_pwr_e            pwr_state,
    input  logic               ref_enable,
    input  logic               trn_stop,
    input  logic               trn_hold,
    output logic               trn_quiet,

    // Scheduler candidates
    input  logic     [NUM_BANKS-1:0]                cand_valid,
    input  lx_cand_t [NUM_BANKS-1:0]                best,
    input  logic     [NUM_BANKS-1:0]                row_hit_pending,
    input  logic     [NUM_BANKS-1:0]                cand_bank_pending,
    output logic     [NUM_BANKS-1:0]                open_valid,
    output logic     [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,
    output logic                                    issue_valid,
    output logic     [   QIDX_W-1:0]                issue_qidx,

    // Refresh
    input  logic                 ref_req,
    input  logic                 ref_all,
    input  logic [   BANK_W-1:0] ref_bank,
    input  logic                 ref_urgent,
    output logic                 ref_ack,
    input  logic                 pd_req,
    input  logic                 sr_req,
    input  logic                 wake_req,
    output logic [NUM_BANKS-1:0] bank_open,
    output logic [NUM_BANKS-1:0] bank_pending,

    // Command slots
    output lx_cmd_t [NUM_PHASES-1:0] slot
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_cand_if cand ();
  lx_ref_if refr ();
  lx_cmd_if cmd_slots ();

  assign cfg.timing           = timing;
  assign cfg.gcfg             = gcfg;

  assign seq.cmd_req          = cmd_req;
  assign seq.cmd              = cmd;
  assign seq.cmd_mr_addr      = cmd_mr_addr;
  assign seq.cmd_mr_data      = cmd_mr_data;
  assign seq.cmd_switch       = cmd_switch;
  assign cmd_ack              = seq.cmd_ack;
  assign seq.counters_clear   = counters_clear;
  assign pwr_state            = seq.pwr_state;
  assign seq.ref_enable       = ref_enable;
  assign seq.trn_stop         = trn_stop;
  assign seq.trn_hold         = trn_hold;
  assign trn_quiet            = seq.trn_quiet;

  assign cand.cand_valid      = cand_valid;
  assign cand.best            = best;
  assign cand.row_hit_pending = row_hit_pending;
  assign cand.bank_pending    = cand_bank_pending;
  assign open_valid           = cand.open_valid;
  assign open_row             = cand.open_row;
  assign issue_valid          = cand.issue_valid;
  assign issue_qidx           = cand.issue_qidx;

  assign refr.ref_req         = ref_req;
  assign refr.ref_all         = ref_all;
  assign refr.ref_bank        = ref_bank;
  assign refr.ref_urgent      = ref_urgent;
  assign ref_ack              = refr.ref_ack;
  assign refr.pd_req          = pd_req;
  assign refr.sr_req          = sr_req;
  assign refr.wake_req        = wake_req;
  assign bank_open            = refr.bank_open;
  assign bank_pending         = refr.bank_pending;

  assign slot                 = cmd_slots.slot;

  lx_bank u_bank (
      .clk     (clk),
      .rst_in_n(rst_n),
      .cfg     (cfg),
      .seq     (seq),
      .cand    (cand),
      .refr    (refr),
      .cmd     (cmd_slots)
  );

endmodule
