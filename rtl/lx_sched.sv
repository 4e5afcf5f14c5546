// =============================================================================
// lx_sched.sv : 32-entry reordering scheduler
// =============================================================================

module lx_sched
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = QDEPTH,
    parameter int BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_in_n,

    lx_cfg_if.dst     cfg,
    lx_seq_if.sched   seq,
    lx_chunk_if.sched chunk0,
    lx_chunk_if.sched chunk1,
    lx_chunk_if.sched chunk2,
    lx_cand_if.sched  cand,

    input logic [NUM_PORTS-1:0] urgent_i
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------
  logic      [  NUM_REQ-1:0] req_valid;
  lx_chunk_t [  NUM_REQ-1:0] req_chunk;
  logic      [  NUM_REQ-1:0] req_ready;
  logic      [NUM_PORTS-1:0] wbuf_full;
  logic      [NUM_PORTS-1:0] urgent_q;

  assign req_valid = {
    chunk2.wr_valid,
    chunk2.rd_valid,
    chunk1.wr_valid,
    chunk1.rd_valid,
    chunk0.wr_valid,
    chunk0.rd_valid
  };
  assign req_chunk = {
    chunk2.wr_chunk,
    chunk2.rd_chunk,
    chunk1.wr_chunk,
    chunk1.rd_chunk,
    chunk0.wr_chunk,
    chunk0.rd_chunk
  };
  assign wbuf_full = {chunk2.wbuf_full, chunk1.wbuf_full, chunk0.wbuf_full};

  assign chunk0.rd_ready = req_ready[0];
  assign chunk0.wr_ready = req_ready[1];
  assign chunk1.rd_ready = req_ready[2];
  assign chunk1.wr_ready = req_ready[3];
  assign chunk2.rd_ready = req_ready[4];
  assign chunk2.wr_ready = req_ready[5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      urgent_q <= '0;
    end else begin
      urgent_q <= urgent_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  logic                  stage_valid;
  lx_chunk_t             stage_chunk;
  logic      [DEPTH-1:0] stage_onehot;
  logic      [DEPTH-1:0] entry_valid;

  lx_sched_admit #(
      .DEPTH(DEPTH)
  ) u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (req_valid),
      .req_chunk   (req_chunk),
      .req_ready   (req_ready),
      .urgent      (urgent_q),
      .entry_valid (entry_valid),
      .stage_valid (stage_valid),
      .stage_chunk (stage_chunk),
      .stage_onehot(stage_onehot)
  );

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  logic                              issue_valid;
  logic      [QIDX_W-1:0]            issue_qidx;
  logic      [ DEPTH-1:0]            alloc;
  lx_chunk_t [ DEPTH-1:0]            entry;
  logic      [ DEPTH-1:0][DEPTH-1:0] age;
  logic      [ DEPTH-1:0][DEPTH-1:0] dep;
  logic      [ DEPTH-1:0][AGE_W-1:0] wait_count;
  logic      [ DEPTH-1:0]            entry_write;

  assign issue_valid = cand.issue_valid;
  assign issue_qidx  = cand.issue_qidx;

  lx_sched_queue #(
      .DEPTH(DEPTH)
  ) u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .stage_chunk (stage_chunk),
      .stage_onehot(stage_onehot),
      .issue_valid (issue_valid),
      .issue_qidx  (issue_qidx),
      .alloc       (alloc),
      .entry_valid (entry_valid),
      .entry       (entry),
      .age         (age),
      .dep         (dep),
      .wait_count  (wait_count)
  );

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_write[i] = entry[i].write;
    end
  end

  // ---------------------------------------------------------------------------
  // Mode and rank
  // ---------------------------------------------------------------------------
  logic [   QCNT_W-1:0]            wm_high;
  logic [   QCNT_W-1:0]            wm_low;
  logic [    AGE_W-1:0]            age_cap;
  logic [NUM_PORTS-1:0][QOS_W-1:0] qos;

  assign wm_high = cfg.gcfg.wm_high;
  assign wm_low  = cfg.gcfg.wm_low;
  assign age_cap = cfg.gcfg.age_cap;
  assign qos     = cfg.gcfg.qos;

  logic [NUM_BANKS-1:0]                open_valid;
  logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row;

  assign open_valid = cand.open_valid;
  assign open_row   = cand.open_row;

  logic                            write_mode;
  logic                            aged_read;
  logic                            aged_write;
  lx_rank_t [DEPTH-1:0]            rank;
  logic     [DEPTH-1:0]            hit;
  logic     [DEPTH-1:0]            live_dep;
  logic     [BANKS-1:0][DEPTH-1:0] winner;

  lx_sched_mode #(
      .DEPTH(DEPTH)
  ) u_mode (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .entry_write(entry_write),
      .live_dep   (live_dep),
      .age        (age),
      .wait_count (wait_count),
      .age_cap    (age_cap),
      .wbuf_full  (wbuf_full),
      .wm_high    (wm_high),
      .wm_low     (wm_low),
      .write_mode (write_mode),
      .aged_read  (aged_read),
      .aged_write (aged_write)
  );

  lx_sched_rank #(
      .DEPTH(DEPTH),
      .BANKS(BANKS)
  ) u_rank (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .entry      (entry),
      .age        (age),
      .dep        (dep),
      .wait_count (wait_count),
      .alloc      (alloc),
      .stage_port (stage_chunk.port),
      .stage_bank (stage_chunk.bank),
      .stage_row  (stage_chunk.row),
      .urgent     (urgent_q),
      .age_cap    (age_cap),
      .qos        (qos),
      .open_valid (open_valid),
      .open_row   (open_row),
      .write_mode (write_mode),
      .aged_read  (aged_read),
      .aged_write (aged_write),
      .rank       (rank),
      .hit        (hit),
      .live_dep   (live_dep),
      .winner     (winner)
  );

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  logic     [NUM_BANKS-1:0] cand_valid;
  lx_cand_t [NUM_BANKS-1:0] best;

  lx_sched_select #(
      .DEPTH(DEPTH),
      .BANKS(BANKS)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .winner     (winner),
      .entry_valid(entry_valid),
      .entry      (entry),
      .rank       (rank),
      .issue_valid(issue_valid),
      .issue_qidx (issue_qidx),
      .aged_read  (aged_read),
      .aged_write (aged_write),
      .open_valid (open_valid),
      .open_row   (open_row),
      .cand_valid (cand_valid),
      .best       (best)
  );

  // ---------------------------------------------------------------------------
  // Bank and drain status
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0]            row_hit_pending;
  logic [NUM_BANKS-1:0]            bank_pending;
  logic                            queue_empty;

  logic [NUM_BANKS-1:0][DEPTH-1:0] in_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < DEPTH; i++) begin
        in_bank[b][i] = entry_valid[i] && (entry[i].bank == b[BANK_W-1:0]);
      end
      row_hit_pending[b] = |(in_bank[b] & hit);
      bank_pending[b]    = |in_bank[b] || (stage_valid && (stage_chunk.bank == b[BANK_W-1:0]));
    end
  end

  assign queue_empty          = !(|entry_valid) && !stage_valid;

  assign cand.cand_valid      = cand_valid;
  assign cand.best            = best;
  assign cand.row_hit_pending = row_hit_pending;
  assign cand.bank_pending    = bank_pending;
  assign seq.sched_empty      = queue_empty && !(|cand_valid);

endmodule
