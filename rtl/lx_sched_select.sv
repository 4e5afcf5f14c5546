// =============================================================================
// lx_sched_select.sv : per-bank candidate select stage
// =============================================================================

module lx_sched_select
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = QDEPTH,
    parameter int BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,

    input logic      [BANKS-1:0][DEPTH-1:0] winner,
    input logic      [DEPTH-1:0]            entry_valid,
    input lx_chunk_t [DEPTH-1:0]            entry,
    input lx_rank_t  [DEPTH-1:0]            rank,

    input logic              issue_valid,
    input logic [QIDX_W-1:0] issue_qidx,
    input logic              aged_read,
    input logic              aged_write,

    input logic [NUM_BANKS-1:0]                open_valid,
    input logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,

    output logic     [NUM_BANKS-1:0] cand_valid,
    output lx_cand_t [NUM_BANKS-1:0] best
);

  localparam int CAND_W = $bits(lx_cand_t);
  localparam int IDX_W = $clog2(DEPTH);

  // ---------------------------------------------------------------------------
  // Field select
  // ---------------------------------------------------------------------------
  lx_cand_t [DEPTH-1:0] field;
  lx_cand_t [BANKS-1:0] pick;
  logic     [BANKS-1:0] live;
  logic     [BANKS-1:0] keep;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      field[i] = '{
          qidx: i[QIDX_W-1:0],
          rank: RANK_W'(rank[i]),
          write: entry[i].write,
          row: entry[i].row,
          ccol: entry[i].ccol,
          bl32: entry[i].bl32,
          masked: entry[i].masked,
          port: entry[i].port,
          slot: entry[i].slot
      };
    end
  end

  // One wide OR per field bit, as the winner is one-hot
  logic [CAND_W-1:0][DEPTH-1:0] field_bits;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < CAND_W; k++) field_bits[k][i] = field[i][k];
    end

    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < CAND_W; k++) pick[b][k] = |(winner[b] & field_bits[k]);
      live[b] = |(winner[b] & entry_valid);

      // A winner whose column command is decided now must not be shown again
      keep[b] = live[b] && !(issue_valid && (issue_qidx == pick[b].qidx));
    end
  end

  // ---------------------------------------------------------------------------
  // Kept candidates
  // ---------------------------------------------------------------------------
  // A candidate is kept while its bank is closed or open on its row, until its
  // column command. Otherwise a winner that follows a toggling urgency makes
  // the bank precharge and activate for each entry in turn without end.
  //
  // While the oldest aged entry holds the mode, a candidate of the other
  // direction is not kept. Its column command waits for a turnaround gap that
  // the stream on the other banks may never leave, and a kept one would block
  // the aged entry's bank for that long.
  lx_cand_t [BANKS-1:0] best_q;
  logic     [BANKS-1:0] valid_q;
  logic     [BANKS-1:0] hold;
  lx_cand_t [BANKS-1:0] held;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      hold[b] = valid_q[b] && !(issue_valid && (issue_qidx == best_q[b].qidx)) &&
          !(best_q[b].write ? aged_read : aged_write) &&
          (!open_valid[b] || (open_row[b] == best_q[b].row));
      held[b] = best_q[b];
      held[b].rank = RANK_W'(rank[best_q[b].qidx[IDX_W-1:0]]);
    end
  end

  // ---------------------------------------------------------------------------
  // Candidate registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= hold | keep;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      best_q[b] <= hold[b] ? held[b] : pick[b];
    end
  end

  always_comb begin
    cand_valid = '0;
    best       = '0;
    for (int b = 0; b < BANKS; b++) begin
      cand_valid[b] = valid_q[b];
      best[b]       = best_q[b];
    end
  end

endmodule
