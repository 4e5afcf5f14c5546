// =============================================================================
// lx_fsc_clock.sv : CKE-to-clock and clock-to-CKE waits
// =============================================================================

module lx_fsc_clock
  import lx_pkg::*;
  import lx_fsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic is_leader_i,

    // Sequence
    input lx_chg_step_t             step_i,
    input logic                     clock_acked_i,
    input logic                     undo_i,
    input logic         [TIM_W-1:0] tab_ckelck_i,
    input logic         [TIM_W-1:0] tab_ckckeh_i,

    // Wait status
    output lx_clock_wait_t wait_o,
    output logic           clk_allow_o
);

  localparam logic [WAIT_W-1:0] CMD_TO_PHY = WAIT_W'(2'd2);
  localparam logic [WAIT_W-1:0] SETTLE_LAG = WAIT_W'(3'd4);
  localparam logic [WAIT_W-1:0] PARK_TO_PDE = WAIT_W'(2'd2);

  // The bank unit may place a PDE in any slot, so slot 3 is taken
  function automatic logic [WAIT_W-1:0] after_slot3(logic [TIM_W-1:0] ck);
    return (WAIT_W'(ck) + WAIT_W'(3'd6)) >> 2;
  endfunction

  // The synchronizer, the timer load and the output register already cover
  // SETTLE_LAG cycles of T_CKCKEH
  function automatic logic [WAIT_W-1:0] settle_cycles(logic [TIM_W-1:0] ck);
    return (whole_cycles(ck) > SETTLE_LAG) ? whole_cycles(ck) - SETTLE_LAG : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [ TIM_W-1:0] old_ckelck;
  logic [ TIM_W-1:0] old_ckckeh;
  logic [WAIT_W-1:0] pde_count;
  logic [WAIT_W-1:0] park_count;
  logic [WAIT_W-1:0] settle_timer;

  logic [ TIM_W-1:0] ckelck;
  logic [ TIM_W-1:0] ckckeh;
  logic              own_pde_met;
  logic              peer_pde_met;
  logic              clock_stable;

  // Each unit takes only some of the steps
  logic              unused_steps;
  assign unused_steps = ^step_i;

  // T_CKELCK is that of the clock before the request and T_CKCKEH that of the
  // clock after the acknowledge. A request rises the cycle after its start,
  // and the follower's PDE is taken as slot 3 of the cycle before its park.
  assign ckelck       = undo_i ? tab_ckelck_i : old_ckelck;
  assign ckckeh       = undo_i ? old_ckckeh : tab_ckckeh_i;
  assign own_pde_met  = pde_count >= after_slot3(ckelck) + CMD_TO_PHY - 1'b1;
  assign peer_pde_met = !is_leader_i || (park_count + PARK_TO_PDE >= after_slot3(ckelck));
  assign clock_stable = settle_timer == '0;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The two counts stop once their top bit is set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_ckelck   <= '0;
      old_ckckeh   <= '0;
      pde_count    <= '0;
      park_count   <= '0;
      settle_timer <= '0;
    end else begin
      if (step_i.start) begin
        old_ckelck <= tab_ckelck_i;
        old_ckckeh <= tab_ckckeh_i;
      end
      if (step_i.pd_entered) pde_count <= WAIT_W'(1);
      else if (!pde_count[WAIT_W-1]) pde_count <= pde_count + 1'b1;
      if (step_i.park_seen) park_count <= WAIT_W'(1);
      else if (!park_count[WAIT_W-1]) park_count <= park_count + 1'b1;
      if (clock_acked_i) settle_timer <= settle_cycles(ckckeh);
      else if (step_i.park_left) settle_timer <= settle_cycles(old_ckckeh);
      else if (!clock_stable) settle_timer <= settle_timer - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign wait_o.pde_at_phy = pde_count == CMD_TO_PHY - 1'b1;
  assign wait_o.pde_past_phy = pde_count >= CMD_TO_PHY;
  assign wait_o.stable = clock_stable;

  // A go decided in the cycle of the synchronized acknowledge leaves three
  // cycles after the raw one, which covers T_CKCKEH up to 12 CK
  assign wait_o.ready = clock_stable && !(clock_acked_i && (whole_cycles(ckckeh) >= SETTLE_LAG));
  assign clk_allow_o = own_pde_met && peer_pde_met && clock_stable;

endmodule
