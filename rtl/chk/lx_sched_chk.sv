// =============================================================================
// lx_sched_chk.sv : scheduler assertions
// =============================================================================

module lx_sched_chk
  import lx_pkg::*;
#(
    parameter int DEPTH = QDEPTH,
    parameter int BANKS = NUM_BANKS,
    parameter int IDX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic unit_rst_n,

    // Requesters
    input logic      [  NUM_REQ-1:0] req_valid,
    input logic      [  NUM_REQ-1:0] req_ready,
    input lx_chunk_t [  NUM_REQ-1:0] req_chunk,
    input logic      [NUM_PORTS-1:0] urgent_q,
    input logic      [NUM_PORTS-1:0] wbuf_full,

    // Queue
    input logic             stage_valid,
    input logic [DEPTH-1:0] stage_onehot,

    input logic [    DEPTH-1:0]                entry_valid,
    input logic [    DEPTH-1:0][    DEPTH-1:0] age,
    input logic [    DEPTH-1:0][    DEPTH-1:0] dep,
    input logic [    DEPTH-1:0][    AGE_W-1:0] wait_count,
    input logic                                write_mode,
    input logic [   QCNT_W-1:0]                wm_high,
    input logic [   QCNT_W-1:0]                wm_low,
    input logic [    AGE_W-1:0]                age_cap,
    input logic [NUM_PORTS-1:0][    QOS_W-1:0] qos,
    input logic [NUM_BANKS-1:0]                open_valid,
    input logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,

    // Candidates and issue
    input logic     [NUM_BANKS-1:0] cand_valid,
    input lx_cand_t [NUM_BANKS-1:0] best,
    input logic                     issue_valid,
    input logic     [   QIDX_W-1:0] issue_qidx
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [QCNT_W-1:0] QUEUE_SIZE = QCNT_W'(DEPTH);
  localparam int RANK_URGENT = RANK_W - 1;
  localparam int RANK_OVER_CAP = RANK_W - 2;
  localparam int RANK_HIT = RANK_W - 3;

  // ---------------------------------------------------------------------------
  // Delayed rank keys
  // ---------------------------------------------------------------------------
  // Two cycles out of reset, so the past keys are real
  logic [1:0] run_q;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!settled) begin
      run_q <= run_q + 2'd1;
    end
  end

  assign settled = run_q == 2'd2;

  // A shown rank comes from the state two cycles earlier
  logic [NUM_PORTS-1:0]                urgent_d1;
  logic [NUM_PORTS-1:0]                urgent_d2;
  logic [    DEPTH-1:0]                over_cap_d1;
  logic [    DEPTH-1:0]                over_cap_d2;
  logic [NUM_PORTS-1:0][    QOS_W-1:0] qos_d1;
  logic [NUM_PORTS-1:0][    QOS_W-1:0] qos_d2;
  logic [NUM_BANKS-1:0]                open_valid_d1;
  logic [NUM_BANKS-1:0]                open_valid_d2;
  logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row_d1;
  logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row_d2;

  always_ff @(posedge clk) begin
    urgent_d1     <= urgent_q;
    urgent_d2     <= urgent_d1;
    qos_d1        <= qos;
    qos_d2        <= qos_d1;
    open_valid_d1 <= open_valid;
    open_valid_d2 <= open_valid_d1;
    open_row_d1   <= open_row;
    open_row_d2   <= open_row_d1;
    for (int i = 0; i < DEPTH; i++) begin
      over_cap_d1[i] <= entry_valid[i] && (wait_count[i] >= age_cap);
    end
    over_cap_d2 <= over_cap_d1;
  end

  // ---------------------------------------------------------------------------
  // Shadow queue
  // ---------------------------------------------------------------------------
  // Built from the requester handshakes alone, so the ordering checks do not
  // read the design's own age or dependency state.
  logic                        taken;
  lx_chunk_t                   taken_chunk;
  lx_chunk_t                   pend_chunk;
  logic      [     31:0]       admit_count;
  logic      [DEPTH-1:0]       shadow_live;
  lx_chunk_t [DEPTH-1:0]       shadow_chunk;
  logic      [DEPTH-1:0][31:0] shadow_seq;
  logic      [DEPTH-1:0]       leaving;

  always_comb begin
    taken       = 1'b0;
    taken_chunk = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (req_valid[r] && req_ready[r]) begin
        taken             = 1'b1;
        taken_chunk       = req_chunk[r];
        taken_chunk.write = r[0];
        taken_chunk.port  = r[PORT_W:1];
      end
    end
    for (int k = 0; k < DEPTH; k++) begin
      leaving[k] = issue_valid && (issue_qidx == k[QIDX_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (taken) pend_chunk <= taken_chunk;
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
      shadow_live <= '0;
      admit_count <= '0;
    end else begin
      shadow_live <= shadow_live & ~leaving;
      if (stage_valid) begin
        shadow_live[stage_idx]  <= 1'b1;
        shadow_chunk[stage_idx] <= pend_chunk;
        shadow_seq[stage_idx]   <= admit_count;
        admit_count             <= admit_count + 32'd1;
      end
    end
  end

  typedef logic [BANK_W+ROW_MAX_W+BLOCK_W-1:0] block_t;

  function automatic block_t block_of(logic [BANK_W-1:0] bank, logic [ROW_MAX_W-1:0] row,
                                      logic [BLOCK_W-1:0] block);
    return {bank, row, block};
  endfunction

  block_t [DEPTH-1:0] shadow_block;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      shadow_block[k] =
          block_of(shadow_chunk[k].bank, shadow_chunk[k].row, shadow_chunk[k].ccol[CCOL_W-1:1]);
    end
  end

  // Entry q has no older overlapping entry still queued
  function automatic logic in_order(logic [QIDX_W-1:0] q);
    logic ok;
    ok = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      if (q == e[QIDX_W-1:0]) begin
        for (int k = 0; k < DEPTH; k++) begin
          if (shadow_live[k] && (shadow_seq[k] < shadow_seq[e]) &&
              (shadow_block[k] == shadow_block[e]) &&
              (shadow_chunk[k].write || shadow_chunk[e].write)) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Presented fields against the chunk admitted into that entry
  lx_chunk_t [NUM_BANKS-1:0] shown;
  logic      [NUM_BANKS-1:0] shown_matches;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      shown[b] = '{
          write: best[b].write,
          bank: b[BANK_W-1:0],
          row: best[b].row,
          ccol: best[b].ccol,
          bl32: best[b].bl32,
          masked: best[b].masked,
          port: best[b].port,
          slot: best[b].slot
      };
      shown_matches[b] = shown[b] == shadow_chunk[best[b].qidx[IDX_W-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Queue summaries
  // ---------------------------------------------------------------------------
  logic              age_ok;
  logic              dep_ok;
  logic              read_ready;
  logic              write_ready;
  logic [QCNT_W-1:0] used;
  logic [QCNT_W-1:0] writes;
  logic [QCNT_W-1:0] writes_q;
  logic [QCNT_W-1:0] writes_q2;
  logic              wbuf_full_q;
  logic              presented;
  logic              urgent_waiting;
  logic              urgent_granted;

  always_comb begin
    age_ok = 1'b1;
    dep_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (dep[i][j] && !(entry_valid[i] && entry_valid[j])) dep_ok = 1'b0;
        if (entry_valid[i] && entry_valid[j]) begin
          if ((i == j) && age[i][j]) age_ok = 1'b0;
          if ((i != j) && (age[i][j] == age[j][i])) age_ok = 1'b0;
          for (int k = 0; k < DEPTH; k++) begin
            if (entry_valid[k] && age[i][j] && age[j][k] && !age[i][k]) age_ok = 1'b0;
          end
        end
      end
    end

    read_ready  = 1'b0;
    write_ready = 1'b0;
    used        = '0;
    writes      = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_valid[i]) begin
        used = used + 1'b1;
        if (shadow_chunk[i].write) writes = writes + 1'b1;
        if (dep[i] == '0) begin
          if (shadow_chunk[i].write) write_ready = 1'b1;
          else read_ready = 1'b1;
        end
      end
    end

    presented = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (cand_valid[b] && (best[b].qidx == issue_qidx)) presented = 1'b1;
    end

    urgent_waiting = 1'b0;
    urgent_granted = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (urgent_q[r/2] && req_valid[r]) urgent_waiting = 1'b1;
      if (urgent_q[r/2] && req_ready[r]) urgent_granted = 1'b1;
    end
  end

  // Direction of the oldest ready entry over the age cap, by admission order
  logic [DEPTH-1:0] aged_ready;
  logic             oldest_found;
  logic             oldest_write;
  logic [     31:0] oldest_seq;

  always_comb begin
    oldest_found = 1'b0;
    oldest_write = 1'b0;
    oldest_seq   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      aged_ready[i] = entry_valid[i] && (dep[i] == '0) && (wait_count[i] >= age_cap);
      if (aged_ready[i] && (!oldest_found || (shadow_seq[i] < oldest_seq))) begin
        oldest_found = 1'b1;
        oldest_write = shadow_chunk[i].write;
        oldest_seq   = shadow_seq[i];
      end
    end
  end

  logic aged_read_q;
  logic aged_write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_q     <= '0;
      writes_q2    <= '0;
      wbuf_full_q  <= 1'b0;
      aged_read_q  <= 1'b0;
      aged_write_q <= 1'b0;
    end else begin
      writes_q     <= writes;
      writes_q2    <= writes_q;
      wbuf_full_q  <= |wbuf_full;
      aged_read_q  <= oldest_found && !oldest_write;
      aged_write_q <= oldest_found && oldest_write;
    end
  end

  logic turn_to_write;
  logic turn_to_read;

  // The write count reaches the mode two cycles late, the buffer flags and
  // the aged direction one
  assign turn_to_write = write_ready && (aged_write_q || wbuf_full_q ||
      (!aged_read_q && ((writes_q2 >= wm_high) || !read_ready)));
  assign turn_to_read = read_ready && (!write_ready ||
      (!wbuf_full_q && (aged_read_q || (!aged_write_q && (writes_q2 <= wm_low)))));

  // ---------------------------------------------------------------------------
  // Kept candidates
  // ---------------------------------------------------------------------------
  // The wait bounds of the whole block are checked by lx_sched_wait_chk,
  // which also sees firmware commands and the active timing set.
  logic [NUM_BANKS-1:0]             issuing;
  logic [NUM_BANKS-1:0]             kept;
  logic [NUM_BANKS-1:0][QIDX_W-1:0] kept_qidx;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      issuing[b] = issue_valid && cand_valid[b] && (best[b].qidx == issue_qidx);
      kept[b]    = cand_valid[b] && !issuing[b] && !(best[b].write ? aged_read_q : aged_write_q) &&
          (!open_valid[b] || (open_row[b] == best[b].row));
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) kept_qidx[b] <= best[b].qidx;
  end

  // ---------------------------------------------------------------------------
  // Chunk handshakes
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !req_ready[r] |=> req_valid[r]);

    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[r] && !req_ready[r] |=> $stable(
        req_chunk[r]
    ));

    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[r] |-> req_valid[r]);
  end

  a_one_admission :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      urgent_waiting && |req_ready |-> urgent_granted);

  a_no_admission_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      |req_ready |-> (used + QCNT_W'(stage_valid)) < QUEUE_SIZE);

  a_stage_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      stage_onehot
  ) && (stage_valid == |stage_onehot));

  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> !entry_valid[stage_idx]);

  a_shadow_matches :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_live == entry_valid);

  // ---------------------------------------------------------------------------
  // Age and dependency matrices
  // ---------------------------------------------------------------------------
  a_age_total_order :
  assert property (@(posedge clk) disable iff (!rst_n) age_ok);

  a_dep_on_live_entries :
  assert property (@(posedge clk) disable iff (!rst_n) dep_ok);

  // ---------------------------------------------------------------------------
  // Candidates and issue
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    if (b < BANKS) begin : g_used
      a_cand_no_live_dep :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_valid[b] |-> dep[best[b].qidx[IDX_W-1:0]] == '0);

      a_cand_not_issued :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_valid[b] |-> shadow_live[best[b].qidx[IDX_W-1:0]] && shown_matches[b]);

      a_rank_urgent :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled && cand_valid[b] && urgent_d2[best[b].port] |-> best[b].rank[RANK_URGENT]);

      a_rank_over_cap :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled && cand_valid[b] && over_cap_d2[best[b].qidx[IDX_W-1:0]]
          |-> best[b].rank[RANK_OVER_CAP]);

      a_rank_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled && cand_valid[b] && open_valid_d2[b] && (open_row_d2[b] == best[b].row) &&
          !best[b].rank[RANK_OVER_CAP] |-> best[b].rank[RANK_HIT]);

      a_rank_aged_no_hit :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_valid[b] && best[b].rank[RANK_OVER_CAP] |-> !best[b].rank[RANK_HIT]);

      a_rank_aged_no_qos :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_valid[b] && best[b].rank[RANK_OVER_CAP] |-> best[b].rank[QOS_W-1:0] == '0);

      a_rank_qos :
      assert property (@(posedge clk) disable iff (!rst_n)
          settled && cand_valid[b] && !best[b].rank[RANK_OVER_CAP]
          |-> best[b].rank[QOS_W-1:0] >= qos_d2[best[b].port]);

      a_cand_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          kept[b] |=> cand_valid[b] && (best[b].qidx == kept_qidx[b]));

      a_cand_in_order :
      assert property (@(posedge clk) disable iff (!rst_n) cand_valid[b] |-> in_order(
          best[b].qidx
      ));
    end else begin : g_unused
      a_cand_unused_bank :
      assert property (@(posedge clk) disable iff (!rst_n) !cand_valid[b]);
    end
  end

  a_issue_presented :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> presented);

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> shadow_live[issue_qidx[IDX_W-1:0]]);

  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> in_order(issue_qidx));

  // ---------------------------------------------------------------------------
  // Wait counters
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < DEPTH; i++) begin : g_wait
    a_wait_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[i] && (wait_count[i] == AGE_MAX)
        |=> !entry_valid[i] || (wait_count[i] == AGE_MAX));

    a_wait_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[i] && (wait_count[i] != AGE_MAX)
        |=> !entry_valid[i] || (wait_count[i] == $past(
        wait_count[i]
    ) + 1'b1));

    a_wait_starts :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid && (stage_idx == i[IDX_W-1:0]) |=> wait_count[i] == '0);
  end

  // ---------------------------------------------------------------------------
  // Mode turns
  // ---------------------------------------------------------------------------
  a_mode_to_write :
  assert property (@(posedge clk) disable iff (!rst_n) !write_mode && turn_to_write |=> write_mode);

  a_mode_stays_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_mode && !turn_to_write |=> !write_mode);

  a_mode_to_read :
  assert property (@(posedge clk) disable iff (!rst_n) write_mode && turn_to_read |=> !write_mode);

  a_mode_stays_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_mode && !turn_to_read |=> write_mode);

endmodule

bind lx_sched lx_sched_chk #(
    .DEPTH(DEPTH),
    .BANKS(BANKS)
) u_chk (
    .clk         (clk),
    .unit_rst_n  (rst_n),
    .req_valid   (req_valid),
    .req_ready   (req_ready),
    .req_chunk   (req_chunk),
    .urgent_q    (urgent_q),
    .wbuf_full   (wbuf_full),
    .stage_valid (stage_valid),
    .stage_onehot(stage_onehot),
    .entry_valid (entry_valid),
    .age         (age),
    .dep         (dep),
    .wait_count  (wait_count),
    .write_mode  (write_mode),
    .wm_high     (wm_high),
    .wm_low      (wm_low),
    .age_cap     (age_cap),
    .qos         (qos),
    .open_valid  (open_valid),
    .open_row    (open_row),
    .cand_valid  (cand_valid),
    .best        (best),
    .issue_valid (issue_valid),
    .issue_qidx  (issue_qidx)
);
