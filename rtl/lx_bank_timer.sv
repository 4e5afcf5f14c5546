// =============================================================================
// lx_bank_timer.sv : one CK-resolution command timing counter
// =============================================================================

module lx_bank_timer
  import lx_pkg::*;
#(
    parameter int CNT_W = TIM_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Restart at a given count, unless the count in progress is longer
    input logic             restart,
    input logic [CNT_W-1:0] restart_ck,

    // Load of this counter, with the figures of its group
    input logic                  load,
    input logic [NUM_PHASES-1:0] now_thr,
    input logic [NUM_PHASES-1:0] soon_thr,
    input logic [     CNT_W-1:0] held_value,
    input logic [NUM_PHASES-1:0] held_far,
    input logic                  pend,
    input logic                  pend_open,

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
  logic [NUM_PHASES-1:0] now_ok;
  logic [NUM_PHASES-1:0] soon_ok;

  // ---------------------------------------------------------------------------
  // Flag update
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] far_ok;
  logic [NUM_PHASES-1:0] restart_now;
  logic [NUM_PHASES-1:0] restart_soon;
  logic [     CNT_W-1:0] held_count;
  logic [     CNT_W-1:0] restart_ahead;
  logic [     CNT_W-1:0] true_value;
  logic [     CNT_W-1:0] rest_next;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      far_ok[p]       = (rest <= CNT_W'($unsigned(p + SOON_OFS))) && (!held || held_far[p]);
      restart_now[p]  = !restart || (restart_ck <= CNT_W'($unsigned(p)));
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
      rest    <= '0;
      held    <= 1'b0;
      now_ok  <= '1;
      soon_ok <= '1;
    end else begin
      rest    <= rest_next;
      held    <= load;
      now_ok  <= soon_ok & (~{NUM_PHASES{load}} | now_thr) & restart_now;
      soon_ok <= far_ok & (~{NUM_PHASES{load}} | soon_thr) & restart_soon;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The prediction takes a pending load at the last phase, so a gap of four
  // CK or less still leaves the next cycle open.
  assign allowed    = now_ok;
  assign ready_next = soon_ok[NUM_PHASES-1] & (!pend | pend_open);

endmodule
