// =============================================================================
// lx_sched_pkg.sv : scheduler rank and block key types
// =============================================================================

package lx_sched_pkg;
  import lx_pkg::*;

  // Rank keys, compared as one unsigned number
  typedef struct packed {
    logic             urgent;
    logic             over_cap;
    logic             hit;
    logic [QOS_W-1:0] qos;
  } lx_rank_t;

  // 64-byte block of a chunk
  typedef struct packed {
    logic [BANK_W-1:0]    bank;
    logic [ROW_MAX_W-1:0] row;
    logic [BLOCK_W-1:0]   block;
  } lx_block_t;

endpackage
