// =============================================================================
// lx_fsc_cov.sv : frequency change cover points
// =============================================================================

module lx_fsc_cov
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            [        1:0] role,
    input logic                          finish,
    input logic                          enter_fatal,
    input lx_dvfs_result_e               result,
    input lx_cause_e                     cause,
    input logic            [POINT_W-1:0] old_point,
    input logic            [POINT_W-1:0] target,

    // Training window and the causes of its revoke
    input logic trn_grant,
    input logic trn_revoke,
    input logic trn_req,
    input logic trn_post,
    input logic trn_timeout,
    input logic cause_refresh,
    input logic cause_longest,
    input logic cause_enable,
    input logic cause_change,
    input logic cause_mr
);

  logic ended;

  assign ended = finish || enter_fatal;

  // ---------------------------------------------------------------------------
  // Completed changes, point to point
  // ---------------------------------------------------------------------------
  function automatic logic changed(int from, int to);
    return ended && result == DVFS_DONE && old_point == POINT_W'(from) && target == POINT_W'(to);
  endfunction

  c_change_0_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(0, 0));

  c_change_0_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(0, 1));

  c_change_0_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(0, 2));

  c_change_0_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(0, 3));

  c_change_1_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(1, 0));

  c_change_1_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(1, 1));

  c_change_1_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(1, 2));

  c_change_1_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(1, 3));

  c_change_2_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(2, 0));

  c_change_2_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(2, 1));

  c_change_2_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(2, 2));

  c_change_2_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(2, 3));

  c_change_3_to_0 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(3, 0));

  c_change_3_to_1 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(3, 1));

  c_change_3_to_2 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(3, 2));

  c_change_3_to_3 :
  cover property (@(posedge clk) disable iff (!rst_n) changed(3, 3));

  // ---------------------------------------------------------------------------
  // Abort causes by role
  // ---------------------------------------------------------------------------
  // A follower runs no handshake of its own, so it aborts on its drain timer,
  // on the leader's abort or on the leader's fatal command only.
  function automatic logic aborted(lx_role_e which, lx_cause_e why);
    return ended && result == DVFS_ABORTED && role == which && cause == why;
  endfunction

  c_standalone_pmic_nack :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_STANDALONE, CAUSE_PMIC_NACK));

  c_standalone_pmic_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_STANDALONE, CAUSE_PMIC_TIMEOUT));

  c_standalone_clk_nack :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_STANDALONE, CAUSE_CLK_NACK));

  c_standalone_clk_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_STANDALONE, CAUSE_CLK_TIMEOUT));

  c_standalone_drain_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(
      ROLE_STANDALONE, CAUSE_DRAIN_TIMEOUT
  ));

  c_standalone_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_STANDALONE, CAUSE_FATAL));

  c_leader_pmic_nack :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_PMIC_NACK));

  c_leader_pmic_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_PMIC_TIMEOUT));

  c_leader_clk_nack :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_CLK_NACK));

  c_leader_clk_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_CLK_TIMEOUT));

  c_leader_drain_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_DRAIN_TIMEOUT));

  c_leader_peer_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_PEER_TIMEOUT));

  c_leader_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_LEADER, CAUSE_FATAL));

  c_follower_drain_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_FOLLOWER, CAUSE_DRAIN_TIMEOUT));

  c_follower_leader_abort :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_FOLLOWER, CAUSE_PEER_ABORT));

  c_follower_fatal :
  cover property (@(posedge clk) disable iff (!rst_n) aborted(ROLE_FOLLOWER, CAUSE_FATAL));

  // ---------------------------------------------------------------------------
  // Training windows
  // ---------------------------------------------------------------------------
  logic grant_q;
  logic revoke_q;
  logic fast_q;
  logic revoked;

  assign revoked = trn_revoke && !revoke_q;

  always_ff @(posedge clk) begin
    grant_q  <= trn_grant;
    revoke_q <= trn_revoke;
    if (!trn_grant) fast_q <= 1'b0;
    else if (revoked && (cause_change || cause_mr)) fast_q <= 1'b1;
  end

  c_trn_grant :
  cover property (@(posedge clk) disable iff (!rst_n) trn_grant && !grant_q && !trn_post);

  c_trn_post_window :
  cover property (@(posedge clk) disable iff (!rst_n) trn_grant && !grant_q && trn_post);

  c_trn_revoke_refresh :
  cover property (@(posedge clk) disable iff (!rst_n) revoked && cause_refresh);

  c_trn_revoke_longest :
  cover property (@(posedge clk) disable iff (!rst_n) revoked && cause_longest);

  c_trn_revoke_enable :
  cover property (@(posedge clk) disable iff (!rst_n) revoked && cause_enable);

  c_trn_revoke_change :
  cover property (@(posedge clk) disable iff (!rst_n) revoked && cause_change);

  c_trn_revoke_mr :
  cover property (@(posedge clk) disable iff (!rst_n) revoked && cause_mr);

  c_trn_fast_release :
  cover property (@(posedge clk) disable iff (!rst_n) fast_q && trn_grant && !trn_req);

  c_trn_takeback :
  cover property (@(posedge clk) disable iff (!rst_n) trn_timeout);

endmodule

bind lx_fsc lx_fsc_cov u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .role         (role_i),
    .finish       (chg_step.finish),
    .enter_fatal  (chg_step.enter_fatal),
    .result       (dvfs_result),
    .cause        (dvfs_cause),
    .old_point    (u_chg.old_point),
    .target       (target),
    .trn_grant    (trn_grant_o),
    .trn_revoke   (trn_revoke_o),
    .trn_req      (trn_req_i),
    .trn_post     (u_trn.post),
    .trn_timeout  (u_trn.timeout),
    .cause_refresh(u_trn.ref_revoke_i),
    .cause_longest(u_trn.win_timer == '0),
    .cause_enable (!(u_trn.post ? u_trn.post_en_i : u_trn.win_en_i)),
    .cause_change (u_trn.change_wait_i && !u_trn.post),
    .cause_mr     (u_trn.mr_wait_i && !u_trn.post)
);
