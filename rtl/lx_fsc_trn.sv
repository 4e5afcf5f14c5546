// =============================================================================
// lx_fsc_trn.sv : training window grant, revoke and release
// =============================================================================

module lx_fsc_trn
  import lx_pkg::*;
  import lx_fsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic        win_en_i,
    input logic        post_en_i,
    input logic [15:0] longest_i,
    input logic [15:0] release_i,

    // Engine
    input  logic trn_req_i,
    output logic grant_o,
    output logic revoke_o,

    // Sequencer state
    input  logic init_done_i,
    input  logic fatal_i,
    input  logic init_idle_i,
    input  logic change_idle_i,
    input  logic change_wait_i,
    input  logic mr_wait_i,
    input  logic tfc_end_i,
    output logic post_free_o,
    output logic change_free_o,
    output logic mr_free_o,

    // Channel
    input logic    phy_busy_i,
    input lx_pwr_e pwr_state_i,
    input logic    quiet_i,
    input logic    paid_i,
    input logic    ref_revoke_i,
    input logic    dly_busy_i,
    input logic    load_ca_done_i,
    input logic    load_done_i,

    // Command port
    input  logic         acked_i,
    output lx_fsc_kind_e kind_o,
    output logic         cmd_load_o,
    output logic         cmd_owner_o,

    // Window control
    output logic stop_o,
    output logic hold_o,
    output logic ref_hold_o,
    output logic ref_payoff_o,
    output logic pm_block_o,
    output logic pm_wake_o,
    output logic reload_ca_o,
    output logic reload_rest_o,
    output logic dly_hold_o,
    output logic timeout_o
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_DRAIN,
    W_PREA,
    W_PAY,
    W_QUIET,
    W_GRANT,
    W_CA,
    W_DESC,
    W_REST,
    W_SETTLE
  } win_state_e;

  localparam int SETTLE_W = 2;
  localparam int AFTER_W = 4;
  localparam int WIN_W = 16;

  // Cycles of the pipeline from the bank unit's choice to the PHY pins
  localparam logic [SETTLE_W-1:0] DRAIN_SETTLE = SETTLE_W'(3);
  localparam logic [SETTLE_W-1:0] QUIET_SETTLE = SETTLE_W'(2);

  // A sequence command loaded in cycle x reaches the pins in x + 4 at the
  // earliest, and a queued command let go in cycle y in y + 3. The MRW must
  // reach them in g + 6 or later, and RD, WR and MRR in g + 12 or later.
  localparam logic [AFTER_W-1:0] DESC_AFTER = AFTER_W'(2);
  localparam logic [AFTER_W-1:0] DATA_AFTER = AFTER_W'(9);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  win_state_e                state;
  win_state_e                state_d;
  logic                      post;
  logic                      low_seen;
  logic                      revoke;
  logic       [SETTLE_W-1:0] settle;
  logic       [ AFTER_W-1:0] after;
  logic       [   WIN_W-1:0] win_timer;
  logic       [   WIN_W-1:0] rel_timer;
  logic                      rel_armed;
  logic                      ca_seen;
  logic                      rest_seen;
  logic                      reload_ca;
  logic                      reload_rest;
  logic                      timeout;

  // ---------------------------------------------------------------------------
  // Conditions
  // ---------------------------------------------------------------------------
  logic                      awake;
  logic                      normal_ok;
  logic                      post_ok;
  logic                      keep;
  logic                      normal_start;
  logic                      post_start;
  logic                      released;
  logic                      rel_expired;
  logic                      taken;
  logic                      cause;

  assign awake = pwr_state_i == PWR_ACTIVE;

  // A change or firmware MR command waiting, or a firmware code access,
  // stops a normal window before its grant and revokes it after
  assign normal_ok = win_en_i && trn_req_i && init_done_i && !fatal_i && init_idle_i &&
      change_idle_i && !change_wait_i && !mr_wait_i && !dly_busy_i;
  assign post_ok = post_en_i && trn_req_i && !fatal_i;
  assign keep = post ? post_ok : normal_ok;

  assign normal_start = normal_ok && low_seen;
  assign post_start = tfc_end_i && post_ok && low_seen && init_done_i;

  assign released = !trn_req_i;
  assign rel_expired = rel_armed && (rel_timer == '0);
  assign taken = trn_req_i && rel_expired;

  // Revoke causes. No change or firmware command waits in a post-change
  // window, so only refresh, the longest window and the enable apply there.
  assign cause = ref_revoke_i || (win_timer == '0) || !(post ? post_en_i : win_en_i) ||
      (!post && (change_wait_i || mr_wait_i));

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state;

    case (state)
      W_IDLE: begin
        if (post_start) state_d = W_PAY;
        else if (normal_start) state_d = W_DRAIN;
      end

      // Queued work stops issuing, and issued bursts finish
      W_DRAIN: begin
        if (!keep) state_d = W_IDLE;
        else if (settle >= DRAIN_SETTLE && awake && !phy_busy_i) state_d = W_PREA;
      end

      W_PREA: begin
        if (acked_i) state_d = W_PAY;
        else if (!keep) state_d = W_IDLE;
      end

      W_PAY: begin
        if (!keep) state_d = W_IDLE;
        else if (paid_i) state_d = W_QUIET;
      end

      // Every unit is held. The grant rises once no command can still be on
      // its way to the pins and every timing rule allows any command.
      W_QUIET: begin
        if (!keep) state_d = W_IDLE;
        else if (!paid_i) state_d = W_PAY;
        else if (settle >= QUIET_SETTLE && quiet_i) state_d = W_GRANT;
      end

      W_GRANT: begin
        if (released || taken) state_d = W_CA;
      end

      // Codes reload with the CA pair first, then the descriptor replay,
      // then the other six codes
      W_CA: begin
        if ((ca_seen || load_ca_done_i) && after >= DESC_AFTER) state_d = W_DESC;
      end

      W_DESC: begin
        if (acked_i) state_d = W_REST;
      end

      W_REST: begin
        if (rest_seen || load_done_i) state_d = (after >= DATA_AFTER) ? W_IDLE : W_SETTLE;
      end

      W_SETTLE: begin
        if (after >= DATA_AFTER) state_d = W_IDLE;
      end

      default: state_d = W_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= W_IDLE;
      post        <= 1'b0;
      low_seen    <= 1'b0;
      revoke      <= 1'b0;
      settle      <= '0;
      after       <= '0;
      win_timer   <= '0;
      rel_timer   <= '0;
      rel_armed   <= 1'b0;
      ca_seen     <= 1'b0;
      rest_seen   <= 1'b0;
      reload_ca   <= 1'b0;
      reload_rest <= 1'b0;
      timeout     <= 1'b0;
    end else begin
      state       <= state_d;
      reload_ca   <= (state == W_GRANT) && (state_d == W_CA);
      reload_rest <= (state == W_DESC) && (state_d == W_REST);
      timeout     <= (state == W_GRANT) && taken;

      // A low sample of the request since the last grant rose, which the
      // release itself gives and a take-back does not
      if (state == W_QUIET && state_d == W_GRANT) low_seen <= 1'b0;
      else if (!trn_req_i) low_seen <= 1'b1;

      if (state == W_IDLE) post <= post_start;

      // Cycles in the present state, for the drain and quiet waits
      if (state_d != state) settle <= '0;
      else if (settle != '1) settle <= settle + 1'b1;

      // Cycles since the grant fell
      if (state == W_GRANT) after <= '0;
      else if (after != '1) after <= after + 1'b1;

      // Longest window, counted from the first cycle of the grant
      if (state != W_GRANT) win_timer <= (longest_i == '0) ? '0 : longest_i - 1'b1;
      else if (win_timer != '0) win_timer <= win_timer - 1'b1;

      // Revoke, and the release limit from its first cycle
      revoke <= (state == W_GRANT) && (state_d == W_GRANT) && (revoke || cause);
      if (state != W_GRANT) begin
        rel_armed <= 1'b0;
      end else if (cause && !revoke) begin
        rel_timer <= release_i;
        rel_armed <= release_i != '0;
      end else if (rel_timer != '0) begin
        rel_timer <= rel_timer - 1'b1;
      end

      // Load steps seen while waiting for the time after the grant
      if (state == W_GRANT) ca_seen <= 1'b0;
      else if (load_ca_done_i) ca_seen <= 1'b1;
      if (state == W_DESC) rest_seen <= 1'b0;
      else if (load_done_i) rest_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------
  always_comb begin
    kind_o = KIND_NONE;
    if (state_d == W_PREA) kind_o = KIND_PREA;
    if (state_d == W_DESC) kind_o = KIND_REPLAY;
  end

  assign cmd_load_o = (state_d != state) &&
      ((state == W_PREA) || (state_d == W_PREA) || (state == W_DESC) || (state_d == W_DESC));
  assign cmd_owner_o = (state == W_PREA) || (state_d == W_PREA) || (state == W_DESC) ||
      (state_d == W_DESC);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign grant_o = state == W_GRANT;
  assign revoke_o = revoke;

  // A post-change window lets the change resume as soon as the grant falls,
  // with its data commands still held
  assign post_free_o = !post_start && !(post && state inside {W_PAY, W_QUIET, W_GRANT});
  assign change_free_o = state inside {W_IDLE, W_REST, W_SETTLE};
  assign mr_free_o = state == W_IDLE;

  assign stop_o = state != W_IDLE;
  assign hold_o = state inside {W_QUIET, W_GRANT};
  assign ref_hold_o = state inside {W_QUIET, W_GRANT, W_CA, W_DESC};
  assign ref_payoff_o = state == W_PAY;
  assign pm_block_o = state != W_IDLE;
  assign pm_wake_o = state == W_DRAIN;
  assign reload_ca_o = reload_ca;
  assign reload_rest_o = reload_rest;
  assign dly_hold_o = state inside {W_QUIET, W_GRANT, W_CA, W_DESC, W_REST};
  assign timeout_o = timeout;

endmodule
