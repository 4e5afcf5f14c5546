// =============================================================================
// lx_bank_timer.sv : one CK-resolution command timing counter
// =============================================================================

module lx_bank_timer
  import lx_pkg::*;
#(
    parameter int NUM_SRC = 1,
    parameter int CNT_W   = 14,
    parameter int LE_W    = 16
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Restart at a given count, unless the count in progress is longer
    input logic             restart,
    input logic [CNT_W-1:0] restart_ck,

    // Per source: gap <= k, and the count one cycle after a load at phase q
    input logic [NUM_SRC-1:0][      LE_W-1:0]            src_le,
    input logic [NUM_SRC-1:0][NUM_PHASES-1:0][CNT_W-1:0] src_lat,

    input logic [   NUM_SRC-1:0] load_sel,
    input logic [NUM_PHASES-1:0] load_phase,
    input logic [   NUM_SRC-1:0] pend_sel,

    output logic [NUM_PHASES-1:0] allowed,
    output logic                  ready_next
);

  localparam int NOW_OFS = NUM_PHASES;
  localparam int SOON_OFS = 2 * NUM_PHASES;
  localparam logic [CNT_W-1:0] PHASE_CK = CNT_W'(NUM_PHASES);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // The count of the last load is kept apart for one cycle and merged into
  // the rest one cycle later, which keeps the compare off the issue path.
  logic [     CNT_W-1:0] rest;
  logic                  held;
  logic [     CNT_W-1:0] held_value;
  logic [NUM_PHASES-1:0] now_ok;
  logic [NUM_PHASES-1:0] soon_ok;

  // ---------------------------------------------------------------------------
  // Selected source
  // ---------------------------------------------------------------------------
  logic                  load;
  logic [      LE_W-1:0] load_le;
  logic [      LE_W-1:0] pend_le;
  logic [     CNT_W-1:0] load_value;

  assign load = |load_sel;

  always_comb begin
    load_le    = '0;
    pend_le    = '0;
    load_value = '0;
    for (int s = 0; s < NUM_SRC; s++) begin
      if (load_sel[s]) load_le = load_le | src_le[s];
      if (pend_sel[s]) pend_le = pend_le | src_le[s];
      for (int q = 0; q < NUM_PHASES; q++) begin
        if (load_sel[s] && load_phase[q]) load_value = load_value | src_lat[s][q];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flag update
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] now_thr;
  logic [NUM_PHASES-1:0] soon_thr;
  logic [NUM_PHASES-1:0] far_ok;
  logic [NUM_PHASES-1:0] restart_now;
  logic [NUM_PHASES-1:0] restart_soon;
  logic [     CNT_W-1:0] held_count;
  logic [     CNT_W-1:0] restart_ahead;
  logic [     CNT_W-1:0] true_value;
  logic [     CNT_W-1:0] rest_next;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      now_thr[p]  = 1'b0;
      soon_thr[p] = 1'b0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        now_thr[p]  = now_thr[p] | (load_phase[q] & load_le[p-q+NOW_OFS]);
        soon_thr[p] = soon_thr[p] | (load_phase[q] & load_le[p-q+SOON_OFS]);
      end
      far_ok[p] = (rest <= CNT_W'($unsigned(p + SOON_OFS))) &&
          (!held || held_value <= CNT_W'($unsigned(p + SOON_OFS)));
      restart_now[p] = !restart || (restart_ck <= CNT_W'($unsigned(p)));
      restart_soon[p] = !restart || (restart_ck <= CNT_W'($unsigned(p + NOW_OFS)));
    end
  end

  // The restart joins the merge as a count one cycle early, so the longer of
  // it and the count in progress is kept
  assign held_count    = held ? held_value : '0;
  assign restart_ahead = restart ? restart_ck + PHASE_CK : '0;

  always_comb begin
    if (held_count >= rest && held_count >= restart_ahead) true_value = held_count;
    else if (rest >= restart_ahead) true_value = rest;
    else true_value = restart_ahead;
  end

  assign rest_next = (true_value > PHASE_CK) ? true_value - PHASE_CK : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rest       <= '0;
      held       <= 1'b0;
      held_value <= '0;
      now_ok     <= '1;
      soon_ok    <= '1;
    end else begin
      rest       <= rest_next;
      held       <= load;
      held_value <= load_value;
      now_ok     <= soon_ok & (~{NUM_PHASES{load}} | now_thr) & restart_now;
      soon_ok    <= far_ok & (~{NUM_PHASES{load}} | soon_thr) & restart_soon;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The prediction takes a pending load at the last phase, so a gap of four
  // CK or less still leaves the next cycle open.
  assign allowed    = now_ok;
  assign ready_next = soon_ok[NUM_PHASES-1] & (~|pend_sel | pend_le[NOW_OFS]);

endmodule
