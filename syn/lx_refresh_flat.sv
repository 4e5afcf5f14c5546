// =============================================================================
// lx_refresh_flat.sv : lx_refresh with flat ports for layout
// =============================================================================

module lx_refresh_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer
    input  logic    [NUM_PORTS-1:0] port_busy,
    input  logic    [NUM_PORTS-1:0] port_req,
    input  logic                    sched_empty,
    input  logic                    phy_busy,
    input  lx_pwr_e                 pwr_state,
    input  logic                    ref_enable,
    input  logic                    ref_restart,
    input  logic                    ref_catchup,
    output logic                    ref_catchup_done,
    input  logic                    pm_block,
    input  logic                    pm_wake,
    input  logic                    cmd_req,
    input  logic                    ref_hold,
    input  logic                    ref_payoff,
    output logic                    ref_paid,
    output logic                    ref_revoke,

    // Bank machines
    output logic                 ref_req,
    output logic                 ref_all,
    output logic [   BANK_W-1:0] ref_bank,
    output logic                 ref_urgent,
    input  logic                 ref_ack,
    output logic                 pd_req,
    output logic                 sr_req,
    output logic                 wake_req,
    input  logic [NUM_BANKS-1:0] bank_open,
    input  logic [NUM_BANKS-1:0] bank_pending,

    output logic refresh_issued_o
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_ref_if refr ();

  assign cfg.timing        = timing;
  assign cfg.gcfg          = gcfg;
  assign seq.port_busy     = port_busy;
  assign seq.port_req      = port_req;
  assign seq.sched_empty   = sched_empty;
  assign seq.phy_busy      = phy_busy;
  assign seq.pwr_state     = pwr_state;
  assign seq.ref_enable    = ref_enable;
  assign seq.ref_restart   = ref_restart;
  assign seq.ref_catchup   = ref_catchup;
  assign ref_catchup_done  = seq.ref_catchup_done;
  assign seq.pm_block      = pm_block;
  assign seq.pm_wake       = pm_wake;
  assign seq.cmd_req       = cmd_req;
  assign seq.ref_hold      = ref_hold;
  assign seq.ref_payoff    = ref_payoff;
  assign ref_paid          = seq.ref_paid;
  assign ref_revoke        = seq.ref_revoke;
  assign ref_req           = refr.ref_req;
  assign ref_all           = refr.ref_all;
  assign ref_bank          = refr.ref_bank;
  assign ref_urgent        = refr.ref_urgent;
  assign refr.ref_ack      = ref_ack;
  assign pd_req            = refr.pd_req;
  assign sr_req            = refr.sr_req;
  assign wake_req          = refr.wake_req;
  assign refr.bank_open    = bank_open;
  assign refr.bank_pending = bank_pending;

  lx_refresh u_refresh (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .refr            (refr),
      .refresh_issued_o(refresh_issued_o)
  );

endmodule
