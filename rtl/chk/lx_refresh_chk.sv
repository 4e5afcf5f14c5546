// =============================================================================
// lx_refresh_chk.sv : refresh and idle power-state assertions
// =============================================================================

module lx_refresh_chk
  import lx_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    input logic        [LIMIT_W-1:0] postpone,
    input logic        [LIMIT_W-1:0] pullin,
    input logic signed [ DEBT_W-1:0] debt,
    input lx_pwr_e                   pwr_state,
    input logic                      ref_enable,
    input logic                      ref_catchup,
    input logic                      ref_catchup_done,
    input logic                      pm_block,
    input logic                      channel_idle,

    input logic              ref_req,
    input logic              ref_all,
    input logic [BANK_W-1:0] ref_bank,
    input logic              ref_urgent,
    input logic              ref_ack,
    input logic              pd_req,
    input logic              sr_req,
    input logic              wake_req,
    input logic              refresh_issued
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int LEVEL_W = DEBT_W + 2;
  localparam int CATCHUP_GAP = 8;

  typedef logic signed [LEVEL_W-1:0] level_t;

  level_t debt_level;
  level_t limit_high;
  level_t limit_low;
  logic   in_sr;
  logic   may_stand;

  assign debt_level = level_t'(debt);
  assign limit_high = level_t'(postpone);
  assign limit_low  = -level_t'(pullin);
  assign in_sr      = (pwr_state == PWR_SR) || (pwr_state == PWR_SRPD);

  // Only urgent refresh and the catch-up REFAB may stand while blocked
  assign may_stand  = !pm_block || ref_urgent || (ref_catchup && ref_all);

  // ---------------------------------------------------------------------------
  // Refresh since self-refresh exit and per-bank round
  // ---------------------------------------------------------------------------
  logic                 was_sr_q;
  logic                 was_active_q;
  logic                 raced;
  logic                 entered;
  logic                 req_q;
  logic                 blocked_q;
  logic                 srx_refab_q;
  logic [NUM_BANKS-1:0] srx_banks_q;
  logic [NUM_BANKS-1:0] round_q;
  logic                 rule_met;

  assign rule_met = srx_refab_q || (&srx_banks_q);
  assign raced    = (pd_req || sr_req) && !(channel_idle && !pm_block);
  assign entered  = was_active_q && (pwr_state != PWR_ACTIVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_sr_q     <= 1'b0;
      was_active_q <= 1'b0;
      req_q        <= 1'b0;
      blocked_q    <= 1'b0;

      // Met after reset, as in the design, since reset also resets the DRAM
      srx_refab_q  <= 1'b1;
      srx_banks_q  <= '0;
      round_q      <= '0;
    end else begin
      was_sr_q     <= in_sr;
      was_active_q <= pwr_state == PWR_ACTIVE;
      req_q        <= ref_req;
      blocked_q    <= pm_block && !ref_catchup;

      if (was_sr_q && !in_sr) begin
        srx_refab_q <= 1'b0;
        srx_banks_q <= '0;
      end else if (ref_ack && ref_all) begin
        srx_refab_q <= 1'b1;
      end else if (ref_ack) begin
        srx_banks_q[ref_bank] <= 1'b1;
      end

      if (ref_ack && ref_all) round_q <= '0;
      else if (ref_ack && ((round_q | (NUM_BANKS'(1'b1) << ref_bank)) == '1)) round_q <= '0;
      else if (ref_ack) round_q[ref_bank] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Debt
  // ---------------------------------------------------------------------------
  a_debt_high :
  assert property (@(posedge clk) disable iff (!rst_n) debt_level <= limit_high)
  else $error("refresh debt %0d above postpone limit %0d", debt, postpone);

  a_debt_low :
  assert property (@(posedge clk) disable iff (!rst_n) debt_level >= limit_low)
  else $error("refresh debt %0d below pull-in limit %0d", debt, pullin);

  a_urgent_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_req && (debt_level >= limit_high) |-> ref_urgent)
  else $error("refresh at the postpone limit is not urgent");

  a_request_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_enable && !in_sr && (debt_level >= limit_high) && !$past(
      ref_ack
  ) |-> ref_req)
  else $error("no refresh requested at the postpone limit");

  // ---------------------------------------------------------------------------
  // Request handshake
  // ---------------------------------------------------------------------------
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_req && !ref_ack && ref_enable |=> ref_req ? $stable(
      ref_all
  ) && $stable(
      ref_bank
  ) : !may_stand)
  else $error("refresh request dropped or changed before ack");

  a_withdrawn_when_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) ref_req |-> may_stand)
  else $error("non-urgent refresh request stands while the sequencer blocks");

  a_blocked_issue :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack && pm_block |-> may_stand)
  else $error("non-urgent %s issued while the sequencer blocks", ref_all ? "REFAB" : "REFPB");

  a_urgent_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_req && ref_urgent && !ref_ack && ref_enable |=> ref_urgent)
  else $error("urgent refresh request lost its urgency");

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack |-> ref_req)
  else $error("refresh ack without a request");

  a_no_request_in_sr :
  assert property (@(posedge clk) disable iff (!rst_n) in_sr && !ref_req |=> !ref_req)
  else $error("refresh requested in self-refresh");

  a_round :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack && !ref_all |-> !round_q[ref_bank])
  else $error("bank %0d refreshed twice in one round", ref_bank);

  a_issued_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) refresh_issued == $past(ref_ack))
  else $error("refresh_issued_o does not follow the ack");

  // ---------------------------------------------------------------------------
  // Idle power states and catch-up
  // ---------------------------------------------------------------------------
  // Entry requests are registered, so they follow the idle condition one
  // cycle late and an entry that races new work must be woken.
  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) pd_req || sr_req |-> !$past(pm_block))
  else $error("idle power-state request while blocked");

  a_blocked_urgent :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_req && !req_q && blocked_q |-> ref_urgent)
  else $error("non-urgent refresh raised while blocked");

  a_power_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pd_req || sr_req |-> $past(channel_idle))
  else $error("idle power-state request while the channel is busy");

  a_race_wake :
  assert property (@(posedge clk) disable iff (!rst_n) raced ##1 entered |=> wake_req)
  else $error("idle entry that raced new work was not woken");

  a_power_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pd_req && sr_req) && !((pd_req || sr_req) && ref_req))
  else $error("power-down, self-refresh and refresh requests overlap");

  a_sr_rule :
  assert property (@(posedge clk) disable iff (!rst_n) sr_req |-> rule_met)
  else $error("self-refresh requested with no refresh since the last exit");

  a_wake_state :
  assert property (@(posedge clk) disable iff (!rst_n) wake_req |-> pwr_state != PWR_ACTIVE)
  else $error("wake requested while active");

  a_catchup_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_catchup_done |-> ref_catchup && rule_met && !ref_req
      && (debt_level <= limit_high - level_t'(CATCHUP_GAP)))
  else $error("catch-up done with debt %0d or no refresh since exit", debt);

  // The refresh that the SRX-to-SRE rule needs is raised whatever the debt.
  // A request withdrawn as the sequencer blocks costs one cycle to drop and
  // one to raise again as REFAB, so two cycles are allowed.
  a_rule_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_enable && ref_catchup && !rule_met && !in_sr |-> ##[0:2] (ref_req || !ref_catchup
      || !ref_enable))
  else $error("catch-up with no refresh since exit waits at debt %0d", debt);

endmodule

bind lx_refresh lx_refresh_chk u_lx_refresh_chk (
    .clk(clk),
    .unit_rst_n(rst_n),
    .postpone(cfg.gcfg.ref_postpone),
    .pullin(cfg.gcfg.ref_pullin),
    .debt(debt_q),
    .pwr_state(seq.pwr_state),
    .ref_enable(seq.ref_enable),
    .ref_catchup(seq.ref_catchup),
    .ref_catchup_done(seq.ref_catchup_done),
    .pm_block(seq.pm_block),
    .channel_idle    (seq.sched_empty && !(|seq.port_busy) && !(|seq.port_req) && !seq.phy_busy
                      && !seq.cmd_req),
    .ref_req(refr.ref_req),
    .ref_all(refr.ref_all),
    .ref_bank(refr.ref_bank),
    .ref_urgent(refr.ref_urgent),
    .ref_ack(refr.ref_ack),
    .pd_req(refr.pd_req),
    .sr_req(refr.sr_req),
    .wake_req(refr.wake_req),
    .refresh_issued(refresh_issued_o)
);
