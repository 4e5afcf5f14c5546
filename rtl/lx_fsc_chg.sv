// =============================================================================
// lx_fsc_chg.sv : frequency change and abort
// =============================================================================

module lx_fsc_chg
  import lx_pkg::*;
  import lx_fsc_pkg::*;
#(
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] role_i,

    // Configuration
    input logic [TIMER_W-1:0] to_drain_i,
    input logic [  TIM_W-1:0] t_fc_i,

    // Initialization, firmware commands and requests
    input  logic               init_idle_i,
    input  logic               init_done_i,
    input  logic               init_start_i,
    input  logic               init_finish_i,
    input  logic [POINT_W-1:0] boot_point_i,
    input  logic               mr_waiting_i,
    input  logic               request_i,
    input  logic [POINT_W-1:0] request_point_i,
    output logic               take_o,

    // Channel and tables
    input logic                    drained_i,
    input lx_pwr_e                 pwr_state_i,
    input logic                    catchup_done_i,
    input logic                    load_ca_done_i,
    input logic                    load_done_i,
    input logic    [ TCK_PS_W-1:0] tab_tck_i,
    input logic    [          7:0] tab_pmic_i,
    input logic    [          7:0] tab_clk_i,
    input logic    [PRE_CNT_W-1:0] pre_count_i,
    input logic    [ SW_CNT_W-1:0] sw_count_i,

    // Command port
    input  logic                          acked_i,
    output lx_fsc_kind_e                  kind_o,
    output logic         [LIST_IDX_W-1:0] index_o,
    output logic                          cmd_load_o,
    output logic                          wr_sel_o,
    output logic                          op_sel_o,

    // PMIC and clock handshakes
    output logic       hs_pmic_o,
    output logic       hs_run_o,
    output logic       hs_next_o,
    output logic       hs_undo_o,
    output logic [7:0] old_pmic_o,
    output logic [7:0] old_clk_o,
    input  logic       hs_ack_i,
    input  logic       hs_nack_i,
    input  logic       hs_expire_i,
    input  logic       hs_late_ack_i,
    input  logic       hs_late_none_i,

    // Peer port and clock waits
    input  logic           [POINT_W-1:0] peer_point_i,
    input  lx_peer_view_t                peer_i,
    input  lx_clock_wait_t               wait_i,
    output lx_chg_step_t                 step_o,
    output logic                         clock_acked_o,

    // Sequence control and status
    output logic               idle_o,
    output logic               adm_stop_o,
    output logic               pm_block_o,
    output logic               pm_wake_o,
    output logic               ref_catchup_o,
    output logic               load_req_o,
    output logic               counters_clear_o,
    output logic               ref_restart_o,
    output logic               chg_busy_o,
    output logic [POINT_W-1:0] target_o,
    output logic [POINT_W-1:0] cur_point_o,
    output logic               fsp_op_o,
    output logic               fsp_wr_o,
    output logic               fatal_o
);

  typedef enum logic [4:0] {
    S_IDLE,
    S_DRAIN,
    S_PREA,
    S_CATCHUP,
    S_DESC,
    S_PRE,
    S_SRE,
    S_PDE,
    S_PARK,
    S_HS,
    S_LOAD,
    S_PDX,
    S_SRX,
    S_SW,
    S_FINAL,
    S_TFC,
    S_DONE,
    S_ABT_LATE,
    S_ABT_UNDO,
    S_ABT_PDX,
    S_ABT_SRX,
    S_ABT_DESC,
    S_ABT_EXIT,
    S_ABT_PEER,
    S_FOLLOW_DONE,
    S_FATAL
  } chg_state_e;

  // The descriptor is written back only if pre-staging rewrote it
  function automatic chg_state_e exit_route(logic pd, logic sr, logic desc_written);
    if (pd) return S_ABT_PDX;
    if (sr) return S_ABT_SRX;
    if (desc_written) return S_ABT_DESC;
    return S_ABT_EXIT;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  chg_state_e                 state;
  chg_state_e                 state_d;
  logic                       settled;
  logic       [PRE_CNT_W-1:0] index;
  logic       [PRE_CNT_W-1:0] index_d;
  logic       [  TIMER_W-1:0] wait_timer;
  logic                       wait_armed;
  logic                       chg_busy;
  logic                       fatal;
  logic                       adm_stop;
  logic                       in_sr;
  logic                       in_pd;
  logic       [  POINT_W-1:0] target;
  logic       [  POINT_W-1:0] cur_point;
  logic       [  POINT_W-1:0] old_point;
  logic       [ TCK_PS_W-1:0] old_tck;
  logic       [          7:0] old_pmic;
  logic       [          7:0] old_clk;
  logic                       speed_up;
  logic                       fsp_op;
  logic                       fsp_wr;
  logic       [          1:0] hs_done;
  logic                       hs_step;
  logic                       load_req;
  logic                       codes_loading;
  logic                       counters_clear;
  logic                       ref_restart;

  // ---------------------------------------------------------------------------
  // Conditions
  // ---------------------------------------------------------------------------
  logic                       is_leader;
  logic                       is_follower;
  logic                       awake;
  logic                       wait_zero;
  logic                       wait_expired;
  logic                       same_point;
  logic       [PRE_CNT_W-1:0] index_next;
  logic                       pre_more;
  logic                       sw_more;
  logic                       undoing;
  logic                       undo_step;
  logic                       staged;
  logic                       clock_acked;

  assign is_leader = role_i == ROLE_LEADER;
  assign is_follower = role_i == ROLE_FOLLOWER;
  assign awake = settled && (pwr_state_i == PWR_ACTIVE);
  assign wait_zero = wait_timer == '0;
  assign wait_expired = wait_armed && wait_zero;
  assign same_point = target == old_point;
  assign index_next = index + 1'b1;
  assign pre_more = index_next < pre_count_i;
  assign sw_more = index_next < PRE_CNT_W'(sw_count_i);

  // Pre-staging moves the write select to the inactive set
  assign staged = fsp_wr != fsp_op;

  // A speed-up raises the voltage first, a slow-down changes the clock first.
  // Completed handshakes are undone last first.
  assign undoing = state == S_ABT_UNDO;
  assign undo_step = hs_done[1];
  assign hs_pmic_o = ((undoing ? undo_step : hs_step) == 1'b0) ? speed_up : !speed_up;
  assign hs_run_o = ((state == S_HS) && !same_point) || (undoing && (hs_done != '0));
  assign hs_undo_o = undoing;

  assign clock_acked = (hs_ack_i || hs_late_ack_i) && !hs_pmic_o &&
      ((state == S_HS) || (state == S_ABT_LATE) || undoing);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic                          start;
  logic                          load_start;
  logic                          load_finish;
  logic                          go;
  logic                          resume;
  logic                          abort;
  lx_cause_e                     abort_cause;
  logic                          send_abort;
  logic                          finish;
  lx_dvfs_result_e               finish_result;
  logic                          enter_fatal;
  logic                          wait_load;
  logic                          wait_arm;
  logic            [TIMER_W-1:0] wait_value;
  logic                          peer_load;
  logic                          park_seen;
  logic                          park_left;
  logic                          hs_mark;
  logic                          hs_next;
  logic                          hs_unmark;
  logic                          sr_entered;
  logic                          pd_entered;
  logic                          pd_left;
  logic                          sr_left;
  logic                          fsp_prestage;
  logic                          fsp_switch;
  logic                          fsp_restore;

  always_comb begin
    state_d       = state;
    index_d       = index;
    start         = 1'b0;
    load_start    = 1'b0;
    load_finish   = 1'b0;
    go            = 1'b0;
    resume        = 1'b0;
    abort         = 1'b0;
    abort_cause   = CAUSE_NONE;
    send_abort    = 1'b0;
    finish        = 1'b0;
    finish_result = DVFS_DONE;
    enter_fatal   = 1'b0;
    wait_load     = 1'b0;
    wait_arm      = 1'b0;
    wait_value    = '0;
    peer_load     = 1'b0;
    park_seen     = 1'b0;
    park_left     = 1'b0;
    hs_mark       = 1'b0;
    hs_next       = 1'b0;
    hs_unmark     = 1'b0;
    sr_entered    = 1'b0;
    pd_entered    = 1'b0;
    pd_left       = 1'b0;
    sr_left       = 1'b0;
    fsp_prestage  = 1'b0;
    fsp_switch    = 1'b0;
    fsp_restore   = 1'b0;

    case (state)
      S_IDLE: begin
        if (init_idle_i && init_done_i && !mr_waiting_i && (is_follower ? peer_i.follow_new : request_i)) begin
          state_d    = S_DRAIN;
          start      = 1'b1;
          wait_load  = 1'b1;
          wait_arm   = 1'b1;
          wait_value = to_drain_i;
        end
      end

      // -----------------------------------------------------------------------
      // Up to the park
      // -----------------------------------------------------------------------
      S_DRAIN: begin
        if (peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end else if (awake && drained_i) begin
          state_d = S_PREA;
        end else if (wait_expired) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_DRAIN_TIMEOUT;
        end
      end

      // A follower leaves on an abort only between commands, so none is cut
      // short, and only a pending SRE may be withdrawn
      S_PREA: begin
        if (acked_i) state_d = S_CATCHUP;
        if (acked_i && peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end
      end

      S_CATCHUP: begin
        if (peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end else if (catchup_done_i) begin
          state_d = S_DESC;
        end
      end

      S_DESC: begin
        if (acked_i) begin
          fsp_prestage = 1'b1;
          index_d      = '0;
          state_d      = (pre_count_i != '0) ? S_PRE : S_SRE;
        end
        if (acked_i && peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end
      end

      S_PRE: begin
        if (acked_i) begin
          index_d = pre_more ? index_next : '0;
          state_d = pre_more ? S_PRE : S_SRE;
        end
        if (acked_i && peer_i.follow_abort) begin
          index_d     = '0;
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end
      end

      S_SRE: begin
        if (acked_i) begin
          state_d    = S_PDE;
          sr_entered = 1'b1;
        end
        if (peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end
      end

      S_PDE: begin
        if (acked_i) begin
          state_d    = (is_leader || is_follower) ? S_PARK : S_HS;
          pd_entered = 1'b1;
        end
        if (acked_i && peer_i.follow_abort) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_ABORT;
        end
      end

      // A parked follower waits for the leader without a timeout of its own.
      // The leader's park wait counts from the cycle its PDE reaches the PHY.
      S_PARK: begin
        peer_load = wait_i.pde_at_phy;
        if (is_follower) begin
          if (peer_i.follow_fatal) begin
            state_d     = S_FATAL;
            enter_fatal = 1'b1;
          end else if (peer_i.follow_go) begin
            state_d    = S_LOAD;
            load_start = 1'b1;
          end else if (peer_i.follow_abort) begin
            state_d     = S_ABT_UNDO;
            abort       = 1'b1;
            abort_cause = CAUSE_PEER_ABORT;
            park_left   = peer_i.leader_low;
          end
        end else if (peer_i.leader_park) begin
          state_d   = S_HS;
          park_seen = 1'b1;
        end else if (peer_i.expired) begin
          state_d     = S_ABT_UNDO;
          abort       = 1'b1;
          abort_cause = CAUSE_PEER_TIMEOUT;
        end
      end

      // Go is the commit point. It waits for T_CKCKEH after the clock
      // acknowledge, and the last step keeps its request marked as started.
      S_HS: begin
        if (same_point || (hs_done == 2'b11) || (hs_ack_i && hs_step)) begin
          hs_mark = hs_ack_i;
          if (wait_i.ready) begin
            state_d    = S_LOAD;
            go         = 1'b1;
            load_start = 1'b1;
            peer_load  = 1'b1;
          end
        end else if (hs_ack_i) begin
          hs_mark = 1'b1;
          hs_next = 1'b1;
        end else if (hs_nack_i || hs_expire_i) begin
          state_d = hs_nack_i ? S_ABT_UNDO : S_ABT_LATE;
          abort   = 1'b1;
          if (hs_pmic_o) abort_cause = hs_nack_i ? CAUSE_PMIC_NACK : CAUSE_PMIC_TIMEOUT;
          else abort_cause = hs_nack_i ? CAUSE_CLK_NACK : CAUSE_CLK_TIMEOUT;
        end
      end

      // -----------------------------------------------------------------------
      // After go
      // -----------------------------------------------------------------------
      // Only the CA codes are awaited here. Resume waits for the rest.
      S_LOAD: begin
        if (load_ca_done_i) begin
          state_d     = S_PDX;
          load_finish = 1'b1;
        end
      end

      S_PDX: begin
        if (acked_i) begin
          state_d = S_SRX;
          pd_left = 1'b1;
        end
      end

      S_SRX: begin
        if (acked_i) begin
          index_d = '0;
          state_d = (sw_count_i != '0) ? S_SW : S_FINAL;
          sr_left = 1'b1;
        end
      end

      S_SW: begin
        if (acked_i) begin
          index_d = sw_more ? index_next : '0;
          state_d = sw_more ? S_SW : S_FINAL;
        end
      end

      // tFC is in CK and is rounded up to whole cycles
      S_FINAL: begin
        if (acked_i) begin
          state_d    = S_TFC;
          fsp_switch = 1'b1;
          wait_load  = 1'b1;
          wait_value = TIMER_W'(whole_cycles(t_fc_i));
        end
      end

      S_TFC: begin
        if (wait_zero && !codes_loading) begin
          resume = 1'b1;
          if (is_leader) begin
            state_d = S_DONE;
          end else begin
            state_d = is_follower ? S_FOLLOW_DONE : S_IDLE;
            finish  = 1'b1;
          end
        end
      end

      // A missing done still completes the change, which committed at go
      S_DONE: begin
        if (peer_i.done_missed || peer_i.done_ok) begin
          state_d = S_IDLE;
          finish  = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Abort
      // -----------------------------------------------------------------------
      S_ABT_LATE: begin
        if (hs_late_ack_i || hs_late_none_i) begin
          state_d = S_ABT_UNDO;
          hs_mark = hs_late_ack_i;
        end
      end

      S_ABT_UNDO: begin
        if (hs_done == '0) begin
          if (wait_i.stable) begin
            state_d    = exit_route(in_pd, in_sr, staged);
            send_abort = is_leader;
          end
        end else if (hs_ack_i) begin
          hs_unmark = 1'b1;
        end else if (hs_nack_i || hs_expire_i) begin
          state_d     = S_FATAL;
          enter_fatal = 1'b1;
        end
      end

      S_ABT_PDX: begin
        if (acked_i) begin
          state_d = exit_route(1'b0, in_sr, staged);
          pd_left = 1'b1;
        end
      end

      S_ABT_SRX: begin
        if (acked_i) begin
          state_d = exit_route(1'b0, 1'b0, staged);
          sr_left = 1'b1;
        end
      end

      S_ABT_DESC: begin
        if (acked_i) begin
          fsp_restore   = 1'b1;
          resume        = 1'b1;
          finish_result = DVFS_ABORTED;
          peer_load     = 1'b1;
          if (is_leader) begin
            state_d = S_ABT_PEER;
          end else begin
            state_d = is_follower ? S_FOLLOW_DONE : S_IDLE;
            finish  = 1'b1;
          end
        end
      end

      S_ABT_EXIT: begin
        resume        = 1'b1;
        finish_result = DVFS_ABORTED;
        peer_load     = 1'b1;
        if (is_leader) begin
          state_d = S_ABT_PEER;
        end else begin
          state_d = is_follower ? S_FOLLOW_DONE : S_IDLE;
          finish  = 1'b1;
        end
      end

      S_ABT_PEER: begin
        finish_result = DVFS_ABORTED;
        if (peer_i.leader_done || peer_i.expired) begin
          state_d = S_IDLE;
          finish  = 1'b1;
        end
      end

      S_FOLLOW_DONE: begin
        if (peer_i.leader_gone) state_d = S_IDLE;
      end

      S_FATAL: state_d = S_FATAL;

      default: state_d = S_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= S_IDLE;
      settled        <= 1'b0;
      index          <= '0;
      wait_timer     <= '0;
      wait_armed     <= 1'b0;
      chg_busy       <= 1'b0;
      fatal          <= 1'b0;
      adm_stop       <= 1'b0;
      in_sr          <= 1'b0;
      in_pd          <= 1'b0;
      target         <= '0;
      cur_point      <= '0;
      old_point      <= '0;
      old_tck        <= '0;
      old_pmic       <= '0;
      old_clk        <= '0;
      speed_up       <= 1'b0;
      fsp_op         <= 1'b0;
      fsp_wr         <= 1'b0;
      hs_done        <= '0;
      hs_step        <= 1'b0;
      load_req       <= 1'b0;
      codes_loading  <= 1'b0;
      counters_clear <= 1'b0;
      ref_restart    <= 1'b0;
    end else begin
      state          <= state_d;
      settled        <= state_d == state;
      index          <= index_d;
      load_req       <= load_start;
      ref_restart    <= load_finish;

      // Counters restart one cycle after the load request, as soon as the new
      // set is active, so that the bank hold-off runs during the code writes
      counters_clear <= load_req;
      if (load_start) codes_loading <= 1'b1;
      else if (load_done_i) codes_loading <= 1'b0;

      // Timers
      if (wait_load) begin
        wait_timer <= wait_value;
        wait_armed <= wait_arm && (wait_value != '0);
      end else if (!wait_zero) begin
        wait_timer <= wait_timer - 1'b1;
      end

      // Initialization sets the boot point and set point 0
      if (init_start_i) begin
        fsp_op <= 1'b0;
        fsp_wr <= 1'b0;
      end
      if (init_finish_i) cur_point <= boot_point_i;

      // Change start, with the point it leaves
      if (start) begin
        chg_busy  <= 1'b1;
        adm_stop  <= 1'b1;
        target    <= is_follower ? peer_point_i : request_point_i;
        old_point <= cur_point;
        old_tck   <= tab_tck_i;
        old_pmic  <= tab_pmic_i;
        old_clk   <= tab_clk_i;
        hs_done   <= '0;
        hs_step   <= 1'b0;
      end

      // The target table is write-protected from the cycle after start
      if (state == S_DRAIN) speed_up <= tab_tck_i < old_tck;

      // Power state of the sequence
      if (sr_entered) in_sr <= 1'b1;
      if (sr_left) in_sr <= 1'b0;
      if (pd_entered) in_pd <= 1'b1;
      if (pd_left) in_pd <= 1'b0;

      // Handshake progress
      if (hs_next) hs_step <= 1'b1;
      if (hs_mark) hs_done[hs_step] <= 1'b1;
      if (hs_unmark) hs_done[undo_step] <= 1'b0;

      // Set point
      if (fsp_prestage) fsp_wr <= !fsp_op;
      if (fsp_switch) begin
        fsp_op <= !fsp_op;
        fsp_wr <= !fsp_op;
      end
      if (fsp_restore) fsp_wr <= fsp_op;

      if (load_finish) cur_point <= target;
      if (resume) adm_stop <= 1'b0;
      if (finish) chg_busy <= 1'b0;

      // Fatal keeps the channel parked and admission stopped until reset
      if (enter_fatal) begin
        fatal    <= 1'b1;
        chg_busy <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  // Pre-stage and switch-list writes select the new set for writing only. The
  // operating select moves with the final descriptor write.
  always_comb begin
    kind_o = KIND_NONE;
    if (state_d == S_PREA) kind_o = KIND_PREA;
    if (state_d == S_SRE) kind_o = KIND_SRE;
    if (state_d == S_PDE) kind_o = KIND_PDE;
    if (state_d == S_PDX || state_d == S_ABT_PDX) kind_o = KIND_PDX;
    if (state_d == S_SRX || state_d == S_ABT_SRX) kind_o = KIND_SRX;
    if (state_d == S_DESC || state_d == S_FINAL || state_d == S_ABT_DESC) kind_o = KIND_DESC;
    if (state_d == S_PRE) kind_o = KIND_PRE_LIST;
    if (state_d == S_SW) kind_o = KIND_SW_LIST;
  end

  assign wr_sel_o = (state_d == S_DESC || state_d == S_PRE || state_d == S_SW ||
                     state_d == S_FINAL) ? !fsp_op : fsp_op;
  assign op_sel_o = (state_d == S_FINAL) ? !fsp_op : fsp_op;

  assign index_o = index_d[LIST_IDX_W-1:0];
  assign cmd_load_o = (state_d != state) || ((state != S_IDLE) && acked_i);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign take_o = start && !is_follower;

  assign hs_next_o = hs_next || hs_unmark || (state_d != state);
  assign old_pmic_o = old_pmic;
  assign old_clk_o = old_clk;

  // The acknowledge goes out on its own, because the clock waits answer it in
  // the same cycle, and inside the step struct it would close a loop through
  // the struct in simulation
  assign clock_acked_o = clock_acked;

  // Steps. Park rises the cycle after the PDE reaches the PHY or later.
  always_comb begin
    step_o               = '0;
    step_o.start         = start;
    step_o.peer_load     = peer_load;
    step_o.go            = go;
    step_o.send_abort    = send_abort;
    step_o.abort_begin   = abort;
    step_o.abort_cause   = abort_cause;
    step_o.finish        = finish;
    step_o.finish_result = finish_result;
    step_o.enter_fatal   = enter_fatal;
    step_o.done_wait     = state == S_DONE;
    step_o.parked        = (state == S_PARK) && (state_d == S_PARK) && wait_i.pde_past_phy;
    step_o.follow_done   = state_d == S_FOLLOW_DONE;
    step_o.pd_entered    = pd_entered;
    step_o.park_seen     = park_seen;
    step_o.park_left     = park_left;
  end

  assign idle_o           = state == S_IDLE;
  assign adm_stop_o       = adm_stop;
  assign pm_block_o       = chg_busy || fatal;
  assign pm_wake_o        = state == S_DRAIN;
  assign ref_catchup_o    = state == S_CATCHUP;
  assign load_req_o       = load_req;
  assign counters_clear_o = counters_clear;
  assign ref_restart_o    = ref_restart;
  assign chg_busy_o       = chg_busy;
  assign target_o         = target;
  assign cur_point_o      = cur_point;
  assign fsp_op_o         = fsp_op;
  assign fsp_wr_o         = fsp_wr;
  assign fatal_o          = fatal;

endmodule
