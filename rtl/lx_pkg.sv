// =============================================================================
// lx_pkg.sv : shared sizes, types and register map
// =============================================================================

package lx_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_PORTS = 3;
  localparam int PORT_W = 2;
  localparam int NUM_REQ = 2 * NUM_PORTS;

  localparam int AXI_ID_W = 4;
  localparam int AXI_ADDR_W = 32;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_LEN_W = 8;

  localparam int NUM_BANKS = 8;
  localparam int BANK_W = 3;
  localparam int ROW_MAX_W = 16;
  localparam int COL_W = 10;
  localparam int CCOL_W = 6;
  localparam int BLOCK_W = CCOL_W - 1;

  localparam int NUM_SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int BEATS_PER_SLOT = 4;
  localparam int BEAT_W = 2;
  localparam int BUF_ADDR_W = SLOT_W + BEAT_W;

  localparam int QDEPTH = 32;
  localparam int QIDX_W = 5;
  localparam int QCNT_W = 6;
  localparam int AGE_W = 10;
  localparam int QOS_W = 2;

  localparam int NUM_PHASES = 4;
  localparam int PHASE_W = 2;
  localparam int PHASE_DATA_W = 32;
  localparam int PHASE_MASK_W = 4;

  localparam int NUM_POINTS = 4;
  localparam int POINT_W = 2;
  localparam int TIM_W = 12;
  localparam int REFI_W = 16;
  localparam int PHYRL_W = 4;
  localparam int TCK_PS_W = 16;
  localparam int MR_W = 8;
  localparam int PRE_MR_MAX = 16;
  localparam int PRE_CNT_W = 5;
  localparam int SW_MR_MAX = 4;
  localparam int SW_CNT_W = 3;
  localparam int CODE_W = 8;
  localparam int NUM_DLY = 8;
  localparam int DLY_IDX_W = 3;

  localparam int DEBT_W = 8;
  localparam int LIMIT_W = 7;
  localparam int RATE_W = 3;

  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // Read data later than this many cycles past its nominal arrival is missing
  localparam int RD_WINDOW = 8;

  // PHY command path is this many cycles longer than its write data path
  localparam int PHY_CMD_LEAD = 2;

  // ---------------------------------------------------------------------------
  // PHY commands
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    CMD_NOP   = 4'd0,
    CMD_ACT   = 4'd1,
    CMD_RD    = 4'd2,
    CMD_WR    = 4'd3,
    CMD_PRE   = 4'd4,
    CMD_PREA  = 4'd5,
    CMD_REFPB = 4'd6,
    CMD_REFAB = 4'd7,
    CMD_MRW   = 4'd8,
    CMD_MRR   = 4'd9,
    CMD_SRE   = 4'd10,
    CMD_SRX   = 4'd11,
    CMD_PDE   = 4'd12,
    CMD_PDX   = 4'd13,
    CMD_MPC   = 4'd14,
    CMD_CBT   = 4'd15
  } lx_cmd_e;

  // CA bus time of a command in CK
  function automatic logic [2:0] cmd_ca_len(lx_cmd_e cmd);
    case (cmd)
      CMD_ACT, CMD_RD, CMD_WR, CMD_MRW, CMD_MRR: return 3'd4;
      CMD_NOP:                                   return 3'd0;
      default:                                   return 3'd2;
    endcase
  endfunction

  function automatic logic cmd_is_long(lx_cmd_e cmd);
    return cmd_ca_len(cmd) == 3'd4;
  endfunction

  function automatic logic cmd_is_column(lx_cmd_e cmd);
    return (cmd == CMD_RD) || (cmd == CMD_WR);
  endfunction

  typedef struct packed {
    lx_cmd_e              cmd;
    logic [BANK_W-1:0]    bank;
    logic [ROW_MAX_W-1:0] addr;
    logic                 bl32;
    logic                 masked;
    logic [PORT_W-1:0]    port;
    logic [SLOT_W-1:0]    slot;
    logic [MR_W-1:0]      mr_addr;
    logic [MR_W-1:0]      mr_data;
  } lx_cmd_t;

  // Power state of the channel as issued on the command bus
  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_PD     = 2'd1,
    PWR_SR     = 2'd2,
    PWR_SRPD   = 2'd3
  } lx_pwr_e;

  // ---------------------------------------------------------------------------
  // Chunks and candidates
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 write;
    logic [BANK_W-1:0]    bank;
    logic [ROW_MAX_W-1:0] row;
    logic [CCOL_W-1:0]    ccol;
    logic                 bl32;
    logic                 masked;
    logic [PORT_W-1:0]    port;
    logic [SLOT_W-1:0]    slot;
  } lx_chunk_t;

  // Rank keys, highest first: urgent, over age cap, row hit, QoS level
  localparam int RANK_W = 5;

  typedef struct packed {
    logic [QIDX_W-1:0]    qidx;
    logic [RANK_W-1:0]    rank;
    logic                 write;
    logic [ROW_MAX_W-1:0] row;
    logic [CCOL_W-1:0]    ccol;
    logic                 bl32;
    logic                 masked;
    logic [PORT_W-1:0]    port;
    logic [SLOT_W-1:0]    slot;
  } lx_cand_t;

  // ---------------------------------------------------------------------------
  // Operating point tables
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TIM_W-1:0]   t_rcd;
    logic [TIM_W-1:0]   t_rp_pb;
    logic [TIM_W-1:0]   t_rp_ab;
    logic [TIM_W-1:0]   t_ras;
    logic [TIM_W-1:0]   t_rrd;
    logic [TIM_W-1:0]   t_faw;
    logic [TIM_W-1:0]   t_ppd;
    logic [TIM_W-1:0]   t_ccd;
    logic [TIM_W-1:0]   t_ccdmw;
    logic [TIM_W-1:0]   t_wtr;
    logic [TIM_W-1:0]   t_rtw;
    logic [TIM_W-1:0]   t_rtp;
    logic [TIM_W-1:0]   t_wr;
    logic [TIM_W-1:0]   t_rfc_pb;
    logic [TIM_W-1:0]   t_rfc_ab;
    logic [TIM_W-1:0]   t_pbr2pbr;
    logic [TIM_W-1:0]   t_mrw;
    logic [TIM_W-1:0]   t_mrr;
    logic [TIM_W-1:0]   t_xp;
    logic [TIM_W-1:0]   t_cke;
    logic [TIM_W-1:0]   t_sr;
    logic [TIM_W-1:0]   t_xsr;
    logic [TIM_W-1:0]   t_fc;
    logic [TIM_W-1:0]   rl;
    logic [TIM_W-1:0]   wl;
    logic [PHYRL_W-1:0] phy_rl;
    logic [REFI_W-1:0]  t_refi;
  } lx_timing_t;

  localparam int NUM_TIM_REGS = 27;

  typedef struct packed {
    logic [MR_W-1:0] addr;
    logic [MR_W-1:0] data;
  } lx_mr_pair_t;

  typedef struct packed {
    lx_timing_t                     timing;
    logic [TCK_PS_W-1:0]            tck_ps;
    logic [7:0]                     pmic_code;
    logic [7:0]                     clk_sel;
    logic [TIM_W-1:0]               t_ckelck;
    logic [TIM_W-1:0]               t_ckckeh;
    logic [PRE_CNT_W-1:0]           pre_count;
    logic [SW_CNT_W-1:0]            sw_count;
    lx_mr_pair_t [PRE_MR_MAX-1:0]   pre_mr;
    lx_mr_pair_t [SW_MR_MAX-1:0]    sw_mr;
    logic [NUM_DLY-1:0][CODE_W-1:0] dly;
  } lx_point_t;

  // Delay code index is lane * 4 + kind
  localparam int DLY_CA = 0;
  localparam int DLY_WDQ = 1;
  localparam int DLY_RDQ = 2;
  localparam int DLY_RGATE = 3;

  // ---------------------------------------------------------------------------
  // Global configuration
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ROLE_STANDALONE = 2'd0,
    ROLE_LEADER     = 2'd1,
    ROLE_FOLLOWER   = 2'd2
  } lx_role_e;

  typedef struct packed {
    logic                            map_brc;
    logic                            map_xor;
    logic [QCNT_W-1:0]               wm_high;
    logic [QCNT_W-1:0]               wm_low;
    logic [AGE_W-1:0]                age_cap;
    logic [NUM_PORTS-1:0][QOS_W-1:0] qos;
    logic [15:0]                     page_idle;
    logic                            ref_all_bank;
    logic [RATE_W-1:0]               ref_rate;
    logic [LIMIT_W-1:0]              ref_postpone;
    logic [LIMIT_W-1:0]              ref_pullin;
    logic [15:0]                     pd_idle;
    logic                            sr_enable;
    logic [23:0]                     sr_idle;
    logic [15:0]                     init_t1;
    logic [15:0]                     init_t3;
    logic [15:0]                     init_t5;
    logic [MR_W-1:0]                 sp_addr;
    logic [2:0]                      sp_wr_bit;
    logic [2:0]                      sp_op_bit;
    logic [19:0]                     to_drain;
    logic [19:0]                     to_handshake;
    logic [19:0]                     to_peer;
    logic                            trn_win_en;
    logic                            trn_post_en;
    logic [15:0]                     trn_longest;
    logic [15:0]                     trn_release;
  } lx_gcfg_t;

  // Refresh rate codes (0.25x to 4x)
  localparam logic [RATE_W-1:0] RATE_QUARTER = 3'd0;
  localparam logic [RATE_W-1:0] RATE_HALF = 3'd1;
  localparam logic [RATE_W-1:0] RATE_ONE = 3'd2;
  localparam logic [RATE_W-1:0] RATE_TWO = 3'd3;
  localparam logic [RATE_W-1:0] RATE_FOUR = 3'd4;

  // ---------------------------------------------------------------------------
  // Status and interrupt bits
  // ---------------------------------------------------------------------------
  localparam int ST_INIT_DONE = 0;
  localparam int ST_MR_DONE = 1;
  localparam int ST_CHG_DONE = 2;
  localparam int ST_CHG_ABORT = 3;
  localparam int ST_DECERR = 8;
  localparam int ST_RD_MISSING = 9;
  localparam int ST_RD_UNEXPECTED = 10;
  localparam int ST_APB_ERR = 11;
  localparam int ST_DVFS_REJECT = 12;
  localparam int ST_PMIC_NACK = 13;
  localparam int ST_PMIC_TIMEOUT = 14;
  localparam int ST_CLK_NACK = 15;
  localparam int ST_CLK_TIMEOUT = 16;
  localparam int ST_DRAIN_TIMEOUT = 17;
  localparam int ST_PEER_TIMEOUT = 18;
  localparam int ST_FATAL = 19;
  localparam int ST_DONE_LATE = 20;
  localparam int ST_TRN_TIMEOUT = 21;

  localparam logic [31:0] ST_EVENT_BITS = 32'h0000_00ff;
  localparam logic [31:0] ST_ERROR_BITS = 32'hffff_ff00;

  // Abort and result codes of a frequency change
  typedef enum logic [1:0] {
    DVFS_NONE     = 2'd0,
    DVFS_DONE     = 2'd1,
    DVFS_ABORTED  = 2'd2,
    DVFS_REJECTED = 2'd3
  } lx_dvfs_result_e;

  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_PMIC_NACK     = 4'd1,
    CAUSE_PMIC_TIMEOUT  = 4'd2,
    CAUSE_CLK_NACK      = 4'd3,
    CAUSE_CLK_TIMEOUT   = 4'd4,
    CAUSE_DRAIN_TIMEOUT = 4'd5,
    CAUSE_PEER_TIMEOUT  = 4'd6,
    CAUSE_UNINIT        = 4'd7,
    CAUSE_FOLLOWER      = 4'd8,
    CAUSE_PEER_ABORT    = 4'd9,
    CAUSE_FATAL         = 4'd10
  } lx_cause_e;

  // Peer commands from leader to follower
  typedef enum logic [1:0] {
    PEER_NONE  = 2'd0,
    PEER_GO    = 2'd1,
    PEER_ABORT = 2'd2,
    PEER_FATAL = 2'd3
  } lx_peer_cmd_e;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_INIT = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ADDRMAP = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_QUEUE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_QOS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PAGE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_REFCTL = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_PDCTL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SRCTL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_T1 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_T3 = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_T5 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_SPDESC = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_MRCMD = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_MRRDATA = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_DLYCMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_DLYDATA = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_TO_DRAIN = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_TO_HS = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_TO_PEER = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_DVFS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_EVENT_MASK = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ERROR_MASK = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CHANGE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ABORT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REFRESH = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RDERR = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_TRNCTL = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_TRN_LONGEST = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_TRN_RELEASE = 12'h07c;

  localparam logic [31:0] ID_VALUE = 32'h4c58_0100;

  // Table n starts at TAB_BASE + n * TAB_STRIDE
  localparam logic [APB_ADDR_W-1:0] TAB_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] TAB_STRIDE = 12'h100;
  localparam logic [7:0] TAB_TIMING = 8'h00;
  localparam logic [7:0] TAB_TCK_PS = 8'h6c;
  localparam logic [7:0] TAB_PMIC_CODE = 8'h70;
  localparam logic [7:0] TAB_CLK_SEL = 8'h74;
  localparam logic [7:0] TAB_MR_COUNT = 8'h78;
  localparam logic [7:0] TAB_T_CKELCK = 8'h7c;
  localparam logic [7:0] TAB_T_CKCKEH = 8'hd0;
  localparam logic [7:0] TAB_PRE_MR = 8'h80;
  localparam logic [7:0] TAB_SW_MR = 8'hc0;
  localparam logic [7:0] TAB_DLY = 8'he0;

  // Timing register order in a table (word index from TAB_TIMING)
  localparam int TIX_RCD = 0;
  localparam int TIX_RP_PB = 1;
  localparam int TIX_RP_AB = 2;
  localparam int TIX_RAS = 3;
  localparam int TIX_RRD = 4;
  localparam int TIX_FAW = 5;
  localparam int TIX_PPD = 6;
  localparam int TIX_CCD = 7;
  localparam int TIX_CCDMW = 8;
  localparam int TIX_WTR = 9;
  localparam int TIX_RTW = 10;
  localparam int TIX_RTP = 11;
  localparam int TIX_WR = 12;
  localparam int TIX_RFC_PB = 13;
  localparam int TIX_RFC_AB = 14;
  localparam int TIX_PBR2PBR = 15;
  localparam int TIX_MRW = 16;
  localparam int TIX_MRR = 17;
  localparam int TIX_XP = 18;
  localparam int TIX_CKE = 19;
  localparam int TIX_SR = 20;
  localparam int TIX_XSR = 21;
  localparam int TIX_FC = 22;
  localparam int TIX_RL = 23;
  localparam int TIX_WL = 24;
  localparam int TIX_PHY_RL = 25;
  localparam int TIX_REFI = 26;

  // ---------------------------------------------------------------------------
  // Event strobes into the status register
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic init_done;
    logic mr_done;
    logic chg_done;
    logic chg_abort;
    logic decerr;
    logic rd_missing;
    logic rd_unexpected;
    logic dvfs_reject;
    logic pmic_nack;
    logic pmic_timeout;
    logic clk_nack;
    logic clk_timeout;
    logic drain_timeout;
    logic peer_timeout;
    logic fatal;
    logic done_late;
    logic trn_timeout;
    logic refresh_issued;
  } lx_evt_t;

endpackage
