// =============================================================================
// lx_trn_eval_chk.sv : evaluator assertions
// =============================================================================

module lx_trn_eval_chk
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    input logic                             cmp_valid,
    input logic                             cmp_last,
    input logic [NUM_LANES-1:0]             cmp_lane_mask,
    input logic [NUM_LANES-1:0][CODE_W-1:0] cmp_code,

    input logic                                     clear,
    input logic                                     code_valid,
    input logic        [NUM_LANES-1:0]              code_pass,
    input lx_trn_run_t [NUM_LANES-1:0]              run,
    input logic                                     step_req,
    input logic        [NUM_LANES-1:0][  OSC_W-1:0] count,
    input logic        [NUM_LANES-1:0][  OSC_W-1:0] baseline,
    input logic signed [   GAIN_W-1:0]              gain,
    input logic        [  SHIFT_W-1:0]              shift,
    input logic        [  CLAMP_W-1:0]              clamp,
    input logic                                     step_valid,
    input logic        [NUM_LANES-1:0][TSTEP_W-1:0] step,

    // Run stage, for the cover of a run level with the best one
    input logic                           judge,
    input logic [NUM_LANES-1:0]           judged_pass,
    input logic [NUM_LANES-1:0][CODE_W:0] grown_len,
    input logic [NUM_LANES-1:0][CODE_W:0] best_len
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // Cycles from a burst to its code's verdict, and from a step request to
  // its step
  localparam int JUDGE_DELAY = 3;
  localparam int STEP_DELAY = 4;

  // Reference step, at full width in simulation
  function automatic longint ref_step(input logic [OSC_W-1:0] value, input logic [OSC_W-1:0] base,
                                      input logic signed [GAIN_W-1:0] factor,
                                      input logic [SHIFT_W-1:0] places,
                                      input logic [CLAMP_W-1:0] limit);
    longint product;
    product = (longint'(value) - longint'(base)) * longint'(factor);
    product = product >>> places;
    if (product > longint'(limit)) return longint'(limit);
    if (product < -longint'(limit)) return -longint'(limit);
    return product;
  endfunction

  // A clear or the unit's reset drops the bursts already taken, and the
  // reset also drops the burst of its own cycle
  logic flush;

  assign flush = clear || !unit_rst_n;

  // ---------------------------------------------------------------------------
  // Code verdicts
  // ---------------------------------------------------------------------------
  a_verdict_per_code :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid == ($past(
      cmp_valid && cmp_last && unit_rst_n, JUDGE_DELAY
  ) && !$past(
      flush, 2
  ) && !$past(
      flush, 1
  )))
  else $error("code verdict not %0d cycles after the code's last burst", JUDGE_DELAY);

  a_pass_with_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) code_pass != '0 |-> code_valid)
  else $error("code pass without a verdict");

  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      a_pass_tested :
      assert property (@(posedge clk) disable iff (!rst_n) code_pass[lane] |-> $past(
          cmp_lane_mask[lane], JUDGE_DELAY
      ))
      else $error("lane %0d passes a code it did not test", lane);

      // -----------------------------------------------------------------------
      // Best run
      // -----------------------------------------------------------------------
      a_run_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
          run[lane].width == '0 |-> run[lane].first == '0 && run[lane].last == '0
          && run[lane].centre == '0)
      else $error("lane %0d shows edges with no passing code", lane);

      a_run_shape :
      assert property (@(posedge clk) disable iff (!rst_n)
          run[lane].width != '0 |-> run[lane].first <= run[lane].last
          && run[lane].centre == CODE_W'((9'(run[lane].first) + 9'(run[lane].last)) >> 1))
      else
        $error(
            "lane %0d run %0d..%0d has centre %0d",
            lane,
            run[lane].first,
            run[lane].last,
            run[lane].centre
        );

      a_run_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n) $past(flush) |-> run[lane].width == '0)
      else $error("lane %0d keeps a run across a clear", lane);

      a_run_only_grows :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          flush
      ) && run[lane] != $past(
          run[lane]
      ) |-> run[lane].width > $past(
          run[lane].width
      ) || (run[lane].width == $past(
          run[lane].width
      ) && run[lane].width == '1))
      else $error("lane %0d run changed without growing", lane);

      a_run_moves_on_pass :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          flush
      ) && run[lane] != $past(
          run[lane]
      ) |-> code_pass[lane] && run[lane].last == $past(
          cmp_code[lane], JUDGE_DELAY
      ))
      else $error("lane %0d run moved with no passing code at its end", lane);

      a_pass_makes_run :
      assert property (@(posedge clk) disable iff (!rst_n)
          code_pass[lane] |-> run[lane].width != '0)
      else $error("lane %0d passed a code with no run", lane);

      // -----------------------------------------------------------------------
      // Tracking step
      // -----------------------------------------------------------------------
      a_step_clamped :
      assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> $signed(
          step[lane]
      ) <= $signed(
          {1'b0, $past(clamp, STEP_DELAY)}
      ) && $signed(
          step[lane]
      ) >= -$signed(
          {1'b0, $past(clamp, STEP_DELAY)}
      ))
      else $error("lane %0d step %0d past the clamp", lane, $signed(step[lane]));

      a_step_value :
      assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> longint'($signed(
          step[lane]
      )) == ref_step(
          $past(
              count[lane], STEP_DELAY
          ),
          $past(
              baseline[lane], STEP_DELAY
          ),
          $past(
              gain, STEP_DELAY
          ),
          $past(
              shift, STEP_DELAY
          ),
          $past(
              clamp, STEP_DELAY)
      ))
      else
        $error(
            "lane %0d step %0d is not ((count - baseline) * gain) >>> shift, clamped",
            lane,
            $signed(
                step[lane]
            )
        );

      c_step_clamped_high :
      cover property (@(posedge clk) disable iff (!rst_n) step_valid && $signed(
          step[lane]
      ) == $signed(
          {1'b0, $past(clamp, STEP_DELAY)}
      ) && $past(
          clamp, STEP_DELAY
      ) != '0);

      c_step_clamped_low :
      cover property (@(posedge clk) disable iff (!rst_n) step_valid && $signed(
          step[lane]
      ) == -$signed(
          {1'b0, $past(clamp, STEP_DELAY)}
      ) && $past(
          clamp, STEP_DELAY
      ) != '0);

      c_tie_kept :
      cover property (@(posedge clk) disable iff (!rst_n)
          judge && judged_pass[lane] && grown_len[lane] == best_len[lane]);

      c_no_pass :
      cover property (@(posedge clk) disable iff (!rst_n) clear && !$past(
          clear
      ) && run[lane].width == '0);

      c_width_limit :
      cover property (@(posedge clk) disable iff (!rst_n) run[lane].width == '1);
    end
  endgenerate

  a_step_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid == ($past(
      step_req && unit_rst_n, STEP_DELAY
  ) && $past(
      unit_rst_n, 3
  ) && $past(
      unit_rst_n, 2
  ) && $past(
      unit_rst_n, 1
  )))
  else $error("step not %0d cycles after its request", STEP_DELAY);

endmodule

bind lx_trn_eval lx_trn_eval_chk u_lx_trn_eval_chk (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .cmp_valid    (cmp.valid),
    .cmp_last     (cmp.last),
    .cmp_lane_mask(cmp.lane_mask),
    .cmp_code     (cmp.code),
    .clear        (eval.clear),
    .code_valid   (eval.code_valid),
    .code_pass    (eval.code_pass),
    .run          (eval.run),
    .step_req     (eval.step_req),
    .count        (eval.count),
    .baseline     (eval.baseline),
    .gain         (cfg.trn.gain),
    .shift        (cfg.trn.shift),
    .clamp        (cfg.trn.clamp),
    .step_valid   (eval.step_valid),
    .step         (eval.step),
    .judge        (judge_q),
    .judged_pass  (verdict_q),
    .grown_len    (grown_len),
    .best_len     (best_len_q)
);
