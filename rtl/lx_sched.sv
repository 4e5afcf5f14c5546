// =============================================================================
// lx_sched.sv : 32-entry reordering scheduler
// =============================================================================

module lx_sched
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lx_cfg_if.dst     cfg,
    lx_seq_if.sched   seq,
    lx_chunk_if.sched chunk0,
    lx_chunk_if.sched chunk1,
    lx_chunk_if.sched chunk2,
    lx_cand_if.sched  cand,

    input logic [NUM_PORTS-1:0] urgent_i
);

endmodule
