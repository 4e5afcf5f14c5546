// =============================================================================
// lx_trn_op_wr.sv : write FIFO data placed at WL
// =============================================================================

module lx_trn_op_wr
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import lx_trn_op_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TIM_W-1:0] wl,

    // Write FIFO command loaded into the slots this cycle
    input logic               issue,
    input logic [PHASE_W-1:0] issue_phase,

    input logic              seed_load,
    input logic [SEED_W-1:0] seed,
    input logic              flush,

    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] wrdata,
    output logic [NUM_PHASES-1:0]                   wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] wrdata_mask,

    output logic [LFSR_W-1:0] state_o,
    output logic              busy_o
);

  // Data of a command in slot p starts PHY_CMD_LEAD cycles plus p + WL CK
  // after the slot cycle. WL is at most 60, so the burst ends inside WIN_W.
  localparam int WL_MAX = 60;
  localparam int LEAD_PHASES = PHY_CMD_LEAD * NUM_PHASES;
  localparam int WIN_W = LEAD_PHASES + NUM_PHASES + WL_MAX + BURST_PHASES + 1;
  localparam int COUNT_W = PHASE_W + 1;
  localparam logic [TIM_W-1:0] WL_LIMIT = TIM_W'(WL_MAX);
  localparam logic [WIN_W-1:0] BURST_BITS = WIN_W'({BURST_PHASES{1'b1}});
  localparam logic [LFSR_W-1:0] LFSR_ONE = 1;

  // ---------------------------------------------------------------------------
  // Phase window
  // ---------------------------------------------------------------------------
  // Bit k is phase k counted from phase 0 of the slot cycle loaded now
  logic [WIN_W-1:0] window_q;
  logic [WIN_W-1:0] burst_q;
  logic [WIN_W-1:0] placed;
  logic [TIM_W-1:0] wl_used;

  assign wl_used = (wl > WL_LIMIT) ? WL_LIMIT : wl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_q <= '0;
    end else begin
      burst_q <= BURST_BITS << (LEAD_PHASES + int'(wl_used));
    end
  end

  assign placed = issue ? (burst_q << issue_phase) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) window_q <= '0;
    else window_q <= (window_q | placed) >> NUM_PHASES;
  end

  // ---------------------------------------------------------------------------
  // LFSR data
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0]                   enable;
  logic [NUM_PHASES-1:0][      LFSR_W-1:0] words;
  logic [NUM_PHASES-1:0][     COUNT_W-1:0] prior;
  logic [   COUNT_W-1:0]                   count;
  logic [    LFSR_W-1:0]                   lfsr_q;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] data;

  assign enable = window_q[NUM_PHASES-1:0];

  always_comb begin
    logic [LFSR_W-1:0] step;
    step  = lfsr_q;
    count = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      step     = lfsr_step(step);
      words[i] = step;
      prior[i] = count;
      count    = count + COUNT_W'(enable[i]);
    end
    for (int i = 0; i < NUM_PHASES; i++) begin
      data[i] = enable[i] ? words[prior[i][PHASE_W-1:0]] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_ONE;
    end else if (seed_load) begin
      lfsr_q <= (seed == '0) ? LFSR_ONE : seed;
    end else if (count != '0) begin
      lfsr_q <= words[count[PHASE_W-1:0]-1'b1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrdata    <= '0;
      wrdata_en <= '0;
    end else begin
      wrdata    <= data;
      wrdata_en <= enable;
    end
  end

  assign wrdata_mask = '0;
  assign state_o     = lfsr_q;
  assign busy_o      = (window_q != '0) || (wrdata_en != '0);

endmodule
