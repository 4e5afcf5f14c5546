// =============================================================================
// lx_cand_if.sv : per-bank candidates and bank state
// =============================================================================

interface lx_cand_if;
  import lx_pkg::*;

  // Scheduler to bank machines
  logic     [NUM_BANKS-1:0]                cand_valid;
  lx_cand_t [NUM_BANKS-1:0]                best;
  logic     [NUM_BANKS-1:0]                row_hit_pending;
  logic     [NUM_BANKS-1:0]                bank_pending;

  // Bank machines to scheduler
  logic     [NUM_BANKS-1:0]                open_valid;
  logic     [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row;
  logic                                    issue_valid;
  logic     [   QIDX_W-1:0]                issue_qidx;

  modport sched(
      output cand_valid,
      output best,
      output row_hit_pending,
      output bank_pending,
      input open_valid,
      input open_row,
      input issue_valid,
      input issue_qidx
  );

  modport bank(
      input cand_valid,
      input best,
      input row_hit_pending,
      input bank_pending,
      output open_valid,
      output open_row,
      output issue_valid,
      output issue_qidx
  );
endinterface
