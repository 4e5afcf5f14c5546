// =============================================================================
// lx_trn_stat_if.sv : run control, status and results
// =============================================================================

interface lx_trn_stat_if;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  // Firmware commands, one-cycle pulses
  logic                         run_start;
  logic                         run_stop;

  // State, and events for the sticky bits and counters
  lx_trn_stat_t                 state;
  lx_trn_evt_t                  evt;

  // Result of a sweep, by delay-code index
  logic                         result_we;
  logic         [DLY_IDX_W-1:0] result_idx;
  lx_trn_run_t                  result;

  // Oscillator baseline of a point and lane
  logic                         base_we;
  logic         [  POINT_W-1:0] base_point;
  logic         [   LANE_W-1:0] base_lane;
  lx_trn_base_t                 base;

  modport seq(
      input run_start,
      input run_stop,
      output state,
      output evt,
      output result_we,
      output result_idx,
      output result,
      output base_we,
      output base_point,
      output base_lane,
      output base
  );

  modport regs(
      output run_start,
      output run_stop,
      input state,
      input evt,
      input result_we,
      input result_idx,
      input result,
      input base_we,
      input base_point,
      input base_lane,
      input base
  );
endinterface
