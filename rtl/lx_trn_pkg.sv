// =============================================================================
// lx_trn_pkg.sv : training engine sizes, types and register map
// =============================================================================

package lx_trn_pkg;
  import lx_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_LANES = 2;
  localparam int LANE_W = 1;
  localparam int NUM_KINDS = 4;
  localparam int KIND_W = 2;

  // One byte lane of a BL16 burst
  localparam int LANE_DATA_W = 8;
  localparam int BURST_BEATS = 16;
  localparam int BURST_PHASES = BURST_BEATS / 2;
  localparam int BURST_W = BURST_BEATS * LANE_DATA_W;

  localparam int REPEAT_W = 4;
  localparam int SWEEP_STEP_W = 4;
  localparam int RUN_W = CODE_W;
  localparam int INTERVAL_W = 24;

  localparam int OSC_W = 16;
  localparam int OSC_TIME_W = 16;
  localparam int GAIN_W = 16;
  localparam int SHIFT_W = 5;
  localparam int CLAMP_W = 7;
  localparam int TSTEP_W = 8;
  localparam int SUM_W = 10;

  localparam int NUM_MPC = 4;
  localparam int SEED_W = 32;
  localparam int NUM_SUMS = 2;

  localparam int CBT_PAT_W = 6;
  localparam int NUM_CBT_PAT = 4;
  localparam int TRN_MR_MAX = 8;
  localparam int TRN_MR_CNT_W = 4;

  localparam int CNT_W = 32;

  // Data handed back by an operation: a count or a delay code per lane
  localparam int RET_W = OSC_W;

  // ---------------------------------------------------------------------------
  // Command CA time
  // ---------------------------------------------------------------------------
  // MPC holds the CA bus for 4 CK. The shared cmd_ca_len predates the engine's
  // codes and gives 2 for MPC, so engine units take the time from here.
  function automatic logic [2:0] trn_ca_len(lx_cmd_e cmd);
    case (cmd)
      CMD_MPC: return 3'd4;
      CMD_CBT: return 3'd2;
      default: return cmd_ca_len(cmd);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Procedures, operations and results
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PROC_CA    = 3'd0,
    PROC_RGATE = 3'd1,
    PROC_RDQ   = 3'd2,
    PROC_WDQ   = 3'd3,
    PROC_OSC   = 3'd4,
    PROC_TRACK = 3'd5,
    PROC_IDLE  = 3'd7
  } lx_trn_proc_e;

  localparam int NUM_RUN_PROC = 5;

  typedef enum logic [2:0] {
    OP_MRW     = 3'd0,
    OP_CBT     = 3'd1,
    OP_RDC     = 3'd2,
    OP_FIFO    = 3'd3,
    OP_OSC     = 3'd4,
    OP_CODE_WR = 3'd5,
    OP_CODE_RD = 3'd6
  } lx_trn_op_e;

  typedef enum logic [2:0] {
    RESULT_NONE    = 3'd0,
    RESULT_DONE    = 3'd1,
    RESULT_FAILED  = 3'd2,
    RESULT_CHANGED = 3'd3,
    RESULT_STOPPED = 3'd4,
    RESULT_TAKEN   = 3'd5
  } lx_trn_result_e;

  // MRW list of an OP_MRW: the MR list (which also reseeds the write FIFO
  // data, so a run starts with it), or command-bus training entry or exit
  typedef enum logic [1:0] {
    MRW_LIST  = 2'd0,
    MRW_ENTER = 2'd1,
    MRW_EXIT  = 2'd2
  } lx_trn_mrw_e;

  // MPC functions, each with its own operand register field
  typedef enum logic [1:0] {
    MPC_RDC = 2'd0,
    MPC_WFF = 2'd1,
    MPC_RFF = 2'd2,
    MPC_OSC = 2'd3
  } lx_trn_mpc_e;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TIM_W-1:0]      rl;
    logic [TIM_W-1:0]      wl;
    logic [PHYRL_W-1:0]    phy_rl;
    logic [TIM_W-1:0]      t_ccd;
    logic [TIM_W-1:0]      t_wtr;
    logic [TIM_W-1:0]      t_rtw;
    logic [TIM_W-1:0]      t_mrw;
    logic [TIM_W-1:0]      t_mrr;
    logic [TIM_W-1:0]      t_mpc;
    logic [TIM_W-1:0]      t_cbt;
    logic [OSC_TIME_W-1:0] t_osc;
  } lx_trn_point_t;

  typedef struct packed {
    logic [CODE_W-1:0]       first;
    logic [CODE_W-1:0]       last;
    logic [SWEEP_STEP_W-1:0] step;
  } lx_trn_sweep_t;

  typedef struct packed {
    logic              valid;
    logic [CODE_W-1:0] code;
    logic [OSC_W-1:0]  count;
  } lx_trn_base_t;

  typedef struct packed {
    logic [NUM_RUN_PROC-1:0]                      proc_en;
    logic                                         track_en;
    lx_trn_sweep_t [NUM_KINDS-1:0]                sweep;
    logic [REPEAT_W-1:0]                          repeats;
    logic [REPEAT_W-1:0]                          passes;
    logic [INTERVAL_W-1:0]                        interval;
    logic [CODE_W-1:0]                            span;
    logic signed [GAIN_W-1:0]                     gain;
    logic [SHIFT_W-1:0]                           shift;
    logic [CLAMP_W-1:0]                           clamp;
    logic [NUM_MPC-1:0][MR_W-1:0]                 mpc;
    logic [MR_W-1:0]                              cbt_set;
    logic [MR_W-1:0]                              osc_lsb;
    logic [MR_W-1:0]                              osc_msb;
    logic [TRN_MR_CNT_W-1:0]                      mr_count;
    lx_mr_pair_t [TRN_MR_MAX-1:0]                 mr;
    logic [NUM_CBT_PAT-1:0][CBT_PAT_W-1:0]        cbt_pat;
    logic [BURST_BEATS-1:0]                       rdc_pat;
    logic [NUM_LANES-1:0][LANE_DATA_W-1:0]        rdc_inv;
    logic [SEED_W-1:0]                            seed;
    lx_trn_point_t [NUM_POINTS-1:0]               point;
    lx_trn_base_t [NUM_POINTS-1:0][NUM_LANES-1:0] base;
  } lx_trn_cfg_t;

  // ---------------------------------------------------------------------------
  // Status, results and events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CODE_W-1:0] first;
    logic [CODE_W-1:0] last;
    logic [CODE_W-1:0] centre;
    logic [RUN_W-1:0]  width;
  } lx_trn_run_t;

  typedef struct packed {
    logic                                          run_busy;
    logic                                          window;
    logic                                          granted;
    lx_trn_proc_e                                  proc;
    logic [POINT_W-1:0]                            point;
    lx_trn_result_e                                result;
    logic                                          cbt_active;
    logic [CODE_W-1:0]                             code;
    logic [NUM_DLY-1:0]                            run_fail;
    logic [NUM_DLY-1:0]                            track_fail;
    logic [NUM_LANES-1:0][NUM_SUMS-1:0][SUM_W-1:0] sum;
    logic [NUM_LANES-1:0][OSC_W-1:0]               osc_count;
    logic [NUM_LANES-1:0][TSTEP_W-1:0]             osc_step;
  } lx_trn_stat_t;

  typedef struct packed {
    logic run_done;
    logic track_done;
    logic run_fail;
    logic track_fail;
    logic taken;
    logic taken_cbt;
    logic changed;
    logic window;
    logic rd_missing;
  } lx_trn_evt_t;

  // Index of the running sums in lx_trn_stat_t.sum
  localparam int SUM_RDQ = 0;
  localparam int SUM_RGATE = 1;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] TRN_REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_FAIL = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_SWEEP = 12'h010;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_REPEAT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_INTERVAL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_SPAN = 12'h028;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_OSC = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_MPC = 12'h030;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_MODE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_MR_COUNT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_SEED = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_MR = 12'h040;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CBT_PAT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_RDC_PAT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_RDC_INV = 12'h068;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_IRQ_MASK = 12'h074;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CNT_WINDOW = 12'h080;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CNT_TRACK = 12'h084;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CNT_TAKEN = 12'h088;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_CNT_RDMISS = 12'h08c;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_RUN_CYCLES = 12'h090;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_SUM = 12'h0a0;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_RESULT = 12'h100;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_BASE = 12'h120;
  localparam logic [APB_ADDR_W-1:0] TRN_REG_OSC_LAST = 12'h140;

  // SWEEP, SUM, RESULT, BASE and OSC_LAST are arrays of words:
  // SWEEP by kind, SUM and OSC_LAST by lane, RESULT by delay-code index,
  // BASE by point * 2 + lane, MR by list entry
  localparam logic [31:0] TRN_ID_VALUE = 32'h4c54_0100;

  // Engine table n starts at TRN_TAB_BASE + n * TRN_TAB_STRIDE
  localparam logic [APB_ADDR_W-1:0] TRN_TAB_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] TRN_TAB_STRIDE = 12'h040;
  localparam logic [5:0] TRN_TAB_RL = 6'h00;
  localparam logic [5:0] TRN_TAB_WL = 6'h04;
  localparam logic [5:0] TRN_TAB_PHY_RL = 6'h08;
  localparam logic [5:0] TRN_TAB_T_CCD = 6'h0c;
  localparam logic [5:0] TRN_TAB_T_WTR = 6'h10;
  localparam logic [5:0] TRN_TAB_T_RTW = 6'h14;
  localparam logic [5:0] TRN_TAB_T_MRW = 6'h18;
  localparam logic [5:0] TRN_TAB_T_MRR = 6'h1c;
  localparam logic [5:0] TRN_TAB_T_MPC = 6'h20;
  localparam logic [5:0] TRN_TAB_T_CBT = 6'h24;
  localparam logic [5:0] TRN_TAB_T_OSC = 6'h28;

  // Field positions
  localparam int CTRL_START = 0;
  localparam int CTRL_STOP = 1;
  localparam int CTRL_TRACK_EN = 4;
  localparam int CTRL_PROC_EN = 8;

  localparam int STATUS_RUN_BUSY = 0;
  localparam int STATUS_WINDOW = 1;
  localparam int STATUS_GRANTED = 2;
  localparam int STATUS_CBT = 3;
  localparam int STATUS_PROC = 4;
  localparam int STATUS_POINT = 8;
  localparam int STATUS_RESULT = 12;
  localparam int STATUS_CODE = 16;

  // Interrupt status bits
  localparam int TIRQ_RUN_DONE = 0;
  localparam int TIRQ_TRACK_DONE = 1;
  localparam int TIRQ_RUN_FAIL = 8;
  localparam int TIRQ_TRACK_FAIL = 9;
  localparam int TIRQ_TAKEN = 10;
  localparam int TIRQ_TAKEN_CBT = 11;
  localparam int TIRQ_CHANGED = 12;
  localparam int TIRQ_APB_ERR = 13;

  localparam logic [31:0] TIRQ_BITS = 32'h0000_3f03;

  // Reset values
  localparam logic [NUM_RUN_PROC-1:0] PROC_EN_RESET = '1;
  localparam logic [REPEAT_W-1:0] REPEAT_RESET = 4'd4;
  localparam logic [REPEAT_W-1:0] PASSES_RESET = 4'd4;
  localparam logic [INTERVAL_W-1:0] INTERVAL_RESET = 24'd65536;
  localparam logic [CODE_W-1:0] SPAN_RESET = 8'd4;
  localparam logic [SEED_W-1:0] SEED_RESET = 32'h0000_0001;

endpackage
