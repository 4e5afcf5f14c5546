// =============================================================================
// lx_refresh_cov.sv : refresh and idle power-state cover points
// =============================================================================

module lx_refresh_cov
  import lx_pkg::*;
#(
    parameter int LEVEL_W = DEBT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic        [ RATE_W-1:0] rate,
    input logic signed [LEVEL_W-1:0] debt,
    input logic signed [LEVEL_W-1:0] pullin,
    input logic                      ref_enable,
    input logic                      ref_req,
    input logic                      ref_urgent,
    input logic                      ref_ack,
    input logic                      rule_refresh,
    input logic                      catchup,

    input logic in_pd,
    input logic in_sr,
    input logic owned,
    input logic owned_next,
    input logic wake,
    input logic race,
    input logic idle_now,
    input logic pm_wake,
    input logic due_now
);

  // ---------------------------------------------------------------------------
  // Debt limits at each rate
  // ---------------------------------------------------------------------------
  // Refresh turns urgent a few units below the postpone limit, as the
  // specification allows, so that is where postponing stops. Codes above x4
  // also mean x4.
  logic postponed;
  logic pulled_in;

  assign postponed = ref_enable && ref_req && ref_urgent;
  assign pulled_in = ref_enable && debt == -pullin;

  c_postpone_limit_quarter :
  cover property (@(posedge clk) disable iff (!rst_n) postponed && rate == RATE_QUARTER);

  c_postpone_limit_half :
  cover property (@(posedge clk) disable iff (!rst_n) postponed && rate == RATE_HALF);

  c_postpone_limit_one :
  cover property (@(posedge clk) disable iff (!rst_n) postponed && rate == RATE_ONE);

  c_postpone_limit_two :
  cover property (@(posedge clk) disable iff (!rst_n) postponed && rate == RATE_TWO);

  c_postpone_limit_four :
  cover property (@(posedge clk) disable iff (!rst_n) postponed && rate >= RATE_FOUR);

  c_pullin_limit_quarter :
  cover property (@(posedge clk) disable iff (!rst_n) pulled_in && rate == RATE_QUARTER);

  c_pullin_limit_half :
  cover property (@(posedge clk) disable iff (!rst_n) pulled_in && rate == RATE_HALF);

  c_pullin_limit_one :
  cover property (@(posedge clk) disable iff (!rst_n) pulled_in && rate == RATE_ONE);

  c_pullin_limit_two :
  cover property (@(posedge clk) disable iff (!rst_n) pulled_in && rate == RATE_TWO);

  c_pullin_limit_four :
  cover property (@(posedge clk) disable iff (!rst_n) pulled_in && rate >= RATE_FOUR);

  // ---------------------------------------------------------------------------
  // Rule refresh at the pull-in limit
  // ---------------------------------------------------------------------------
  logic rule_at_limit;

  assign rule_at_limit = ref_ack && rule_refresh && debt == -pullin;

  c_rule_catchup_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) rule_at_limit && catchup);

  c_rule_entry_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) rule_at_limit && !catchup);

  // ---------------------------------------------------------------------------
  // Idle power-down and self-refresh
  // ---------------------------------------------------------------------------
  logic waiting;

  assign waiting = owned && !wake;

  c_pd_entered :
  cover property (@(posedge clk) disable iff (!rst_n) !in_pd ##1 in_pd && owned_next);

  c_sr_entered :
  cover property (@(posedge clk) disable iff (!rst_n) !in_sr ##1 in_sr && owned_next);

  // The sequencer's wake usually comes with its own command request, which
  // also ends idleness, so it is told apart first.
  c_pd_wake_sequencer :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && in_pd && pm_wake);

  c_pd_wake_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && in_pd && !pm_wake && !idle_now);

  c_pd_wake_refresh :
  cover property (@(posedge clk) disable iff (!rst_n)
      waiting && in_pd && !pm_wake && idle_now && due_now);

  c_sr_wake_sequencer :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && in_sr && pm_wake);

  c_sr_wake_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && in_sr && !pm_wake && !idle_now);

  c_entry_raced :
  cover property (@(posedge clk) disable iff (!rst_n) race && owned_next);

  c_pd_left :
  cover property (@(posedge clk) disable iff (!rst_n) owned && in_pd ##1 !in_pd && !in_sr);

  c_sr_left :
  cover property (@(posedge clk) disable iff (!rst_n) owned && in_sr ##1 !in_sr);

endmodule

bind lx_refresh lx_refresh_cov #(
    .LEVEL_W(LEVEL_W)
) u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .rate        (cfg.gcfg.ref_rate),
    .debt        (debt),
    .pullin      (pullin),
    .ref_enable  (seq.ref_enable),
    .ref_req     (refr.ref_req),
    .ref_urgent  (refr.ref_urgent),
    .ref_ack     (refr.ref_ack),
    .rule_refresh(rule_refresh),
    .catchup     (seq.ref_catchup),
    .in_pd       (in_pd),
    .in_sr       (in_sr),
    .owned       (owned_q),
    .owned_next  (owned_next),
    .wake        (wake_q),
    .race        (race_q),
    .idle_now    (idle_now),
    .pm_wake     (seq.pm_wake),
    .due_now     (due_now)
);
