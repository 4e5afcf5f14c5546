// =============================================================================
// lx_sched_flat.sv : lx_sched with flat ports for layout
// =============================================================================

module lx_sched_flat
  import lx_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer
    output logic sched_empty,
    input  logic adm_stop,

    // Port chunks
    input  logic      [NUM_PORTS-1:0] rd_valid,
    input  lx_chunk_t [NUM_PORTS-1:0] rd_chunk,
    output logic      [NUM_PORTS-1:0] rd_ready,
    input  logic      [NUM_PORTS-1:0] wr_valid,
    input  lx_chunk_t [NUM_PORTS-1:0] wr_chunk,
    output logic      [NUM_PORTS-1:0] wr_ready,
    input  logic      [NUM_PORTS-1:0] wbuf_full,

    // Bank candidates
    output logic     [NUM_BANKS-1:0]                cand_valid,
    output lx_cand_t [NUM_BANKS-1:0]                best,
    output logic     [NUM_BANKS-1:0]                row_hit_pending,
    output logic     [NUM_BANKS-1:0]                bank_pending,
    input  logic     [NUM_BANKS-1:0]                open_valid,
    input  logic     [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,
    input  logic                                    issue_valid,
    input  logic     [   QIDX_W-1:0]                issue_qidx,

    input logic [NUM_PORTS-1:0] urgent_i
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk0 ();
  lx_chunk_if chunk1 ();
  lx_chunk_if chunk2 ();
  lx_cand_if cand ();

  assign cfg.timing       = timing;
  assign cfg.gcfg         = gcfg;
  assign sched_empty      = seq.sched_empty;
  assign seq.adm_stop     = adm_stop;

  // Port chunks
  assign chunk0.rd_valid  = rd_valid[0];
  assign chunk0.rd_chunk  = rd_chunk[0];
  assign rd_ready[0]      = chunk0.rd_ready;
  assign chunk0.wr_valid  = wr_valid[0];
  assign chunk0.wr_chunk  = wr_chunk[0];
  assign wr_ready[0]      = chunk0.wr_ready;
  assign chunk0.wbuf_full = wbuf_full[0];
  assign chunk1.rd_valid  = rd_valid[1];
  assign chunk1.rd_chunk  = rd_chunk[1];
  assign rd_ready[1]      = chunk1.rd_ready;
  assign chunk1.wr_valid  = wr_valid[1];
  assign chunk1.wr_chunk  = wr_chunk[1];
  assign wr_ready[1]      = chunk1.wr_ready;
  assign chunk1.wbuf_full = wbuf_full[1];
  assign chunk2.rd_valid  = rd_valid[2];
  assign chunk2.rd_chunk  = rd_chunk[2];
  assign rd_ready[2]      = chunk2.rd_ready;
  assign chunk2.wr_valid  = wr_valid[2];
  assign chunk2.wr_chunk  = wr_chunk[2];
  assign wr_ready[2]      = chunk2.wr_ready;
  assign chunk2.wbuf_full = wbuf_full[2];

  // Bank candidates
  assign cand_valid       = cand.cand_valid;
  assign best             = cand.best;
  assign row_hit_pending  = cand.row_hit_pending;
  assign bank_pending     = cand.bank_pending;
  assign cand.open_valid  = open_valid;
  assign cand.open_row    = open_row;
  assign cand.issue_valid = issue_valid;
  assign cand.issue_qidx  = issue_qidx;

  lx_sched #(
      .DEPTH(DEPTH)
  ) u_sched (
      .clk     (clk),
      .rst_in_n(rst_n),
      .cfg     (cfg),
      .seq     (seq),
      .chunk0  (chunk0),
      .chunk1  (chunk1),
      .chunk2  (chunk2),
      .cand    (cand),
      .urgent_i(urgent_i)
  );

endmodule
