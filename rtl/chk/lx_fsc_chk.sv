// =============================================================================
// lx_fsc_chk.sv : sequencer handshake and ordering assertions
// =============================================================================

module lx_fsc_chk
  import lx_pkg::*;
#(
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic unit_rst_n,

    input logic [1:0] role_i,

    // Request, PMIC and clock controller, answers after synchronization
    input logic       dvfs_req,
    input logic       dvfs_ack_o,
    input logic [5:0] dvfs_status_o,
    input logic       pmic_req_o,
    input logic [7:0] pmic_vsel_o,
    input logic       pmic_ack,
    input logic       pmic_nack,
    input logic       pmic_expired,
    input logic       clkc_req_o,
    input logic [7:0] clkc_sel_o,
    input logic       clkc_ack_i,
    input logic       clkc_ack,
    input logic       clkc_nack,
    input logic       clkc_expired,

    // Peer port
    input logic       peer_req_o,
    input logic       peer_tag_o,
    input logic [1:0] peer_cmd_o,
    input logic       peer_park_o,
    input logic       peer_done_o,
    input logic       peer_req_i,
    input logic       peer_tag_i,
    input logic [1:0] peer_cmd_i,
    input logic       peer_park_i,
    input logic       peer_done_i,

    // Sequence port
    input logic                    sched_empty,
    input logic    [NUM_PORTS-1:0] port_busy,
    input logic                    phy_busy,
    input logic                    adm_stop,
    input logic                    load_ca_done,
    input logic                    load_done,
    input logic                    cmd_req,
    input lx_cmd_e                 cmd,
    input logic    [     MR_W-1:0] cmd_mr_addr,
    input logic    [     MR_W-1:0] cmd_mr_data,
    input logic                    cmd_switch,
    input logic                    cmd_ack,
    input logic                    load_req,
    input logic                    init_busy,
    input logic                    init_done,
    input logic                    chg_busy,
    input logic                    fatal,
    input logic                    dram_reset_n_o,
    input logic                    evt_chg_done,
    input logic                    evt_chg_abort,
    input logic                    evt_done_late,

    // Set-point descriptor
    input logic [MR_W-1:0] sp_addr,
    input logic [     2:0] sp_wr_bit,
    input logic [     2:0] sp_op_bit,
    input logic            fsp_op,

    // Change state
    input logic [1:0] hs_done,
    input logic       same_point,
    input logic       in_sr,
    input logic       drain_step,
    input logic       hs_undo,

    // Table view and peer timeout
    input logic [  TIM_W-1:0] tab_ckelck,
    input logic [  TIM_W-1:0] tab_ckckeh,
    input logic [TIMER_W-1:0] to_peer,

    // Active timing set
    input logic [TIM_W-1:0] t_rfc_ab,
    input logic [TIM_W-1:0] t_mrw,
    input logic [TIM_W-1:0] t_fc
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  logic is_leader;
  logic is_follower;
  logic drained;

  assign is_leader   = role_i == ROLE_LEADER;
  assign is_follower = role_i == ROLE_FOLLOWER;
  assign drained     = sched_empty && !(|port_busy) && !phy_busy;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  a_reset_outputs :
  assert property (@(posedge clk) !unit_rst_n |=>
      !dvfs_ack_o && !pmic_req_o && !clkc_req_o && !peer_req_o && (peer_cmd_o == PEER_NONE)
      && !peer_park_o && !peer_done_o && !dram_reset_n_o && !cmd_req)
  else $error("handshake output high or DRAM reset released in or just after reset");

  a_dram_reset_holds :
  assert property (@(posedge clk) disable iff (!rst_n) dram_reset_n_o |=> dram_reset_n_o)
  else $error("DRAM reset asserted again without a controller reset");

  // ---------------------------------------------------------------------------
  // DVFS request
  // ---------------------------------------------------------------------------
  a_dvfs_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dvfs_ack_o) |-> dvfs_req)
  else $error("DVFS acknowledge without a request");

  a_dvfs_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dvfs_ack_o && dvfs_req |=> dvfs_ack_o)
  else $error("DVFS acknowledge dropped while the request is high");

  a_dvfs_ack_release :
  assert property (@(posedge clk) disable iff (!rst_n) dvfs_ack_o && !dvfs_req |=> !dvfs_ack_o)
  else $error("DVFS acknowledge held after the request fell");

  a_dvfs_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      dvfs_ack_o |-> (dvfs_status_o[1:0] != DVFS_NONE) && ($stable(
      dvfs_status_o
  ) || $rose(
      dvfs_ack_o
  )))
  else $error("DVFS status empty or changing while acknowledged");

  // ---------------------------------------------------------------------------
  // PMIC and clock controller
  // ---------------------------------------------------------------------------
  a_pmic_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pmic_req_o
  ) |-> !pmic_ack && !pmic_nack)
  else $error("PMIC request raised before the last answer was released");

  a_pmic_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pmic_req_o && !pmic_ack && !pmic_nack && !pmic_expired |=> pmic_req_o)
  else $error("PMIC request withdrawn before an answer or timeout");

  a_pmic_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      pmic_req_o && (pmic_ack || pmic_nack) |=> !pmic_req_o)
  else $error("PMIC request held after its answer");

  a_pmic_data :
  assert property (@(posedge clk) disable iff (!rst_n) pmic_req_o ##1 pmic_req_o |-> $stable(
      pmic_vsel_o
  ))
  else $error("PMIC voltage code changed while requested");

  a_clkc_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      clkc_req_o
  ) |-> !clkc_ack && !clkc_nack)
  else $error("clock request raised before the last answer was released");

  a_clkc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      clkc_req_o && !clkc_ack && !clkc_nack && !clkc_expired |=> clkc_req_o)
  else $error("clock request withdrawn before an answer or timeout");

  a_clkc_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      clkc_req_o && (clkc_ack || clkc_nack) |=> !clkc_req_o)
  else $error("clock request held after its answer");

  a_clkc_data :
  assert property (@(posedge clk) disable iff (!rst_n) clkc_req_o ##1 clkc_req_o |-> $stable(
      clkc_sel_o
  ))
  else $error("clock select changed while requested");

  a_one_device :
  assert property (@(posedge clk) disable iff (!rst_n) !(pmic_req_o && clkc_req_o))
  else $error("PMIC and clock controller requested together");

  a_follower_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) is_follower |-> !pmic_req_o && !clkc_req_o)
  else $error("follower talks to the PMIC or clock controller");

  // ---------------------------------------------------------------------------
  // Sequence commands
  // ---------------------------------------------------------------------------
  a_sre_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_req && (cmd == CMD_SRE) |-> adm_stop && drained)
  else $error("self-refresh entry requested before the channel drained");

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_req && !cmd_ack && (cmd != CMD_SRE) |=>
      cmd_req && $stable(
      cmd
  ) && $stable(
      cmd_mr_addr
  ) && $stable(
      cmd_mr_data
  ) && $stable(
      cmd_switch
  ))
  else $error("sequence command changed before its acknowledge");

  a_switch_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_req && cmd_ack |-> cmd_switch ==
      ((cmd == CMD_MRW) && (cmd_mr_addr == sp_addr) && (cmd_mr_data[sp_op_bit] != fsp_op)))
  else $error("switch flag does not match a change of the operating select");

  // A change writes the descriptor with the write select on the active set
  // only to undo its own pre-stage write
  logic desc_write;
  logic staged;

  assign desc_write = cmd_req && (cmd == CMD_MRW) && (cmd_mr_addr == sp_addr);

  always_ff @(posedge clk) begin
    if (!rst_n || !chg_busy) staged <= 1'b0;
    else if (desc_write && cmd_ack && (cmd_mr_data[sp_wr_bit] != fsp_op)) staged <= 1'b1;
  end

  a_desc_after_prestage :
  assert property (@(posedge clk) disable iff (!rst_n)
      chg_busy && !init_busy && desc_write && (cmd_mr_data[sp_wr_bit] == fsp_op) |-> staged)
  else $error("descriptor rewritten in a change before pre-staging began");

  a_load_after_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_req && !init_busy |-> adm_stop &&
      (is_follower ? (peer_req_i && (peer_cmd_i == PEER_GO) && (peer_tag_i == peer_tag_o)) :
                     (same_point || (hs_done == 2'b11))))
  else $error("table loaded before every handshake succeeded");

  // A change issues no command until the CA codes are written, and resumes
  // admission only once every delay code is written
  logic ca_open;
  logic codes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ca_open    <= 1'b0;
      codes_open <= 1'b0;
    end else begin
      if (load_req && !init_busy) ca_open <= 1'b1;
      else if (load_ca_done) ca_open <= 1'b0;
      if (load_req && !init_busy) codes_open <= 1'b1;
      else if (load_done) codes_open <= 1'b0;
    end
  end

  a_cmd_after_ca :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_req && cmd_ack |-> !ca_open)
  else $error("sequence command issued before the CA codes were written");

  a_resume_after_codes :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(adm_stop) |-> !codes_open)
  else $error("admission resumed before every delay code was written");

  // Initialization presents no command, PDX included, before the boot set is
  // loaded, because the bank unit times each gap from the set active at the time
  logic boot_asked;
  logic boot_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n || !init_busy) begin
      boot_asked  <= 1'b0;
      boot_loaded <= 1'b0;
    end else begin
      if (load_req) boot_asked <= 1'b1;
      if (load_done && boot_asked) boot_loaded <= 1'b1;
    end
  end

  a_init_cmd_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy && cmd_req |-> boot_loaded)
  else $error("%s presented in initialization before the boot set was loaded", cmd.name());

  // ---------------------------------------------------------------------------
  // Progress of a change
  // ---------------------------------------------------------------------------
  // Between the drain and SRE, and from SRX to resume, a change waits only on
  // its own commands and on refresh. The bound allows 64 REFAB, 32 MRW and
  // tFC, plus 1024 cycles for the other command gaps, in controller cycles of
  // four CK. A refresh stream that holds off a sequence command breaks it.
  localparam int STEP_W = 20;
  localparam int STEP_REFRESHES = 64;
  localparam int STEP_WRITES = 32;
  localparam int STEP_GAPS = 1024;

  logic              step_wait;
  logic [STEP_W-1:0] step_count;
  logic [STEP_W-1:0] step_limit;

  assign step_wait = chg_busy && adm_stop && !drain_step && !in_sr;
  assign step_limit = STEP_W'(STEP_REFRESHES) * ((STEP_W'(t_rfc_ab) + STEP_W'(3)) >> 2)
      + STEP_W'(STEP_WRITES) * ((STEP_W'(t_mrw) + STEP_W'(3)) >> 2)
      + ((STEP_W'(t_fc) + STEP_W'(3)) >> 2) + STEP_W'(STEP_GAPS);

  always_ff @(posedge clk) begin
    if (!rst_n || !step_wait) step_count <= '0;
    else if (step_count != '1) step_count <= step_count + 1'b1;
  end

  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) step_count <= step_limit)
  else $error("change held %0d cycles between drain and SRE or before resume", step_count);

  // ---------------------------------------------------------------------------
  // Peer port
  // ---------------------------------------------------------------------------
  a_leader_tag_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) is_leader && $rose(
      peer_req_o
  ) |-> peer_tag_o != $past(
      peer_tag_o
  ))
  else $error("leader started a change without a new tag");

  // A follower reset after its park drops park before go, and the leader
  // still sends go, so the park only has to have been seen in this change
  a_leader_go_on_park :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_leader && (peer_cmd_o == PEER_GO) && $changed(
      peer_cmd_o
  ) |-> park_seen)
  else $error("go sent without a park of the current tag in this change");

  a_follower_tag :
  assert property (@(posedge clk) disable iff (!rst_n) is_follower && $rose(
      chg_busy
  ) |-> peer_tag_o == $past(
      peer_tag_i
  ))
  else $error("follower does not echo the tag of the change it started");

  a_follower_park_state :
  assert property (@(posedge clk) disable iff (!rst_n) peer_park_o |-> in_sr && is_follower)
  else $error("park reported outside self-refresh");

  // ---------------------------------------------------------------------------
  // Clock waits
  // ---------------------------------------------------------------------------
  // A sequence command reaches the PHY two cycles after its acknowledge, in a
  // slot the bank unit picks, so every PDE is taken as issued in slot 3
  localparam int WAIT_W = TIM_W + 2;
  localparam logic [WAIT_W-1:0] CMD_TO_PHY = WAIT_W'(2'd2);

  logic                      busy_q;
  logic                      chg_start;
  logic         [ TIM_W-1:0] tab_ckelck_q;
  logic         [ TIM_W-1:0] tab_ckckeh_q;
  logic         [ TIM_W-1:0] old_ckelck;
  logic         [ TIM_W-1:0] old_ckckeh;
  logic                      pde_ack;
  logic                      pdx_ack;
  logic                      pde_issued;
  logic         [WAIT_W-1:0] pde_age;
  logic                      park_now;
  logic                      park_first;
  logic                      park_seen;
  logic         [WAIT_W-1:0] park_age;
  logic                      clkc_req_q;
  logic                      clkc_rise;
  logic                      clkc_ack_i_q;
  logic                      clkc_ack_first;
  logic         [ TIM_W-1:0] ckelck;
  logic         [WAIT_W-1:0] ckelck_cycles;
  logic         [WAIT_W-1:0] ckckeh_cycles;
  logic                      parked;
  logic                      peer_req_q;
  logic                      park_fall;
  logic         [WAIT_W-1:0] fall_cycles;
  logic         [WAIT_W-1:0] settle_left;
  lx_peer_cmd_e              peer_cmd_q;
  logic                      go_rise;
  logic                      abort_rise;

  assign chg_start = chg_busy && !busy_q;
  assign pde_ack = cmd_req && cmd_ack && (cmd == CMD_PDE) && chg_busy;
  assign pdx_ack = cmd_req && cmd_ack && (cmd == CMD_PDX) && chg_busy;
  assign park_now = is_leader && chg_busy && peer_req_o && peer_park_i && (peer_tag_i == peer_tag_o);
  assign park_first = park_now && !park_seen;
  assign clkc_rise = clkc_req_o && !clkc_req_q;
  assign clkc_ack_first = clkc_ack_i && !clkc_ack_i_q && chg_busy && !is_follower;
  assign go_rise = (peer_cmd_o == PEER_GO) && (peer_cmd_q != PEER_GO);
  assign abort_rise = (peer_cmd_o == PEER_ABORT) && (peer_cmd_q != PEER_ABORT);
  assign park_fall = is_follower && parked && !peer_req_i && peer_req_q;

  // T_CKELCK of the clock before the request, from slot 3, in whole cycles
  assign ckelck = hs_undo ? tab_ckelck : old_ckelck;
  assign ckelck_cycles = (WAIT_W'(ckelck) + WAIT_W'(3'd6)) >> 2;

  // T_CKCKEH of the clock after the acknowledge, and of a follower's own point
  assign ckckeh_cycles = (WAIT_W'(hs_undo ? old_ckckeh : tab_ckckeh) + WAIT_W'(2'd3)) >> 2;
  assign fall_cycles = (WAIT_W'(old_ckckeh) + WAIT_W'(2'd3)) >> 2;

  always_ff @(posedge clk) begin
    busy_q       <= chg_busy;
    tab_ckelck_q <= tab_ckelck;
    tab_ckckeh_q <= tab_ckckeh;
    clkc_req_q   <= clkc_req_o;
    clkc_ack_i_q <= clkc_ack_i;
    peer_req_q   <= peer_req_i;
    peer_cmd_q   <= lx_peer_cmd_e'(peer_cmd_o);
  end

  // The view shows the old point up to the cycle of the start
  always_ff @(posedge clk) begin
    if (chg_start) begin
      old_ckelck <= tab_ckelck_q;
      old_ckckeh <= tab_ckckeh_q;
    end
  end

  // Cycles since the own PDE and since the first park of the change
  always_ff @(posedge clk) begin
    if (!rst_n || chg_start) begin
      pde_issued <= 1'b0;
      pde_age    <= '0;
      park_seen  <= 1'b0;
      park_age   <= '0;
    end else begin
      if (pde_ack) begin
        pde_issued <= 1'b1;
        pde_age    <= WAIT_W'(1'b1);
      end else if (!pde_age[WAIT_W-1]) begin
        pde_age <= pde_age + 1'b1;
      end
      if (park_first) begin
        park_seen <= 1'b1;
        park_age  <= WAIT_W'(1'b1);
      end else if (!park_age[WAIT_W-1]) begin
        park_age <= park_age + 1'b1;
      end
    end
  end

  // A follower is parked from its PDE until a command of its tag, a fall of
  // peer_req or its PDX
  always_ff @(posedge clk) begin
    if (!rst_n || chg_start) begin
      parked <= 1'b0;
    end else if (is_follower && pde_ack) begin
      parked <= 1'b1;
    end else if (pdx_ack || !peer_req_i ||
                 ((peer_cmd_i != PEER_NONE) && (peer_tag_i == peer_tag_o))) begin
      parked <= 1'b0;
    end
  end

  // Cycles left before PDX, go, abort or a clock request are allowed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_left <= '0;
    end else if (clkc_ack_first) begin
      settle_left <= (ckckeh_cycles != '0) ? ckckeh_cycles - 1'b1 : '0;
    end else if (park_fall) begin
      settle_left <= (fall_cycles != '0) ? fall_cycles - 1'b1 : '0;
    end else if (settle_left != '0) begin
      settle_left <= settle_left - 1'b1;
    end
  end

  a_clk_after_ckelck :
  assert property (@(posedge clk) disable iff (!rst_n)
      clkc_rise && !init_busy |-> pde_issued && (pde_age >= ckelck_cycles + CMD_TO_PHY) &&
      (!is_leader || (park_seen && (park_age + 1'b1 >= ckelck_cycles))))
  else $error("clock request %0d cycles after the PDE, %0d after the park", pde_age, park_age);

  a_clk_after_ckckeh :
  assert property (@(posedge clk) disable iff (!rst_n) clkc_rise |-> settle_left == '0)
  else $error("clock request %0d cycles before T_CKCKEH had passed", settle_left);

  a_peer_after_ckckeh :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_leader && (go_rise || abort_rise) |-> settle_left == '0)
  else $error("go or abort sent %0d cycles before T_CKCKEH had passed", settle_left);

  a_pdx_after_ckckeh :
  assert property (@(posedge clk) disable iff (!rst_n) pdx_ack |-> settle_left <= CMD_TO_PHY)
  else $error("PDX reaches the PHY %0d cycles before T_CKCKEH had passed", settle_left - 2);

  // ---------------------------------------------------------------------------
  // Done wait
  // ---------------------------------------------------------------------------
  logic [TIMER_W-1:0] to_peer_q;
  logic [TIMER_W-1:0] go_to_peer;
  logic               go_waiting;
  logic [TIMER_W-1:0] go_age;
  logic [TIMER_W-1:0] go_age_now;
  logic               done_now;
  logic               done_in_time;
  logic               done_in_time_now;

  assign go_age_now = go_rise ? '0 : go_age;
  assign done_now = peer_done_i && (peer_tag_i == peer_tag_o);
  assign done_in_time_now = (done_in_time && !go_rise) ||
      (done_now && ((go_to_peer == '0) || (go_age_now <= go_to_peer)));

  always_ff @(posedge clk) begin
    to_peer_q <= to_peer;
    if (!rst_n) begin
      go_waiting   <= 1'b0;
      go_to_peer   <= '0;
      go_age       <= '0;
      done_in_time <= 1'b0;
    end else begin
      if (go_rise) begin
        go_waiting <= 1'b1;
        go_to_peer <= to_peer_q;
      end else if (!chg_busy) begin
        go_waiting <= 1'b0;
      end
      if (go_age_now != '1) go_age <= go_age_now + 1'b1;
      done_in_time <= done_in_time_now;
    end
  end

  // TO_PEER is taken as it stood when go was decided. A done counts from the
  // cycle of go up to TO_PEER cycles after it.
  a_done_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_leader && go_waiting && chg_busy && !adm_stop && (go_to_peer != '0) &&
      (go_age_now >= go_to_peer) |=> !chg_busy)
  else $error("leader still waits for done %0d cycles after go", go_age);

  a_done_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_leader && evt_chg_done |-> evt_done_late == !$past(
      done_in_time_now
  ))
  else $error("DONE_LATE %0d does not match the done seen since go", evt_done_late);

  // ---------------------------------------------------------------------------
  // Follower start, park and done
  // ---------------------------------------------------------------------------
  logic low_seen;
  logic committed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_seen  <= 1'b0;
      committed <= 1'b0;
    end else begin
      low_seen <= (low_seen && !chg_start) || (init_done && !peer_req_i);
      if (chg_start) committed <= 1'b0;
      else if (load_req && !init_busy) committed <= 1'b1;
    end
  end

  a_follower_start :
  assert property (@(posedge clk) disable iff (!rst_n) is_follower && chg_start |-> $past(
      low_seen && init_done && !fatal && peer_req_i && (peer_cmd_i == PEER_NONE)
  ))
  else $error("follower started without a low sample of peer_req since its last start");

  a_follower_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_follower && chg_start |-> !peer_park_o && !peer_done_o)
  else $error("park or done still high in the cycle after a start");

  a_follower_park_after_pde :
  assert property (@(posedge clk) disable iff (!rst_n) is_follower && $rose(
      peer_park_o
  ) |-> pde_issued && (pde_age > CMD_TO_PHY))
  else $error("park raised %0d cycles after the PDE acknowledge", pde_age);

  a_follower_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n) peer_done_o |-> $past(
      peer_req_i && (peer_tag_i == peer_tag_o)
  ))
  else $error("done high without peer_req of the follower's tag");

  a_follower_commits :
  assert property (@(posedge clk) disable iff (!rst_n) is_follower && committed |-> !evt_chg_abort)
  else $error("follower aborted after go");

  // ---------------------------------------------------------------------------
  // Fatal
  // ---------------------------------------------------------------------------
  a_fatal_holds :
  assert property (@(posedge clk) disable iff (!rst_n) fatal |=> fatal)
  else $error("fatal cleared without reset");

  a_fatal_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fatal |-> adm_stop && in_sr && !cmd_req && !pmic_req_o && !clkc_req_o)
  else $error("channel left self-refresh or resumed after a fatal error");

  a_fatal_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fatal && is_leader |-> peer_req_o && (peer_cmd_o == PEER_FATAL))
  else $error("leader fatal not held on the peer port");

endmodule

bind lx_fsc lx_fsc_chk #(
    .TIMER_W(TIMER_W)
) u_lx_fsc_chk (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .role_i        (role_i),
    .dvfs_req      (dvfs_req),
    .dvfs_ack_o    (dvfs_ack_o),
    .dvfs_status_o (dvfs_status_o),
    .pmic_req_o    (pmic_req_o),
    .pmic_vsel_o   (pmic_vsel_o),
    .pmic_ack      (pmic_ack),
    .pmic_nack     (pmic_nack),
    .pmic_expired  (u_pwr.u_pmic.expired),
    .clkc_req_o    (clkc_req_o),
    .clkc_sel_o    (clkc_sel_o),
    .clkc_ack_i    (clkc_ack_i),
    .clkc_ack      (clkc_ack),
    .clkc_nack     (clkc_nack),
    .clkc_expired  (u_pwr.u_clkc.expired),
    .peer_req_o    (peer_req_o),
    .peer_tag_o    (peer_tag_o),
    .peer_cmd_o    (peer_cmd_o),
    .peer_park_o   (peer_park_o),
    .peer_done_o   (peer_done_o),
    .peer_req_i    (peer_req_i),
    .peer_tag_i    (peer_tag_i),
    .peer_cmd_i    (peer_cmd_i),
    .peer_park_i   (peer_park_i),
    .peer_done_i   (peer_done_i),
    .sched_empty   (seq.sched_empty),
    .port_busy     (seq.port_busy),
    .phy_busy      (seq.phy_busy),
    .adm_stop      (seq.adm_stop),
    .load_ca_done  (seq.load_ca_done),
    .load_done     (seq.load_done),
    .cmd_req       (seq.cmd_req),
    .cmd           (seq.cmd),
    .cmd_mr_addr   (seq.cmd_mr_addr),
    .cmd_mr_data   (seq.cmd_mr_data),
    .cmd_switch    (seq.cmd_switch),
    .cmd_ack       (seq.cmd_ack),
    .load_req      (seq.load_req),
    .init_busy     (seq.init_busy),
    .init_done     (seq.init_done),
    .chg_busy      (seq.chg_busy),
    .fatal         (seq.fatal),
    .dram_reset_n_o(dram_reset_n_o),
    .evt_chg_done  (evt_o.chg_done),
    .evt_chg_abort (evt_o.chg_abort),
    .evt_done_late (evt_o.done_late),
    .sp_addr       (cfg.gcfg.sp_addr),
    .sp_wr_bit     (cfg.gcfg.sp_wr_bit),
    .sp_op_bit     (cfg.gcfg.sp_op_bit),
    .fsp_op        (fsp_op),
    .hs_done       (u_chg.hs_done),
    .same_point    (u_chg.same_point),
    .in_sr         (u_chg.in_sr),
    .drain_step    (chg_pm_wake),
    .hs_undo       (u_chg.undoing),
    .tab_ckelck    (seq.tab.t_ckelck),
    .tab_ckckeh    (seq.tab.t_ckckeh),
    .to_peer       (cfg.gcfg.to_peer),
    .t_rfc_ab      (cfg.timing.t_rfc_ab),
    .t_mrw         (cfg.timing.t_mrw),
    .t_fc          (cfg.timing.t_fc)
);
