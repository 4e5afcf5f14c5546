// =============================================================================
// lx_fsc_pkg.sv : sequencer command kinds
// =============================================================================

package lx_fsc_pkg;
  import lx_pkg::*;

  localparam int LIST_IDX_W = $clog2(PRE_MR_MAX);
  localparam int SW_IDX_W = $clog2(SW_MR_MAX);
  localparam int WAIT_W = TIM_W + 2;

  // MR writes name the source of their address and value
  typedef enum logic [3:0] {
    KIND_NONE,
    KIND_PREA,
    KIND_SRE,
    KIND_PDE,
    KIND_PDX,
    KIND_SRX,
    KIND_DESC,
    KIND_PRE_LIST,
    KIND_SW_LIST,
    KIND_FIRMWARE
  } lx_fsc_kind_e;

  // Peer port conditions of the change in progress
  typedef struct packed {
    logic follow_new;
    logic follow_go;
    logic follow_fatal;
    logic follow_abort;
    logic leader_park;
    logic leader_done;
    logic leader_gone;
    logic leader_low;
    logic done_ok;
    logic done_missed;
    logic expired;
  } lx_peer_view_t;

  // Clock wait status
  typedef struct packed {
    logic pde_at_phy;
    logic pde_past_phy;
    logic stable;
    logic ready;
  } lx_clock_wait_t;

  // Steps of the change sequence
  typedef struct packed {
    logic            start;
    logic            peer_load;
    logic            go;
    logic            send_abort;
    logic            abort_begin;
    lx_cause_e       abort_cause;
    logic            finish;
    lx_dvfs_result_e finish_result;
    logic            enter_fatal;
    logic            done_wait;
    logic            parked;
    logic            follow_done;
    logic            pd_entered;
    logic            park_seen;
    logic            park_left;
  } lx_chg_step_t;

  // CK to controller cycles, rounded up
  function automatic logic [WAIT_W-1:0] whole_cycles(logic [TIM_W-1:0] ck);
    return (WAIT_W'(ck) + WAIT_W'(2'd3)) >> 2;
  endfunction

endpackage
