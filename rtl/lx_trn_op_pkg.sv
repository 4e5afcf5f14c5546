// =============================================================================
// lx_trn_op_pkg.sv : engine command classes and FIFO data
// =============================================================================

package lx_trn_op_pkg;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  // ---------------------------------------------------------------------------
  // Command classes
  // ---------------------------------------------------------------------------
  // RDC and RFF share every timing rule, so they are one class
  typedef enum logic [2:0] {
    CLS_MRW = 3'd0,
    CLS_MRR = 3'd1,
    CLS_RD  = 3'd2,
    CLS_WR  = 3'd3,
    CLS_OSC = 3'd4,
    CLS_CBT = 3'd5
  } lx_trn_cls_e;

  localparam int NUM_CLS = 6;

  // Gap targets are the classes and any command at all
  localparam int NUM_TARGETS = NUM_CLS + 1;
  localparam int TGT_ANY = NUM_CLS;

  // Gaps in CK, wide enough for T_OSC
  localparam int GAP_W = OSC_TIME_W + 1;

  // Read returns of one operation
  localparam int TAG_DEPTH = 16;
  localparam int REC_W = REPEAT_W + 1;

  // Phase time of the read tags: cycle count and phase
  localparam int TIME_W = 12;
  localparam int POS_W = TIME_W + PHASE_W;

  // What a returned burst is checked against
  typedef enum logic [1:0] {
    REC_CBT = 2'd0,
    REC_RDC = 2'd1,
    REC_RFF = 2'd2,
    REC_MRR = 2'd3
  } lx_trn_rec_e;

  // ---------------------------------------------------------------------------
  // Write FIFO data
  // ---------------------------------------------------------------------------
  // x^32 + x^22 + x^2 + x + 1, shifted left with the feedback into bit 0
  localparam int LFSR_W = SEED_W;

  function automatic logic [LFSR_W-1:0] lfsr_step(logic [LFSR_W-1:0] state);
    return {state[LFSR_W-2:0], state[31] ^ state[21] ^ state[1] ^ state[0]};
  endfunction

  // The eight phase words of a burst, each the state after its own step
  function automatic logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] lfsr_burst(
      logic [LFSR_W-1:0] state);
    logic [LFSR_W-1:0] step;
    step = state;
    for (int k = 0; k < BURST_PHASES; k++) begin
      step          = lfsr_step(step);
      lfsr_burst[k] = step;
    end
  endfunction

endpackage
