// =============================================================================
// trn_op_tb_pkg.sv : records of the operation unit testbench
// =============================================================================

package trn_op_tb_pkg;
  import lx_pkg::*;

  typedef enum int {
    READ_CBT,
    READ_RDC,
    READ_RFF,
    READ_MRR
  } read_kind_e;

  // Faults the stand-in puts on the next read bursts, one each. An edge
  // fault puts the last phase on the last phase of the deadline cycle, moved
  // by its shift.
  typedef enum int {
    FAULT_NONE,
    FAULT_MISSING,
    FAULT_LATE,
    FAULT_DROP,
    FAULT_GAP,
    FAULT_EDGE
  } fault_e;

  typedef struct {
    fault_e kind;
    int     phase;
    int     shift;
  } fault_t;

  typedef struct {
    read_kind_e kind;
    int         cycle;
    int         phase;
    int         nominal;
    int         deadline;
    int         wff;
  } read_t;

  typedef struct {
    int                      pos;
    logic [PHASE_DATA_W-1:0] data;
    int                      wff;
    int                      index;
  } phase_t;

  typedef struct {
    lx_cmd_e              cmd;
    int                   cycle;
    int                   phase;
    logic [ROW_MAX_W-1:0] addr;
    logic [MR_W-1:0]      mr_addr;
    logic [MR_W-1:0]      mr_data;
  } cmd_t;

  typedef struct {
    int                   first;
    int                   cycle;
    logic                 we;
    logic [DLY_IDX_W-1:0] idx;
    logic [CODE_W-1:0]    code;
  } access_t;

endpackage
