// =============================================================================
// lx_trn_cmp_if.sv : returned bursts and their expected data
// =============================================================================

interface lx_trn_cmp_if;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  // One burst or echo per valid, also for a burst that never came
  logic                              valid;
  logic                              first;
  logic                              last;
  logic                              timely;
  logic [NUM_LANES-1:0]              lane_mask;
  logic [NUM_LANES-1:0][ CODE_W-1:0] code;
  logic [NUM_LANES-1:0][BURST_W-1:0] data;
  logic [NUM_LANES-1:0][BURST_W-1:0] expected;
  logic [NUM_LANES-1:0][BURST_W-1:0] care;

  modport op(
      output valid,
      output first,
      output last,
      output timely,
      output lane_mask,
      output code,
      output data,
      output expected,
      output care
  );

  modport eval(
      input valid,
      input first,
      input last,
      input timely,
      input lane_mask,
      input code,
      input data,
      input expected,
      input care
  );
endinterface
