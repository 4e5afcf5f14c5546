// =============================================================================
// lx_sched_reduced_flat.sv : half-depth lx_sched with flat ports for layout
// =============================================================================

module lx_sched_reduced_flat
  import lx_pkg::*;
(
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

  // Half the queue, so the unit fits one layout run here. Ports keep their
  // full widths, and queue indices stay below the depth.
  lx_sched_flat #(
      .DEPTH(QDEPTH / 2)
  ) u_flat (
      .clk            (clk),
      .rst_n          (rst_n),
      .timing         (timing),
      .gcfg           (gcfg),
      .sched_empty    (sched_empty),
      .adm_stop       (adm_stop),
      .rd_valid       (rd_valid),
      .rd_chunk       (rd_chunk),
      .rd_ready       (rd_ready),
      .wr_valid       (wr_valid),
      .wr_chunk       (wr_chunk),
      .wr_ready       (wr_ready),
      .wbuf_full      (wbuf_full),
      .cand_valid     (cand_valid),
      .best           (best),
      .row_hit_pending(row_hit_pending),
      .bank_pending   (bank_pending),
      .open_valid     (open_valid),
      .open_row       (open_row),
      .issue_valid    (issue_valid),
      .issue_qidx     (issue_qidx),
      .urgent_i       (urgent_i)
  );

endmodule
