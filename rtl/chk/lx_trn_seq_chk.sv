// =============================================================================
// lx_trn_seq_chk.sv : engine sequencer assertions
// =============================================================================

module lx_trn_seq_chk
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    // Window handshake and table writes
    input logic                 req,
    input logic                 grant,
    input logic                 revoke,
    input logic                 tab_valid,
    input logic                 tab_ready,
    input logic [DLY_IDX_W-1:0] tab_idx,
    input logic [   CODE_W-1:0] tab_code,

    // Operation requests
    input logic                                   op_req,
    input lx_trn_op_e                             op_kind,
    input logic       [   KIND_W-1:0]             op_code_kind,
    input logic       [NUM_LANES-1:0][CODE_W-1:0] op_code,
    input logic       [NUM_LANES-1:0]             op_lane_mask,
    input logic       [     MR_W-1:0]             op_mr_addr,
    input logic       [     MR_W-1:0]             op_mr_data,
    input logic                                   op_done,
    input logic                                   op_stop,
    input logic                                   op_idle,

    // Sequencer state
    input logic                       leaving,
    input logic                       cbt_active,
    input logic                       run_busy,
    input logic         [POINT_W-1:0] run_point,
    input logic                       post_pass,
    input logic                       pass_done,
    input logic                       in_track,
    input lx_trn_proc_e               work_proc,
    input logic                       eval_clear,
    input logic                       eval_code_valid,
    input lx_trn_evt_t                evt,
    input logic         [   MR_W-1:0] desc_addr,
    input logic         [   MR_W-1:0] desc_value
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int RELEASE_LIMIT = 64;
  localparam int AGE_W = 8;

  logic op_start;
  logic exit_write;
  logic op_req_q;
  logic op_done_q;

  always_ff @(posedge clk) begin
    op_req_q  <= op_req;
    op_done_q <= op_done;
  end

  // A new request follows a done, or rises from idle
  assign op_start = op_req && (!op_req_q || op_done_q);
  assign exit_write = ((op_kind == OP_CODE_WR) && (op_code_kind == KIND_W'(DLY_CA)))
      || ((op_kind == OP_MRW) && (op_mr_addr == desc_addr) && (op_mr_data == desc_value));

  // ---------------------------------------------------------------------------
  // Window handshake
  // ---------------------------------------------------------------------------
  // The controller grants again only after a low sample with the grant low
  a_req_low_until_released :
  assert property (@(posedge clk) disable iff (!rst_n) !req && grant |=> !req)
  else $error("window request raised again before the grant fell");

  a_take_back_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(grant) && $past(req) |=> !req)
  else $error("request still high after a take-back");

  a_release_clean :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      req
  ) && grant |-> !cbt_active && !op_req && op_idle && !tab_valid)
  else $error("release with training mode, an operation or a table write in progress");

  // Release bound from the first cycle of a revoke
  logic [AGE_W-1:0] revoke_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !revoke || !req) revoke_age <= '0;
    else if (revoke_age != '1) revoke_age <= revoke_age + 1'b1;
  end

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) revoke_age <= AGE_W'(RELEASE_LIMIT))
  else $error("no release within %0d cycles of a revoke", RELEASE_LIMIT);

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  a_tab_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) tab_valid && !grant |-> $past(grant && req))
  else $error("table write outside a window");

  a_tab_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_valid |-> (work_proc != PROC_OSC) && !(in_track && (work_proc == PROC_CA)))
  else $error("table write of a kind that the step does not train");

  // ---------------------------------------------------------------------------
  // Operation requests
  // ---------------------------------------------------------------------------
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_req && !op_done |=> op_req && $stable(
      op_kind
  ) && $stable(
      op_code_kind
  ) && $stable(
      op_code
  ) && $stable(
      op_lane_mask
  ) && $stable(
      op_mr_addr
  ) && $stable(
      op_mr_data
  ))
  else $error("operation request dropped or changed before done");

  a_op_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> grant && req)
  else $error("operation started outside a window");

  a_op_after_revoke :
  assert property (@(posedge clk) disable iff (!rst_n) op_start && $past(
      leaving
  ) |-> cbt_active && exit_write)
  else $error("operation other than the training exit started after a revoke");

  a_stop_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !grant |-> op_stop)
  else $error("operation not stopped while the grant is low");

  a_lane_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_req && (op_kind inside {OP_CBT, OP_RDC, OP_FIFO, OP_CODE_WR}) |-> op_lane_mask != '0)
  else $error("code operation with no lane");

  // ---------------------------------------------------------------------------
  // Training mode and runs
  // ---------------------------------------------------------------------------
  a_cbt_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_active |-> grant || $past(grant))
  else $error("command-bus training flagged outside a window");

  a_cbt_run_only :
  assert property (@(posedge clk) disable iff (!rst_n) cbt_active |-> run_busy || leaving)
  else $error("command-bus training without a run");

  a_run_point :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy && $past(
      run_busy
  ) |-> $stable(
      run_point
  ))
  else $error("run point changed during a run");

  a_evt_single :
  assert property (@(posedge clk) disable iff (!rst_n) evt.run_fail || evt.changed |-> evt.run_done)
  else $error("run failure or change event without the end of the run");

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eval_clear |-> !op_req || op_done)
  else $error("evaluator cleared with a sweep operation in flight");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_revoke_in_cbt :
  cover property (@(posedge clk) disable iff (!rst_n) revoke && cbt_active);

  c_take_back :
  cover property (@(posedge clk) disable iff (!rst_n) evt.taken);

  c_taken_cbt :
  cover property (@(posedge clk) disable iff (!rst_n) evt.taken_cbt);

  c_changed :
  cover property (@(posedge clk) disable iff (!rst_n) evt.changed);

  c_track_fail :
  cover property (@(posedge clk) disable iff (!rst_n) evt.track_fail);

  c_post_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_done && post_pass && (work_proc == PROC_WDQ));

  c_judged_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n) eval_code_valid && !req);

endmodule

bind lx_trn_seq lx_trn_seq_chk u_lx_trn_seq_chk (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .req            (trn_req_o),
    .grant          (trn_grant_i),
    .revoke         (trn_revoke_i),
    .tab_valid      (trn_tab_valid_o),
    .tab_ready      (trn_tab_ready_i),
    .tab_idx        (trn_tab_idx_o),
    .tab_code       (trn_tab_code_o),
    .op_req         (op.req),
    .op_kind        (op.kind),
    .op_code_kind   (op.code_kind),
    .op_code        (op.code),
    .op_lane_mask   (op.lane_mask),
    .op_mr_addr     (op.mr_addr),
    .op_mr_data     (op.mr_data),
    .op_done        (op.done),
    .op_stop        (op.stop),
    .op_idle        (op.idle),
    .leaving        (leaving),
    .cbt_active     (cbt_active),
    .run_busy       (run_busy),
    .run_point      (run_point),
    .post_pass      (post_pass),
    .pass_done      (pass_done),
    .in_track       (in_track),
    .work_proc      (work_proc),
    .eval_clear     (eval.clear),
    .eval_code_valid(eval.code_valid),
    .evt            (stat.evt),
    .desc_addr      (trn_desc_addr_i),
    .desc_value     (trn_desc_value_i)
);
