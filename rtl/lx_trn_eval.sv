// =============================================================================
// lx_trn_eval.sv : per-lane compare, passing runs and tracking step
// =============================================================================

module lx_trn_eval
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_trn_cfg_if.dst   cfg,
    lx_trn_cmp_if.eval  cmp,
    lx_trn_eval_if.eval eval
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // A sweep holds up to 256 codes, one more than WIDTH can show
  localparam int LEN_W = CODE_W + 1;
  localparam logic [LEN_W-1:0] LEN_ONE = LEN_W'(1);
  localparam logic [LEN_W-1:0] LEN_MAX = '1;
  localparam logic [LEN_W-1:0] WIDTH_MAX = LEN_W'(2 ** RUN_W - 1);

  localparam int DIFF_W = OSC_W + 1;
  localparam int PROD_W = DIFF_W + GAIN_W;
  localparam logic [REPEAT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Passes needed per code
  // ---------------------------------------------------------------------------
  // Zero is taken as one, and more passes than repeats as the repeats
  logic [REPEAT_W-1:0] repeats;
  logic [REPEAT_W-1:0] passes;
  logic [REPEAT_W-1:0] need_q;

  assign repeats = (cfg.trn.repeats == '0) ? REPEAT_W'(1) : cfg.trn.repeats;
  assign passes  = (cfg.trn.passes == '0) ? REPEAT_W'(1) : cfg.trn.passes;

  always_ff @(posedge clk) begin
    if (!rst_n) need_q <= REPEAT_W'(1);
    else need_q <= (passes > repeats) ? repeats : passes;
  end

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  logic                             burst_valid_q;
  logic                             burst_first_q;
  logic                             burst_last_q;
  logic [NUM_LANES-1:0]             burst_mask_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] burst_code_q;
  logic [NUM_LANES-1:0]             burst_ok_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_q <= 1'b0;
      burst_first_q <= 1'b0;
      burst_last_q  <= 1'b0;
      burst_mask_q  <= '0;
      burst_code_q  <= '0;
      burst_ok_q    <= '0;
    end else begin
      burst_valid_q <= cmp.valid;
      burst_first_q <= cmp.first;
      burst_last_q  <= cmp.last;
      burst_mask_q  <= cmp.lane_mask;
      burst_code_q  <= cmp.code;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        burst_ok_q[lane] <= cmp.timely
            && (((cmp.data[lane] ^ cmp.expected[lane]) & cmp.care[lane]) == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Passes per code
  // ---------------------------------------------------------------------------
  // A clear drops every burst already compared, so a sweep starts clean even
  // with returns of the previous one in flight.
  logic [NUM_LANES-1:0][REPEAT_W-1:0] count_q;
  logic [NUM_LANES-1:0][REPEAT_W-1:0] count_now;
  logic                               judge_q;
  logic [NUM_LANES-1:0]               verdict_q;
  logic [NUM_LANES-1:0]               tested_q;
  logic [NUM_LANES-1:0][  CODE_W-1:0] judged_code_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      count_now[lane] = burst_first_q ? '0 : count_q[lane];
      if (burst_ok_q[lane] && count_now[lane] != COUNT_MAX) count_now[lane] += 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || eval.clear) begin
      count_q       <= '0;
      judge_q       <= 1'b0;
      verdict_q     <= '0;
      tested_q      <= '0;
      judged_code_q <= '0;
    end else begin
      judge_q <= burst_valid_q && burst_last_q;
      if (burst_valid_q) count_q <= count_now;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        verdict_q[lane] <= burst_mask_q[lane] && (count_now[lane] >= need_q);
      end
      tested_q      <= burst_mask_q;
      judged_code_q <= burst_code_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Longest passing run
  // ---------------------------------------------------------------------------
  // Codes rise through a sweep. A run replaces the best one only when it is
  // strictly longer, so the first of two equal runs is kept. A code not tested
  // on a lane leaves that lane's runs as they are.
  logic [NUM_LANES-1:0]             in_run_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] run_first_q;
  logic [NUM_LANES-1:0][ LEN_W-1:0] run_len_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] best_first_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] best_last_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] best_centre_q;
  logic [NUM_LANES-1:0][ LEN_W-1:0] best_len_q;
  logic                             code_valid_q;
  logic [NUM_LANES-1:0]             code_pass_q;

  logic [NUM_LANES-1:0][CODE_W-1:0] grown_first;
  logic [NUM_LANES-1:0][ LEN_W-1:0] grown_len;
  logic [NUM_LANES-1:0][  CODE_W:0] grown_sum;
  logic [NUM_LANES-1:0]             longer;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      grown_first[lane] = in_run_q[lane] ? run_first_q[lane] : judged_code_q[lane];
      if (!in_run_q[lane]) grown_len[lane] = LEN_ONE;
      else if (run_len_q[lane] == LEN_MAX) grown_len[lane] = LEN_MAX;
      else grown_len[lane] = run_len_q[lane] + 1'b1;
      grown_sum[lane] = {1'b0, grown_first[lane]} + {1'b0, judged_code_q[lane]};
      longer[lane]    = grown_len[lane] > best_len_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || eval.clear) begin
      in_run_q      <= '0;
      run_first_q   <= '0;
      run_len_q     <= '0;
      best_first_q  <= '0;
      best_last_q   <= '0;
      best_centre_q <= '0;
      best_len_q    <= '0;
      code_valid_q  <= 1'b0;
      code_pass_q   <= '0;
    end else begin
      code_valid_q <= judge_q;
      code_pass_q  <= judge_q ? verdict_q : '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (judge_q && tested_q[lane]) begin
          in_run_q[lane] <= verdict_q[lane];
          if (verdict_q[lane]) begin
            run_first_q[lane] <= grown_first[lane];
            run_len_q[lane]   <= grown_len[lane];
            if (longer[lane]) begin
              best_first_q[lane]  <= grown_first[lane];
              best_last_q[lane]   <= judged_code_q[lane];
              best_centre_q[lane] <= grown_sum[lane][CODE_W:1];
              best_len_q[lane]    <= grown_len[lane];
            end
          end
        end
      end
    end
  end

  assign eval.code_valid = code_valid_q;
  assign eval.code_pass  = code_pass_q;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      eval.run[lane].first = best_first_q[lane];
      eval.run[lane].last = best_last_q[lane];
      eval.run[lane].centre = best_centre_q[lane];
      eval.run[lane].width  = (best_len_q[lane] > WIDTH_MAX) ? RUN_W'(WIDTH_MAX)
                                                             : best_len_q[lane][RUN_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking step
  // ---------------------------------------------------------------------------
  // ((count - baseline) * gain) >>> shift at full width, limited to the clamp.
  // The multiply has a stage of its own, with registers on both sides.
  logic                                     diff_valid_q;
  logic signed [   DIFF_W-1:0]              diff_q          [NUM_LANES];
  logic signed [   GAIN_W-1:0]              gain_q;
  logic        [  SHIFT_W-1:0]              diff_shift_q;
  logic        [  CLAMP_W-1:0]              diff_clamp_q;

  logic                                     prod_valid_q;
  logic signed [   PROD_W-1:0]              prod_q          [NUM_LANES];
  logic        [  SHIFT_W-1:0]              prod_shift_q;
  logic        [  CLAMP_W-1:0]              prod_clamp_q;

  logic                                     shifted_valid_q;
  logic signed [   PROD_W-1:0]              shifted_q       [NUM_LANES];
  logic        [  CLAMP_W-1:0]              shifted_clamp_q;

  logic                                     step_valid_q;
  logic        [NUM_LANES-1:0][TSTEP_W-1:0] step_q;

  logic signed [   PROD_W-1:0]              limit_high;
  logic signed [   PROD_W-1:0]              limit_low;

  assign limit_high = $signed(PROD_W'(shifted_clamp_q));
  assign limit_low  = -limit_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_q    <= 1'b0;
      prod_valid_q    <= 1'b0;
      shifted_valid_q <= 1'b0;
      step_valid_q    <= 1'b0;
    end else begin
      diff_valid_q    <= eval.step_req;
      prod_valid_q    <= diff_valid_q;
      shifted_valid_q <= prod_valid_q;
      step_valid_q    <= shifted_valid_q;
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    if (eval.step_req) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        diff_q[lane] <= $signed({1'b0, eval.count[lane]}) - $signed({1'b0, eval.baseline[lane]});
      end
      gain_q       <= cfg.trn.gain;
      diff_shift_q <= cfg.trn.shift;
      diff_clamp_q <= cfg.trn.clamp;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) prod_q[lane] <= diff_q[lane] * DIFF_W'(gain_q);
    prod_shift_q <= diff_shift_q;
    prod_clamp_q <= diff_clamp_q;
  end

  // Shift
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) shifted_q[lane] <= prod_q[lane] >>> prod_shift_q;
    shifted_clamp_q <= prod_clamp_q;
  end

  // Clamp
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (shifted_q[lane] > limit_high) step_q[lane] <= TSTEP_W'(unsigned'(limit_high));
      else if (shifted_q[lane] < limit_low) step_q[lane] <= TSTEP_W'(unsigned'(limit_low));
      else step_q[lane] <= TSTEP_W'(unsigned'(shifted_q[lane]));
    end
  end

  assign eval.step_valid = step_valid_q;
  assign eval.step       = step_q;

endmodule
