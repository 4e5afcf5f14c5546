// =============================================================================
// lx_trn_seq_drift.sv : running sums and per-point snapshots
// =============================================================================

module lx_trn_seq_drift
  import lx_pkg::*;
  import lx_trn_pkg::*;
#(
    parameter int DELTA_W  = CODE_W + 1,
    parameter int OFFSET_W = SUM_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Point changes and runs
    input logic [POINT_W-1:0] point_i,
    input logic               change_i,
    input logic               run_start_i,

    // End of a read-side tracking step, with its sum index
    input logic                              step_end_i,
    input logic                              sum_idx_i,
    input logic [NUM_LANES-1:0]              step_pass_i,
    input logic [NUM_LANES-1:0][DELTA_W-1:0] step_delta_i,

    // Two's complement values, one per lane
    output logic [NUM_LANES-1:0][NUM_SUMS-1:0][SUM_W-1:0] sum_o,
    output logic [NUM_LANES-1:0][OFFSET_W-1:0]            offset_o
);

  localparam int WIDE_W = SUM_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  localparam wide_t SUM_HIGH = wide_t'(2 ** (SUM_W - 1) - 1);
  localparam wide_t SUM_LOW = -wide_t'(2 ** (SUM_W - 1));

  function automatic logic [SUM_W-1:0] saturate(wide_t value);
    if (value > SUM_HIGH) return SUM_HIGH[SUM_W-1:0];
    if (value < SUM_LOW) return SUM_LOW[SUM_W-1:0];
    return unsigned'(value[SUM_W-1:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Own point and snapshots
  // ---------------------------------------------------------------------------
  logic [   POINT_W-1:0]                                         own_point;
  logic [NUM_POINTS-1:0]                                         snap_valid;
  logic [NUM_POINTS-1:0][NUM_LANES-1:0][NUM_SUMS-1:0][SUM_W-1:0] snap;
  logic [ NUM_LANES-1:0][ NUM_SUMS-1:0][   SUM_W-1:0]            sum;
  logic                                                          moved;

  assign moved = change_i && (point_i != own_point);

  // The point is sampled throughout reset, so the engine leaves reset on the
  // point that runs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_point  <= point_i;
      snap_valid <= '0;
      snap       <= '0;
    end else if (moved) begin
      own_point             <= point_i;
      snap_valid[own_point] <= 1'b1;
      snap[own_point]       <= sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Running sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum <= '0;
    end else if (step_end_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (step_pass_i[lane]) begin
          sum[lane][sum_idx_i] <= saturate(
              wide_t'(signed'(sum[lane][sum_idx_i])) + wide_t'(signed'(step_delta_i[lane])));
        end
      end
    end
  end

  assign sum_o = sum;

  // ---------------------------------------------------------------------------
  // Offset of the first read-side steps at a new point
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0][NUM_SUMS-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (run_start_i) begin
      pending <= '0;
    end else if (moved) begin
      pending <= '1;
    end else if (step_end_i) begin
      for (int lane = 0; lane < NUM_LANES; lane++) pending[lane][sum_idx_i] <= 1'b0;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pending[lane][sum_idx_i] && snap_valid[own_point]) begin
        offset_o[lane] = unsigned'(OFFSET_W'(signed'(sum[lane][sum_idx_i]))
                                   - OFFSET_W'(signed'(snap[own_point][lane][sum_idx_i])));
      end else begin
        offset_o[lane] = '0;
      end
    end
  end

endmodule
