// =============================================================================
// lx_sched_queue.sv : queue entries, age and dependency matrices
// =============================================================================

module lx_sched_queue
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic rst_n,

    input lx_chunk_t             stage_chunk,
    input logic      [DEPTH-1:0] stage_onehot,

    input logic              issue_valid,
    input logic [QIDX_W-1:0] issue_qidx,

    output logic      [DEPTH-1:0]            alloc,
    output logic      [DEPTH-1:0]            entry_valid,
    output lx_chunk_t [DEPTH-1:0]            entry,
    output logic      [DEPTH-1:0][DEPTH-1:0] age,
    output logic      [DEPTH-1:0][DEPTH-1:0] dep,
    output logic      [DEPTH-1:0][AGE_W-1:0] wait_count
);

  logic      [DEPTH-1:0]            valid_q;
  lx_chunk_t [DEPTH-1:0]            entry_q;
  logic      [DEPTH-1:0][DEPTH-1:0] age_q;
  logic      [DEPTH-1:0][DEPTH-1:0] dep_q;
  logic      [DEPTH-1:0][AGE_W-1:0] wait_q;
  logic      [DEPTH-1:0]            hazard;
  logic      [DEPTH-1:0]            retire;

  // ---------------------------------------------------------------------------
  // Allocation, retirement and hazard compare
  // ---------------------------------------------------------------------------
  assign alloc = stage_onehot;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      retire[i] = issue_valid && (issue_qidx == i[QIDX_W-1:0]);
    end
  end

  // The entry issuing in this cycle is left out, so no row bit can point at it
  lx_block_t stage_block;
  lx_block_t entry_block;

  always_comb begin
    stage_block = '{stage_chunk.bank, stage_chunk.row, stage_chunk.ccol[CCOL_W-1:1]};
    for (int j = 0; j < DEPTH; j++) begin
      entry_block = '{entry_q[j].bank, entry_q[j].row, entry_q[j].ccol[CCOL_W-1:1]};
      hazard[j] = valid_q[j] && !retire[j] && (entry_block == stage_block) &&
          (stage_chunk.write || entry_q[j].write);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~retire) | alloc;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (alloc[i]) entry_q[i] <= stage_chunk;
    end
  end

  // ---------------------------------------------------------------------------
  // Age and dependency matrices
  // ---------------------------------------------------------------------------
  // Row i holds the entries older than i and the entries that i waits for.
  // The column of a new entry is cleared so nothing waits on a reused index.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
      dep_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        for (int j = 0; j < DEPTH; j++) begin
          if (alloc[i]) begin
            age_q[i][j] <= valid_q[j] && !retire[j];
            dep_q[i][j] <= hazard[j];
          end else begin
            if (alloc[j]) age_q[i][j] <= 1'b0;
            if (alloc[j] || retire[j] || retire[i]) dep_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (alloc[i]) begin
          wait_q[i] <= '0;
        end else if (valid_q[i] && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + AGE_W'(1'b1);
        end
      end
    end
  end

  assign entry_valid = valid_q;
  assign entry       = entry_q;
  assign age         = age_q;
  assign dep         = dep_q;
  assign wait_count  = wait_q;

endmodule
