// =============================================================================
// lx_trn_seq_pass.sv : tracking pass steps and interval
// =============================================================================

module lx_trn_seq_pass
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Enable, interval and what starts or ends a pass
    input logic                  track_en_i,
    input logic [INTERVAL_W-1:0] interval_i,
    input logic                  change_i,
    input logic                  run_start_i,
    input logic                  run_busy_i,

    // Window bounds and the end of a step
    input logic window_start_i,
    input logic window_end_i,
    input logic step_done_i,

    output logic         active_o,
    output lx_trn_proc_e step_o,
    output logic         post_o,
    output logic         step_taken_o,
    output logic         due_o,
    output logic         pass_end_o
);

  logic                          active;
  lx_trn_proc_e                  step;
  logic                          post;
  logic                          step_taken;
  logic         [INTERVAL_W-1:0] wait_count;
  logic                          enable_seen;

  assign due_o      = track_en_i && enable_seen && !active && !run_busy_i && (wait_count == '0);
  assign pass_end_o = step_done_i && active && (step == PROC_WDQ);

  // ---------------------------------------------------------------------------
  // Pass and step
  // ---------------------------------------------------------------------------
  // A change pulse starts a pass whose first window runs every step, and a
  // run start ends a pass in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      step        <= PROC_RGATE;
      post        <= 1'b0;
      step_taken  <= 1'b0;
      enable_seen <= 1'b0;
    end else begin
      enable_seen <= track_en_i;

      if (!track_en_i) begin
        active <= 1'b0;
        post   <= 1'b0;
      end else if (change_i) begin
        active <= 1'b1;
        step   <= PROC_RGATE;
        post   <= 1'b1;
      end else if (run_start_i) begin
        active <= 1'b0;
        post   <= 1'b0;
      end else if (due_o) begin
        active <= 1'b1;
        step   <= PROC_RGATE;
        post   <= 1'b0;
      end else if (pass_end_o) begin
        active <= 1'b0;
        post   <= 1'b0;
      end else if (step_done_i && active) begin
        step <= (step == PROC_RGATE) ? PROC_RDQ : PROC_WDQ;
      end else if (window_end_i) begin
        post <= 1'b0;
      end

      if (window_start_i) step_taken <= 1'b0;
      else if (step_done_i) step_taken <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Interval, counted from the end of a pass or from the enable
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (!track_en_i || !enable_seen || pass_end_o) begin
      wait_count <= interval_i;
    end else if (!active && (wait_count != '0)) begin
      wait_count <= wait_count - 1'b1;
    end
  end

  assign active_o     = active;
  assign step_o       = step;
  assign post_o       = post;
  assign step_taken_o = step_taken;

endmodule
