// =============================================================================
// lx_trn_op_if.sv : operation requests from the sequencer
// =============================================================================

interface lx_trn_op_if;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  // Request, held with its fields until done
  logic                                    req;
  lx_trn_op_e                              kind;
  lx_trn_mrw_e                             mrw;
  logic        [  POINT_W-1:0]             point;
  logic                                    code_set;
  logic        [   KIND_W-1:0]             code_kind;
  logic        [NUM_LANES-1:0][CODE_W-1:0] code;
  logic        [ REPEAT_W-1:0]             repeats;
  logic        [NUM_LANES-1:0]             lane_mask;
  logic        [     MR_W-1:0]             mr_addr;
  logic        [     MR_W-1:0]             mr_data;

  // Level: issue nothing more, and finish with done once nothing is in flight
  logic                                    stop;

  // Completion, one-cycle pulse with its lane flags and data
  logic                                    done;
  logic        [NUM_LANES-1:0]             lane_pass;
  logic        [NUM_LANES-1:0][ RET_W-1:0] data;

  // A read of the engine not whole by its deadline
  logic                                    missing;

  // DRAM in command-bus training, from the entry MRW to the exit MRW
  logic                                    cbt;

  // No read or write data in flight, no delay-code request pending, out of
  // command-bus training, and every gap from the engine's commands allows any
  // command
  logic                                    idle;

  modport seq(
      output req,
      output kind,
      output mrw,
      output point,
      output code_set,
      output code_kind,
      output code,
      output repeats,
      output lane_mask,
      output mr_addr,
      output mr_data,
      output stop,
      input done,
      input lane_pass,
      input data,
      input missing,
      input cbt,
      input idle
  );

  modport op(
      input req,
      input kind,
      input mrw,
      input point,
      input code_set,
      input code_kind,
      input code,
      input repeats,
      input lane_mask,
      input mr_addr,
      input mr_data,
      input stop,
      output done,
      output lane_pass,
      output data,
      output missing,
      output cbt,
      output idle
  );
endinterface
