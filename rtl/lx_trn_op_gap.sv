// =============================================================================
// lx_trn_op_gap.sv : timing rules of the engine's own commands
// =============================================================================

module lx_trn_op_gap
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import lx_trn_op_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [     TIM_W-1:0] rl,
    input logic [     TIM_W-1:0] wl,
    input logic [     TIM_W-1:0] t_ccd,
    input logic [     TIM_W-1:0] t_wtr,
    input logic [     TIM_W-1:0] t_rtw,
    input logic [     TIM_W-1:0] t_mrw,
    input logic [     TIM_W-1:0] t_mrr,
    input logic [     TIM_W-1:0] t_mpc,
    input logic [     TIM_W-1:0] t_cbt,
    input logic [OSC_TIME_W-1:0] t_osc,

    // Class of the next command, its slot this cycle, and its issue
    input  lx_trn_cls_e               cls,
    output logic                      ready,
    output logic        [PHASE_W-1:0] phase,
    input  logic                      issue,

    // No rule of an earlier command holds back any command
    output logic free
);

  localparam int WIDE_W = GAP_W + 1;
  localparam logic [GAP_W-1:0] CA_LONG = GAP_W'(4);
  localparam logic [GAP_W-1:0] CA_SHORT = GAP_W'(2);
  localparam logic [GAP_W-1:0] BURST_CK = GAP_W'(unsigned'(BURST_PHASES));
  localparam logic [WIDE_W-1:0] SLOT_CK = WIDE_W'(NUM_PHASES);

  function automatic logic [GAP_W-1:0] max2(logic [GAP_W-1:0] a, logic [GAP_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Turnarounds
  // ---------------------------------------------------------------------------
  logic [ GAP_W-1:0] mrw_ck;
  logic [ GAP_W-1:0] mrr_ck;
  logic [ GAP_W-1:0] mpc_ck;
  logic [ GAP_W-1:0] cbt_ck;
  logic [ GAP_W-1:0] osc_ck;
  logic [ GAP_W-1:0] ccd_ck;
  logic [ GAP_W-1:0] rd_to_wr_ck;
  logic [ GAP_W-1:0] wr_to_rd_ck;
  logic [WIDE_W-1:0] rd_to_wr_sum;

  // A read to write gap below zero is no rule at all
  assign rd_to_wr_sum = WIDE_W'(rl) + WIDE_W'(BURST_CK) + WIDE_W'(t_rtw) - WIDE_W'(wl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mrw_ck      <= '0;
      mrr_ck      <= '0;
      mpc_ck      <= '0;
      cbt_ck      <= '0;
      osc_ck      <= '0;
      ccd_ck      <= '0;
      rd_to_wr_ck <= '0;
      wr_to_rd_ck <= '0;
    end else begin
      mrw_ck      <= GAP_W'(t_mrw);
      mrr_ck      <= GAP_W'(t_mrr);
      mpc_ck      <= GAP_W'(t_mpc);
      cbt_ck      <= GAP_W'(t_cbt);
      osc_ck      <= GAP_W'(t_osc);
      ccd_ck      <= GAP_W'(t_ccd);
      rd_to_wr_ck <= rd_to_wr_sum[WIDE_W-1] ? '0 : rd_to_wr_sum[GAP_W-1:0];
      wr_to_rd_ck <= GAP_W'(wl) + BURST_CK + GAP_W'(t_wtr);
    end
  end

  // ---------------------------------------------------------------------------
  // Rule table
  // ---------------------------------------------------------------------------
  // Row is the earlier command, column the later one. Every entry is at least
  // the CA time of the earlier command, so CA times never overlap.
  logic [NUM_CLS-1:0][NUM_TARGETS-1:0][GAP_W-1:0] rule;
  logic [NUM_CLS-1:0][NUM_TARGETS-1:0][GAP_W-1:0] rule_q;

  always_comb begin
    // MRW to any command
    for (int t = 0; t < NUM_TARGETS; t++) rule[CLS_MRW][t] = max2(mrw_ck, CA_LONG);

    // MRR counts as a BL16 read
    rule[CLS_MRR][CLS_MRW] = max2(mrr_ck, CA_LONG);
    rule[CLS_MRR][CLS_MRR] = max2(max2(mrr_ck, ccd_ck), CA_LONG);
    rule[CLS_MRR][CLS_RD]  = max2(max2(mrr_ck, ccd_ck), CA_LONG);
    rule[CLS_MRR][CLS_WR]  = max2(max2(mrr_ck, rd_to_wr_ck), max2(ccd_ck, CA_LONG));
    rule[CLS_MRR][CLS_OSC] = max2(mrr_ck, CA_LONG);
    rule[CLS_MRR][CLS_CBT] = max2(max2(mrr_ck, ccd_ck), CA_LONG);
    rule[CLS_MRR][TGT_ANY] = max2(max2(mrr_ck, ccd_ck), max2(rd_to_wr_ck, CA_LONG));

    // Read DQ calibration and read FIFO
    rule[CLS_RD][CLS_MRW]  = max2(mpc_ck, CA_LONG);
    rule[CLS_RD][CLS_MRR]  = max2(ccd_ck, CA_LONG);
    rule[CLS_RD][CLS_RD]   = max2(ccd_ck, CA_LONG);
    rule[CLS_RD][CLS_WR]   = max2(max2(rd_to_wr_ck, ccd_ck), CA_LONG);
    rule[CLS_RD][CLS_OSC]  = max2(mpc_ck, CA_LONG);
    rule[CLS_RD][CLS_CBT]  = max2(max2(mpc_ck, ccd_ck), CA_LONG);
    rule[CLS_RD][TGT_ANY]  = max2(max2(mpc_ck, ccd_ck), max2(rd_to_wr_ck, CA_LONG));

    // Write FIFO
    rule[CLS_WR][CLS_MRW]  = max2(mpc_ck, CA_LONG);
    rule[CLS_WR][CLS_MRR]  = max2(wr_to_rd_ck, CA_LONG);
    rule[CLS_WR][CLS_RD]   = max2(wr_to_rd_ck, CA_LONG);
    rule[CLS_WR][CLS_WR]   = max2(ccd_ck, CA_LONG);
    rule[CLS_WR][CLS_OSC]  = max2(mpc_ck, CA_LONG);
    rule[CLS_WR][CLS_CBT]  = max2(max2(mpc_ck, wr_to_rd_ck), CA_LONG);
    rule[CLS_WR][TGT_ANY]  = max2(max2(mpc_ck, wr_to_rd_ck), max2(ccd_ck, CA_LONG));

    // Oscillator start
    rule[CLS_OSC][CLS_MRW] = max2(mpc_ck, CA_LONG);
    rule[CLS_OSC][CLS_MRR] = max2(osc_ck, CA_LONG);
    rule[CLS_OSC][CLS_RD]  = max2(mpc_ck, CA_LONG);
    rule[CLS_OSC][CLS_WR]  = max2(mpc_ck, CA_LONG);
    rule[CLS_OSC][CLS_OSC] = max2(mpc_ck, CA_LONG);
    rule[CLS_OSC][CLS_CBT] = max2(mpc_ck, CA_LONG);
    rule[CLS_OSC][TGT_ANY] = max2(max2(mpc_ck, osc_ck), CA_LONG);

    // CBT counts as a BL16 read
    rule[CLS_CBT][CLS_MRW] = max2(cbt_ck, CA_SHORT);
    rule[CLS_CBT][CLS_MRR] = max2(ccd_ck, CA_SHORT);
    rule[CLS_CBT][CLS_RD]  = max2(ccd_ck, CA_SHORT);
    rule[CLS_CBT][CLS_WR]  = max2(max2(rd_to_wr_ck, ccd_ck), CA_SHORT);
    rule[CLS_CBT][CLS_OSC] = CA_SHORT;
    rule[CLS_CBT][CLS_CBT] = max2(max2(cbt_ck, ccd_ck), CA_SHORT);
    rule[CLS_CBT][TGT_ANY] = max2(max2(cbt_ck, ccd_ck), max2(rd_to_wr_ck, CA_SHORT));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rule_q <= '0;
    else rule_q <= rule;
  end

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------
  // Wait t counts CK from phase 0 of the slot cycle being loaded until target
  // t is allowed. A command in slot p allows a target from CK p + gap of this
  // slot cycle, which is p + gap - 4 CK into the next one.
  //
  // The class and its row of rules are registered, so a command issues only
  // in the second cycle of its class. Every gap between two classes is longer
  // than seven CK, so the extra cycle never delays a command.
  //
  // The row is kept less one slot cycle, signed, so that the issue only adds
  // its phase.
  logic        [NUM_TARGETS-1:0][ GAP_W-1:0] wait_q;
  lx_trn_cls_e                               cls_q;
  logic        [NUM_TARGETS-1:0][WIDE_W-1:0] row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cls_q <= CLS_MRW;
      row_q <= '0;
    end else begin
      cls_q <= cls;
      for (int t = 0; t < NUM_TARGETS; t++) row_q[t] <= WIDE_W'(rule_q[cls][t]) - SLOT_CK;
    end
  end

  assign ready = (cls_q == cls) && (wait_q[cls_q] < SLOT_CK[GAP_W-1:0]);
  assign phase = wait_q[cls_q][PHASE_W-1:0];
  assign free  = wait_q[TGT_ANY] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TARGETS; t++) begin
        logic [WIDE_W-1:0] aged;
        logic [WIDE_W-1:0] fresh;
        aged  = (WIDE_W'(wait_q[t]) > SLOT_CK) ? WIDE_W'(wait_q[t]) - SLOT_CK : '0;
        fresh = row_q[t] + WIDE_W'(phase);
        if (fresh[WIDE_W-1]) fresh = '0;
        if (issue && fresh > aged) wait_q[t] <= fresh[GAP_W-1:0];
        else wait_q[t] <= aged[GAP_W-1:0];
      end
    end
  end

endmodule
