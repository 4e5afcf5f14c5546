// =============================================================================
// lx_trn_eval_if.sv : sweep outcome and tracking step
// =============================================================================

interface lx_trn_eval_if;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  // Sweep: clear starts a new one, code_valid pulses after each code
  logic                                     clear;
  logic                                     code_valid;
  logic        [NUM_LANES-1:0]              code_pass;
  lx_trn_run_t [NUM_LANES-1:0]              run;

  // Tracking step from the oscillator counts
  logic                                     step_req;
  logic        [NUM_LANES-1:0][  OSC_W-1:0] count;
  logic        [NUM_LANES-1:0][  OSC_W-1:0] baseline;
  logic                                     step_valid;
  logic        [NUM_LANES-1:0][TSTEP_W-1:0] step;

  modport seq(
      output clear,
      input code_valid,
      input code_pass,
      input run,
      output step_req,
      output count,
      output baseline,
      input step_valid,
      input step
  );

  modport eval(
      input clear,
      output code_valid,
      output code_pass,
      output run,
      input step_req,
      input count,
      input baseline,
      output step_valid,
      output step
  );
endinterface
