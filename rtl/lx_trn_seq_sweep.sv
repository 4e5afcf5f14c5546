// =============================================================================
// lx_trn_seq_sweep.sv : sweep positions, lane masks and judged codes
// =============================================================================

module lx_trn_seq_sweep
  import lx_pkg::*;
  import lx_trn_pkg::*;
#(
    parameter int OFFSET_W = SUM_W + 1,
    parameter int LEFT_W   = CODE_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Range of the kind in progress
    input logic                    track_i,
    input logic [      CODE_W-1:0] first_i,
    input logic [      CODE_W-1:0] last_i,
    input logic [SWEEP_STEP_W-1:0] step_i,
    input logic [      CODE_W-1:0] span_i,

    // Run start code, and tracking centre from the codes read and the drift
    input  logic                               load_i,
    input  logic [   CODE_W-1:0]               resume_i,
    input  logic                               centre_i,
    input  logic [NUM_LANES-1:0][  CODE_W-1:0] codes_i,
    input  logic [NUM_LANES-1:0][OFFSET_W-1:0] offset_i,
    output logic [NUM_LANES-1:0][  CODE_W-1:0] centre_o,
    input  logic                               span_start_i,

    // Progress
    input  logic                             skip_i,
    input  logic                             issued_i,
    input  logic                             judged_i,
    output logic [NUM_LANES-1:0][CODE_W-1:0] code_o,
    output logic [NUM_LANES-1:0][CODE_W-1:0] code_next_o,
    output logic [NUM_LANES-1:0]             mask_o,
    output logic [NUM_LANES-1:0]             mask_next_o,
    output logic                             more_o,
    output logic                             more_next_o,
    output logic                             settled_o
);

  localparam int POS_W = CODE_W + 3;

  typedef logic signed [POS_W-1:0] pos_t;

  localparam pos_t CODE_MAX = pos_t'(2 ** CODE_W - 1);

  pos_t [NUM_LANES-1:0]             position;
  pos_t [NUM_LANES-1:0]             position_next;
  logic [NUM_LANES-1:0][CODE_W-1:0] centre;
  logic [   LEFT_W-1:0]             remaining;
  logic [   LEFT_W-1:0]             remaining_next;
  logic [   LEFT_W-1:0]             launched;
  logic [   LEFT_W-1:0]             judged;
  pos_t                             range_first;
  pos_t                             range_last;
  pos_t                             advance;

  function automatic logic in_range(pos_t value, pos_t low, pos_t high);
    return (value >= low) && (value <= high) && (value <= CODE_MAX);
  endfunction

  assign range_first = pos_t'({1'b0, first_i});
  assign range_last = pos_t'({1'b0, last_i});
  assign advance = track_i ? pos_t'(1) : pos_t'({1'b0, (step_i == '0) ? SWEEP_STEP_W'(1) : step_i});
  assign remaining_next = (remaining == '0) ? '0 : remaining - 1'b1;

  // ---------------------------------------------------------------------------
  // Lane masks and end of the sweep
  // ---------------------------------------------------------------------------
  // A run tests one code on both lanes up to LAST. A tracking sweep moves each
  // lane around its own centre and leaves out a lane whose code is outside the
  // range.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      position_next[lane] = position[lane] + advance;
      code_o[lane]        = unsigned'(position[lane][CODE_W-1:0]);
      code_next_o[lane]   = unsigned'(position_next[lane][CODE_W-1:0]);
      mask_o[lane]        = in_range(position[lane], range_first, range_last);
      mask_next_o[lane]   = in_range(position_next[lane], range_first, range_last);
    end
    if (track_i) begin
      more_o      = remaining != '0;
      more_next_o = remaining_next != '0;
    end else begin
      more_o      = mask_o[0];
      more_next_o = mask_next_o[0];
      mask_o      = '1;
      mask_next_o = '1;
    end
  end

  assign settled_o = judged == launched;

  // ---------------------------------------------------------------------------
  // Tracking centre
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      centre <= '0;
    end else if (centre_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        pos_t value;
        value = pos_t'({1'b0, codes_i[lane]}) + pos_t'(signed'(offset_i[lane]));
        if (value > range_last) value = range_last;
        if (value < range_first) value = range_first;
        centre[lane] <= unsigned'(value[CODE_W-1:0]);
      end
    end
  end

  assign centre_o = centre;

  // ---------------------------------------------------------------------------
  // Position and counts
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position  <= '0;
      remaining <= '0;
      launched  <= '0;
      judged    <= '0;
    end else begin
      if (load_i) begin
        for (int lane = 0; lane < NUM_LANES; lane++) position[lane] <= pos_t'({1'b0, resume_i});
      end else if (span_start_i) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          position[lane] <= pos_t'({1'b0, centre[lane]}) - pos_t'({1'b0, span_i});
        end
        remaining <= LEFT_W'({span_i, 1'b1});
      end else if (skip_i || issued_i) begin
        position  <= position_next;
        remaining <= remaining_next;
      end

      if (load_i || span_start_i) launched <= '0;
      else if (issued_i) launched <= launched + 1'b1;

      if (load_i || span_start_i) judged <= '0;
      else if (judged_i) judged <= judged + 1'b1;
    end
  end

endmodule
