// =============================================================================
// lx_sched_formal.sv : proof top for lx_sched at reduced size
// =============================================================================

module lx_sched_formal
  import lx_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int BANKS = 2
) (
    input logic clk,
    input logic rst_n,

    // Requesters
    input logic      [  NUM_REQ-1:0] req_valid,
    input lx_chunk_t [  NUM_REQ-1:0] req_chunk,
    input logic      [NUM_PORTS-1:0] wbuf_full,
    input logic      [NUM_PORTS-1:0] urgent_i,

    // Configuration
    input logic [   QCNT_W-1:0]            wm_high,
    input logic [   QCNT_W-1:0]            wm_low,
    input logic [    AGE_W-1:0]            age_cap,
    input logic [NUM_PORTS-1:0][QOS_W-1:0] qos,

    // Bank machines
    input logic [NUM_BANKS-1:0]                open_valid,
    input logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,
    input logic                                issue_valid,
    input logic [   QIDX_W-1:0]                issue_qidx
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk0 ();
  lx_chunk_if chunk1 ();
  lx_chunk_if chunk2 ();
  lx_cand_if cand ();

  always_comb begin
    cfg.timing       = '0;
    cfg.gcfg         = '0;
    cfg.gcfg.wm_high = wm_high;
    cfg.gcfg.wm_low  = wm_low;
    cfg.gcfg.age_cap = age_cap;
    cfg.gcfg.qos     = qos;
  end

  assign seq.adm_stop     = 1'b0;

  assign chunk0.rd_valid  = req_valid[0];
  assign chunk0.rd_chunk  = req_chunk[0];
  assign chunk0.wr_valid  = req_valid[1];
  assign chunk0.wr_chunk  = req_chunk[1];
  assign chunk0.wbuf_full = wbuf_full[0];
  assign chunk1.rd_valid  = req_valid[2];
  assign chunk1.rd_chunk  = req_chunk[2];
  assign chunk1.wr_valid  = req_valid[3];
  assign chunk1.wr_chunk  = req_chunk[3];
  assign chunk1.wbuf_full = wbuf_full[1];
  assign chunk2.rd_valid  = req_valid[4];
  assign chunk2.rd_chunk  = req_chunk[4];
  assign chunk2.wr_valid  = req_valid[5];
  assign chunk2.wr_chunk  = req_chunk[5];
  assign chunk2.wbuf_full = wbuf_full[2];

  assign cand.open_valid  = open_valid;
  assign cand.open_row    = open_row;
  assign cand.issue_valid = issue_valid;
  assign cand.issue_qidx  = issue_qidx;

  lx_sched #(
      .DEPTH(DEPTH),
      .BANKS(BANKS)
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

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Rows and blocks are cut to one bit each, which still lets every pair of
  // chunks meet or miss.
  logic first = 1'b1;
  logic presented;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    presented = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (cand.cand_valid[b] && (cand.best[b].qidx == issue_qidx)) presented = 1'b1;
    end
  end

  always_comb begin
    if (first) assume (!rst_n);
    assume (!issue_valid || presented);
    for (int r = 0; r < NUM_REQ; r++) begin
      assume (req_chunk[r].bank < BANK_W'(BANKS));
      assume (req_chunk[r].row[ROW_MAX_W-1:1] == '0);
      assume (req_chunk[r].ccol[CCOL_W-1:2] == '0);
    end
  end

endmodule
