// =============================================================================
// lx_fsc_result.sv : change result, cause and events
// =============================================================================

module lx_fsc_result
  import lx_pkg::*;
  import lx_fsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] role_i,

    // Sequence
    input lx_chg_step_t               step_i,
    input logic                       done_missed_i,
    input logic         [POINT_W-1:0] target_i,

    // Requests
    input  logic                          reject_i,
    input  lx_cause_e                     reject_cause_i,
    input  logic            [POINT_W-1:0] request_point_i,
    output logic                          respond_o,
    output lx_dvfs_result_e               result_o,
    output lx_cause_e                     cause_o,

    // Status
    output lx_dvfs_result_e               last_result_o,
    output lx_cause_e                     last_cause_o,
    output logic            [POINT_W-1:0] last_target_o,
    output lx_evt_t                       evt_o
);

  lx_cause_e                     cause;
  lx_dvfs_result_e               last_result;
  lx_cause_e                     last_cause;
  logic            [POINT_W-1:0] last_target;
  logic                          ended;

  // Each unit takes only some of the steps
  logic                          unused_steps;
  assign unused_steps = ^step_i;

  assign ended        = step_i.finish || step_i.enter_fatal;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause       <= CAUSE_NONE;
      last_result <= DVFS_NONE;
      last_cause  <= CAUSE_NONE;
      last_target <= '0;
    end else begin
      if (step_i.start) cause <= CAUSE_NONE;
      if (step_i.abort_begin) cause <= step_i.abort_cause;

      // Result of the last request
      if (reject_i) begin
        last_result <= DVFS_REJECTED;
        last_cause  <= reject_cause_i;
        last_target <= request_point_i;
      end
      if (ended) begin
        last_result <= result_o;
        last_cause  <= cause_o;
        last_target <= target_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign respond_o = ended && (role_i != ROLE_FOLLOWER);
  assign result_o = step_i.enter_fatal ? DVFS_ABORTED : step_i.finish_result;
  assign cause_o = step_i.enter_fatal ? CAUSE_FATAL :
      ((step_i.finish_result == DVFS_DONE) ? CAUSE_NONE : cause);

  assign last_result_o = last_result;
  assign last_cause_o = last_cause;
  assign last_target_o = last_target;

  always_comb begin
    evt_o = '0;
    evt_o.chg_done = step_i.finish && (step_i.finish_result == DVFS_DONE);
    evt_o.chg_abort     = (step_i.finish && (step_i.finish_result == DVFS_ABORTED)) || step_i.enter_fatal;
    evt_o.pmic_nack = step_i.abort_begin && (step_i.abort_cause == CAUSE_PMIC_NACK);
    evt_o.pmic_timeout = step_i.abort_begin && (step_i.abort_cause == CAUSE_PMIC_TIMEOUT);
    evt_o.clk_nack = step_i.abort_begin && (step_i.abort_cause == CAUSE_CLK_NACK);
    evt_o.clk_timeout = step_i.abort_begin && (step_i.abort_cause == CAUSE_CLK_TIMEOUT);
    evt_o.drain_timeout = step_i.abort_begin && (step_i.abort_cause == CAUSE_DRAIN_TIMEOUT);
    evt_o.peer_timeout = step_i.abort_begin && (step_i.abort_cause == CAUSE_PEER_TIMEOUT);
    evt_o.fatal = step_i.enter_fatal;
    evt_o.done_late = step_i.done_wait && done_missed_i;
  end

endmodule
