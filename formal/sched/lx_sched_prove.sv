// =============================================================================
// lx_sched_prove.sv : queue ordering proof harness for lx_sched
// =============================================================================

// -----------------------------------------------------------------------------
// Shadow queue and proved properties, bound into lx_sched
// -----------------------------------------------------------------------------
module lx_sched_prove
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int BANKS = 2,
    parameter int IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic      [NUM_REQ-1:0] req_valid,
    input logic      [NUM_REQ-1:0] req_ready,
    input lx_chunk_t [NUM_REQ-1:0] req_chunk,

    input logic             stage_valid,
    input logic [DEPTH-1:0] stage_onehot,

    input logic              issue_valid,
    input logic [QIDX_W-1:0] issue_qidx,

    input logic     [NUM_BANKS-1:0] cand_valid,
    input lx_cand_t [NUM_BANKS-1:0] best,

    input logic [DEPTH-1:0]            entry_valid,
    input logic [DEPTH-1:0][DEPTH-1:0] dep
);

  // ---------------------------------------------------------------------------
  // Initial state
  // ---------------------------------------------------------------------------
  // The unit's reset is its own flop, which starts low like the input reset
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Accepted chunk
  // ---------------------------------------------------------------------------
  logic      taken;
  lx_block_t taken_block;
  logic      taken_write;
  logic      pend_valid;
  lx_block_t pend_block;
  logic      pend_write;

  always_comb begin
    taken       = 1'b0;
    taken_block = '0;
    taken_write = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_valid[r] && req_ready[r]) begin
        taken       = 1'b1;
        taken_block = '{req_chunk[r].bank, req_chunk[r].row, req_chunk[r].ccol[CCOL_W-1:1]};
        taken_write = r[0];
      end
    end
  end

  logic [IDX_W-1:0] stage_idx;

  always_comb begin
    stage_idx = '0;
    for (int k = 0; k < DEPTH; k++) begin
      if (stage_onehot[k]) stage_idx = k[IDX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else begin
      pend_valid <= taken;
    end
    pend_block <= taken_block;
    pend_write <= taken_write;
  end

  // ---------------------------------------------------------------------------
  // Shadow queue in admission order
  // ---------------------------------------------------------------------------
  logic      [DEPTH-1:0]            shadow_valid;
  lx_block_t [DEPTH-1:0]            shadow_block;
  logic      [DEPTH-1:0]            shadow_write;
  logic      [DEPTH-1:0][DEPTH-1:0] shadow_older;
  logic      [DEPTH-1:0]            leaving;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      leaving[k] = issue_valid && (issue_qidx == k[QIDX_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_older <= '0;
    end else begin
      shadow_valid <= shadow_valid & ~leaving;
      if (stage_valid) begin
        shadow_valid[stage_idx] <= 1'b1;
        for (int k = 0; k < DEPTH; k++) begin
          shadow_older[stage_idx][k] <= shadow_valid[k] && !leaving[k];
          shadow_older[k][stage_idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      shadow_block[stage_idx] <= pend_block;
      shadow_write[stage_idx] <= pend_write;
    end
  end

  // Entry q may issue now without passing an older overlapping entry
  function automatic logic in_order(logic [QIDX_W-1:0] q);
    logic ok;
    ok = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (q == e[QIDX_W-1:0]) begin
        ok = shadow_valid[e];
        for (int k = 0; k < DEPTH; k++) begin
          if (shadow_valid[k] && shadow_older[e][k] && (shadow_block[k] == shadow_block[e]) &&
              (shadow_write[k] || shadow_write[e])) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Candidate fields match the chunk admitted into its entry
  function automatic logic same_chunk(int b, lx_cand_t cand);
    logic ok;
    ok = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (cand.qidx == e[QIDX_W-1:0]) begin
        ok = (shadow_block[e] == lx_block_t'({b[BANK_W-1:0], cand.row, cand.ccol[CCOL_W-1:1]})) &&
            (shadow_write[e] == cand.write);
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic dep_ok;

  always_comb begin
    dep_ok = 1'b1;
    for (int j = 0; j < DEPTH; j++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (dep[j][i] && !(entry_valid[i] && entry_valid[j])) dep_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (dep_ok);
      assert (pend_valid == stage_valid);
      assert ((stage_onehot & (stage_onehot - 1'b1)) == '0);
      assert (stage_valid == |stage_onehot);
      assert (!issue_valid || in_order(issue_qidx));
      for (int b = 0; b < BANKS; b++) begin
        assert (!cand_valid[b] || (in_order(best[b].qidx) && same_chunk(b, best[b])));
      end
    end
  end

endmodule

bind lx_sched lx_sched_prove #(
    .DEPTH(DEPTH),
    .BANKS(BANKS)
) u_prove (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_chunk   (req_chunk),
    .stage_valid (stage_valid),
    .stage_onehot(stage_onehot),
    .issue_valid (issue_valid),
    .issue_qidx  (issue_qidx),
    .cand_valid  (cand_valid),
    .best        (best),
    .entry_valid (entry_valid),
    .dep         (dep)
);
