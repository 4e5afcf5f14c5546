// =============================================================================
// lx_fsc_peer.sv : leader and follower port of a change
// =============================================================================

module lx_fsc_peer
  import lx_pkg::*;
  import lx_fsc_pkg::*;
#(
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic rst_n,

    input logic [        1:0] role_i,
    input logic [TIMER_W-1:0] to_peer_i,
    input logic               init_done_i,

    // Sequence
    input  lx_chg_step_t                step_i,
    input  logic          [POINT_W-1:0] target_i,
    input  logic                        fatal_i,
    output lx_peer_view_t               view_o,

    // Peer port
    output logic               peer_req_o,
    output logic [POINT_W-1:0] peer_point_o,
    output logic               peer_tag_o,
    output logic [        1:0] peer_cmd_o,
    output logic               peer_park_o,
    output logic               peer_done_o,
    input  logic               peer_req_i,
    input  logic               peer_tag_i,
    input  logic [        1:0] peer_cmd_i,
    input  logic               peer_park_i,
    input  logic               peer_done_i
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                       tag;
  logic                       low_seen;
  logic                       peer_req;
  lx_peer_cmd_e               peer_cmd;
  logic                       park;
  logic                       done;
  logic         [TIMER_W-1:0] peer_timer;
  logic                       peer_armed;
  logic                       done_seen;
  logic                       done_missed_q;

  logic                       is_leader;
  logic                       is_follower;
  logic                       leader_done;
  logic                       done_ok;
  logic                       done_missed;
  logic                       peer_expired;

  // Each unit takes only some of the steps
  logic                       unused_steps;
  assign unused_steps = ^step_i;

  assign is_leader = role_i == ROLE_LEADER;
  assign is_follower = role_i == ROLE_FOLLOWER;
  assign peer_expired = peer_armed && (peer_timer == '0);

  // A follower joins a change only after a low sample of peer_req since its
  // last start or reset
  assign view_o.follow_new = is_follower && low_seen && !fatal_i && peer_req_i && (peer_cmd_i == PEER_NONE);

  // Park and done count only with the tag of the change in progress
  assign view_o.follow_go = peer_req_i && (peer_tag_i == tag) && (peer_cmd_i == PEER_GO);
  assign view_o.follow_fatal = peer_req_i && (peer_tag_i == tag) && (peer_cmd_i == PEER_FATAL);
  assign view_o.follow_abort = is_follower &&
      (!peer_req_i || (peer_tag_i != tag) || (peer_cmd_i == PEER_ABORT));
  assign view_o.leader_park = peer_park_i && (peer_tag_i == tag);
  assign leader_done = peer_done_i && (peer_tag_i == tag);
  assign view_o.leader_gone = !peer_req_i || (peer_tag_i != tag);
  assign view_o.leader_low = !peer_req_i;

  // Once TO_PEER has run out after go without a done, a later done is ignored
  assign done_ok = done_seen || leader_done;
  assign done_missed = done_missed_q || (peer_expired && !done_ok);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag           <= 1'b0;
      low_seen      <= 1'b0;
      peer_req      <= 1'b0;
      peer_cmd      <= PEER_NONE;
      park          <= 1'b0;
      done          <= 1'b0;
      peer_timer    <= '0;
      peer_armed    <= 1'b0;
      done_seen     <= 1'b0;
      done_missed_q <= 1'b0;
    end else begin
      // Peer timeout
      if (step_i.peer_load) begin
        peer_timer <= to_peer_i;
        peer_armed <= to_peer_i != '0;
      end else if (peer_timer != '0) begin
        peer_timer <= peer_timer - 1'b1;
      end
      if (step_i.start) peer_armed <= 1'b0;

      // Done of the change since go
      if (step_i.go) begin
        done_seen     <= 1'b0;
        done_missed_q <= 1'b0;
      end else begin
        if (leader_done && !done_missed) done_seen <= 1'b1;
        if (done_missed) done_missed_q <= 1'b1;
      end

      // Low samples of peer_req since the last start
      if (step_i.start) low_seen <= 1'b0;
      else if (init_done_i && !peer_req_i) low_seen <= 1'b1;

      // Change start
      if (step_i.start) begin
        tag      <= is_follower ? peer_tag_i : !tag;
        peer_req <= is_leader;
        peer_cmd <= PEER_NONE;
      end

      // Park rises the cycle after the PDE reaches the PHY or later
      park <= is_follower && step_i.parked;
      done <= is_follower && step_i.follow_done && peer_req_i && (peer_tag_i == tag);
      if (step_i.go && is_leader) peer_cmd <= PEER_GO;
      if (step_i.send_abort) peer_cmd <= PEER_ABORT;

      if (step_i.finish) begin
        peer_req <= 1'b0;
        peer_cmd <= PEER_NONE;
      end

      // Fatal keeps the channel parked until reset
      if (step_i.enter_fatal) peer_cmd <= is_leader ? PEER_FATAL : PEER_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign view_o.leader_done = leader_done;
  assign view_o.done_ok     = done_ok;
  assign view_o.done_missed = done_missed;
  assign view_o.expired     = peer_expired;

  assign peer_req_o         = peer_req;
  assign peer_point_o       = is_leader ? target_i : '0;
  assign peer_tag_o         = (is_leader || is_follower) ? tag : 1'b0;
  assign peer_cmd_o         = peer_cmd;
  assign peer_park_o        = park;
  assign peer_done_o        = done;

endmodule
