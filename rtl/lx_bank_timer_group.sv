// =============================================================================
// lx_bank_timer_group.sv : counters sharing one set of gap sources
// =============================================================================

module lx_bank_timer_group
  import lx_pkg::*;
#(
    parameter int NUM_CNT = 1,
    parameter int NUM_SRC = 1,
    parameter int CNT_W   = TIM_W,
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

    // At most one counter of the group loads in a cycle
    input logic [   NUM_SRC-1:0] load_sel,
    input logic [NUM_PHASES-1:0] load_phase,
    input logic [   NUM_SRC-1:0] pend_sel,
    input logic [   NUM_CNT-1:0] load_cnt,
    input logic [   NUM_CNT-1:0] pend_cnt,

    output logic [NUM_CNT-1:0][NUM_PHASES-1:0] allowed,
    output logic [NUM_CNT-1:0]                 ready_next
);

  localparam int NOW_OFS = NUM_PHASES;
  localparam int SOON_OFS = 2 * NUM_PHASES;

  // ---------------------------------------------------------------------------
  // Selected source
  // ---------------------------------------------------------------------------
  logic [ LE_W-1:0] load_le;
  logic [ LE_W-1:0] pend_le;
  logic [CNT_W-1:0] load_value;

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
  // Phase thresholds
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] now_thr;
  logic [NUM_PHASES-1:0] soon_thr;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      now_thr[p]  = 1'b0;
      soon_thr[p] = 1'b0;
      for (int q = 0; q < NUM_PHASES; q++) begin
        now_thr[p]  = now_thr[p] | (load_phase[q] & load_le[p-q+NOW_OFS]);
        soon_thr[p] = soon_thr[p] | (load_phase[q] & load_le[p-q+SOON_OFS]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held count
  // ---------------------------------------------------------------------------
  // Only the counter that loaded last cycle reads this register, so one copy
  // serves the whole group.
  logic [     CNT_W-1:0] held_value;
  logic [NUM_PHASES-1:0] held_far;

  always_ff @(posedge clk) begin
    if (!rst_n) held_value <= '0;
    else held_value <= load_value;
  end

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++)
    held_far[p] = held_value <= CNT_W'($unsigned(p + SOON_OFS));
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic load;
  logic pend;

  assign load = |load_sel;
  assign pend = |pend_sel;

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    lx_bank_timer #(
        .CNT_W(CNT_W)
    ) u_timer (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .restart   (restart),
        .restart_ck(restart_ck),
        .load      (load && load_cnt[c]),
        .now_thr   (now_thr),
        .soon_thr  (soon_thr),
        .held_value(held_value),
        .held_far  (held_far),
        .pend      (pend && pend_cnt[c]),
        .pend_open (pend_le[NOW_OFS]),
        .allowed   (allowed[c]),
        .ready_next(ready_next[c])
    );
  end

endmodule
