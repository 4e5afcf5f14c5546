// =============================================================================
// lx_bank_timers.sv : bank and channel timing counters
// =============================================================================

module lx_bank_timers
  import lx_pkg::*;
#(
    parameter int CNT_W = TIM_W + 2
) (
    input logic clk,
    input logic rst_n,

    input lx_timing_t timing,
    input logic       clear,

    // Commands decided this cycle
    input logic                     long_valid,
    input lx_cmd_e                  long_cmd,
    input logic    [ NUM_BANKS-1:0] long_bank,
    input logic                     long_bl32,
    input logic                     long_masked,
    input logic                     long_switch,
    input logic    [NUM_PHASES-1:0] long_phase,
    input logic                     short_valid,
    input lx_cmd_e                  short_cmd,
    input logic    [ NUM_BANKS-1:0] short_bank,
    input logic    [NUM_PHASES-1:0] short_phase,

    // Commands chosen for the next cycle, used only for readiness
    input logic                    pend_long_valid,
    input lx_cmd_e                 pend_long_cmd,
    input logic    [NUM_BANKS-1:0] pend_long_bank,
    input logic                    pend_long_bl32,
    input logic                    pend_long_masked,
    input logic                    pend_long_switch,
    input logic                    pend_short_valid,
    input lx_cmd_e                 pend_short_cmd,
    input logic    [NUM_BANKS-1:0] pend_short_bank,

    // Allowed phases in this cycle
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] act_now,
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] rd_now,
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] wr_now,
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] wrm_now,
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] pre_now,
    output logic [ NUM_BANKS-1:0][NUM_PHASES-1:0] refpb_now,
    output logic [NUM_PHASES-1:0]                 prea_now,
    output logic [NUM_PHASES-1:0]                 allbank_now,
    output logic [NUM_PHASES-1:0]                 mrr_now,
    output logic [NUM_PHASES-1:0]                 srx_now,
    output logic [NUM_PHASES-1:0]                 pde_now,
    output logic [NUM_PHASES-1:0]                 pdx_now,

    // Ready in the next cycle
    output logic [NUM_BANKS-1:0] act_ready,
    output logic [NUM_BANKS-1:0] rd_ready,
    output logic [NUM_BANKS-1:0] wr_ready,
    output logic [NUM_BANKS-1:0] wrm_ready,
    output logic [NUM_BANKS-1:0] pre_ready,
    output logic [NUM_BANKS-1:0] refpb_ready,
    output logic                 prea_ready,
    output logic                 allbank_ready,
    output logic                 mrr_ready,
    output logic                 srx_ready,
    output logic                 pde_ready,
    output logic                 pdx_ready,

    // Gap of at most two and three CK, for same-cycle pairs
    output logic [1:0] pair_rrd,
    output logic [1:0] pair_rpab,
    output logic [1:0] pair_rfcpb,
    output logic [1:0] pair_rfcab
);

  localparam int LE_W = 16;
  localparam int NUM_FAW = 4;
  localparam int FAW_W = 2;
  localparam logic [CNT_W-1:0] PHASE_CK = CNT_W'(NUM_PHASES);
  localparam logic [FAW_W-1:0] FAW_STEP = FAW_W'(1'b1);

  // ---------------------------------------------------------------------------
  // Gap table
  // ---------------------------------------------------------------------------
  localparam int GAP_RCD = 0;
  localparam int GAP_RAS = 1;
  localparam int GAP_RRD = 2;
  localparam int GAP_FAW = 3;
  localparam int GAP_RTP16 = 4;
  localparam int GAP_RTP32 = 5;
  localparam int GAP_WRP16 = 6;
  localparam int GAP_WRP32 = 7;
  localparam int GAP_CCD16 = 8;
  localparam int GAP_CCD32 = 9;
  localparam int GAP_RTW16 = 10;
  localparam int GAP_RTW32 = 11;
  localparam int GAP_WTR16 = 12;
  localparam int GAP_WTR32 = 13;
  localparam int GAP_CCDMW = 14;
  localparam int GAP_MRW = 15;
  localparam int GAP_MRR = 16;
  localparam int GAP_RPPB = 17;
  localparam int GAP_RPAB = 18;
  localparam int GAP_PPD = 19;
  localparam int GAP_RFCPB = 20;
  localparam int GAP_RFCAB = 21;
  localparam int GAP_PBR = 22;
  localparam int GAP_XP = 23;
  localparam int GAP_XSR = 24;
  localparam int GAP_SR = 25;
  localparam int GAP_CKE = 26;
  localparam int GAP_FC = 27;
  localparam int NUM_GAPS = 28;

  localparam logic [5:0] HALF_BL16 = 6'd8;
  localparam logic [5:0] HALF_BL32 = 6'd16;

  // a + b + c - d, clamped to zero
  function automatic logic [CNT_W-1:0] gap_sum(input logic [TIM_W-1:0] a, input logic [TIM_W-1:0] b,
                                               input logic [5:0] c, input logic [TIM_W-1:0] d);
    logic [CNT_W:0] total;
    total = {3'b000, a} + {3'b000, b} + {{(CNT_W - 5) {1'b0}}, c};
    return (total > {3'b000, d}) ? CNT_W'(total - {3'b000, d}) : '0;
  endfunction

  function automatic logic [CNT_W-1:0] gap_max(input logic [CNT_W-1:0] a,
                                               input logic [CNT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  logic [NUM_GAPS-1:0][     CNT_W-1:0]            gap;
  logic [NUM_GAPS-1:0][      LE_W-1:0]            gap_le;
  logic [NUM_GAPS-1:0][NUM_PHASES-1:0][CNT_W-1:0] gap_lat;

  // Two register stages: the active set only changes while the channel is
  // parked, and commands are held off while these settle.
  always_ff @(posedge clk) begin
    gap[GAP_RCD] <= gap_sum(timing.t_rcd, '0, '0, '0);
    gap[GAP_RAS] <= gap_sum(timing.t_ras, '0, '0, '0);
    gap[GAP_RRD] <= gap_sum(timing.t_rrd, '0, '0, '0);
    gap[GAP_FAW] <= gap_sum(timing.t_faw, '0, '0, '0);
    gap[GAP_RTP16] <= gap_sum(timing.t_rtp, '0, HALF_BL16, TIM_W'(8));
    gap[GAP_RTP32] <= gap_sum(timing.t_rtp, '0, HALF_BL32, TIM_W'(8));
    gap[GAP_WRP16] <= gap_sum(timing.wl, timing.t_wr, HALF_BL16, '0);
    gap[GAP_WRP32] <= gap_sum(timing.wl, timing.t_wr, HALF_BL32, '0);
    gap[GAP_CCD16] <= gap_sum(timing.t_ccd, '0, '0, '0);
    gap[GAP_CCD32] <= gap_sum(timing.t_ccd, timing.t_ccd, '0, '0);
    gap[GAP_RTW16] <= gap_max(
        gap_sum(timing.rl, timing.t_rtw, HALF_BL16, timing.wl), gap_sum(timing.t_ccd, '0, '0, '0)
    );
    gap[GAP_RTW32] <= gap_max(
        gap_sum(
            timing.rl, timing.t_rtw, HALF_BL32, timing.wl
        ),
        gap_sum(
            timing.t_ccd, timing.t_ccd, '0, '0)
    );
    gap[GAP_WTR16] <= gap_sum(timing.wl, timing.t_wtr, HALF_BL16, '0);
    gap[GAP_WTR32] <= gap_sum(timing.wl, timing.t_wtr, HALF_BL32, '0);
    gap[GAP_CCDMW] <= gap_sum(timing.t_ccdmw, '0, '0, '0);
    gap[GAP_MRW] <= gap_sum(timing.t_mrw, '0, '0, '0);
    gap[GAP_MRR] <= gap_sum(timing.t_mrr, '0, '0, '0);
    gap[GAP_RPPB] <= gap_sum(timing.t_rp_pb, '0, '0, '0);
    gap[GAP_RPAB] <= gap_sum(timing.t_rp_ab, '0, '0, '0);
    gap[GAP_PPD] <= gap_sum(timing.t_ppd, '0, '0, '0);
    gap[GAP_RFCPB] <= gap_sum(timing.t_rfc_pb, '0, '0, '0);
    gap[GAP_RFCAB] <= gap_sum(timing.t_rfc_ab, '0, '0, '0);
    gap[GAP_PBR] <= gap_sum(timing.t_pbr2pbr, '0, '0, '0);
    gap[GAP_XP] <= gap_sum(timing.t_xp, '0, '0, '0);
    gap[GAP_XSR] <= gap_sum(timing.t_xsr, '0, '0, '0);
    gap[GAP_SR] <= gap_sum(timing.t_sr, '0, '0, '0);
    gap[GAP_CKE] <= gap_sum(timing.t_cke, '0, '0, '0);
    gap[GAP_FC] <= gap_sum(timing.t_fc, '0, '0, '0);
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GAPS; g++) begin
      for (int k = 0; k < LE_W; k++) gap_le[g][k] <= (gap[g] <= CNT_W'($unsigned(k)));
    end
  end

  // Count one cycle after a load at phase q
  always_comb begin
    for (int g = 0; g < NUM_GAPS; g++) begin
      for (int q = 0; q < NUM_PHASES; q++) begin
        gap_lat[g][q] = (gap[g] + CNT_W'($unsigned(q)) > PHASE_CK) ?
            gap[g] + CNT_W'($unsigned(q)) - PHASE_CK : '0;
      end
    end
  end

  assign pair_rrd   = gap_le[GAP_RRD][3:2];
  assign pair_rpab  = gap_le[GAP_RPAB][3:2];
  assign pair_rfcpb = gap_le[GAP_RFCPB][3:2];
  assign pair_rfcab = gap_le[GAP_RFCAB][3:2];

  // The PHY read latency and refresh interval are timed elsewhere
  logic unused_timing;
  assign unused_timing = ^{timing.phy_rl, timing.t_refi};

  // ---------------------------------------------------------------------------
  // Source decode
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic act;
    logic rd16;
    logic rd32;
    logic wr16;
    logic wr32;
    logic wrm;
    logic mrw;
    logic mrr;
  } long_src_t;

  typedef struct packed {
    logic pre;
    logic prea;
    logic refpb;
    logic refab;
    logic sre;
    logic srx;
    logic pde;
    logic pdx;
  } short_src_t;

  function automatic long_src_t decode_long(input logic valid, input lx_cmd_e code,
                                            input logic bl32, input logic masked);
    long_src_t src;
    src.act  = valid && code == CMD_ACT;
    src.rd16 = valid && code == CMD_RD && !bl32;
    src.rd32 = valid && code == CMD_RD && bl32;
    src.wr16 = valid && code == CMD_WR && !bl32;
    src.wr32 = valid && code == CMD_WR && bl32;
    src.wrm  = valid && code == CMD_WR && masked;
    src.mrw  = valid && code == CMD_MRW;
    src.mrr  = valid && code == CMD_MRR;
    return src;
  endfunction

  function automatic short_src_t decode_short(input logic valid, input lx_cmd_e code);
    short_src_t src;
    src.pre   = valid && code == CMD_PRE;
    src.prea  = valid && code == CMD_PREA;
    src.refpb = valid && code == CMD_REFPB;
    src.refab = valid && code == CMD_REFAB;
    src.sre   = valid && code == CMD_SRE;
    src.srx   = valid && code == CMD_SRX;
    src.pde   = valid && code == CMD_PDE;
    src.pdx   = valid && code == CMD_PDX;
    return src;
  endfunction

  long_src_t  ld_long;
  short_src_t ld_short;
  long_src_t  pd_long;
  short_src_t pd_short;

  assign ld_long  = decode_long(long_valid, long_cmd, long_bl32, long_masked);
  assign ld_short = decode_short(short_valid, short_cmd);
  assign pd_long  = decode_long(pend_long_valid, pend_long_cmd, pend_long_bl32, pend_long_masked);
  assign pd_short = decode_short(pend_short_valid, pend_short_cmd);

  // ---------------------------------------------------------------------------
  // Counter widths
  // ---------------------------------------------------------------------------
  // A gap of one timing field fits the field's width, and a restart count one
  // bit more. Only sums of fields need the full width.
  localparam int FIELD_W = TIM_W;
  localparam int RESTART_W = TIM_W + 1;

  logic [NUM_GAPS-1:0][NUM_PHASES-1:0][FIELD_W-1:0] field_lat;

  always_comb begin
    for (int g = 0; g < NUM_GAPS; g++) begin
      for (int q = 0; q < NUM_PHASES; q++) field_lat[g][q] = gap_lat[g][q][FIELD_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank counters
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] bank_act_ok;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] bank_col_ok;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] bank_ras_ok;
  logic [NUM_BANKS-1:0][NUM_PHASES-1:0] bank_c2p_ok;
  logic [NUM_BANKS-1:0]                 bank_act_rdy;
  logic [NUM_BANKS-1:0]                 bank_col_rdy;
  logic [NUM_BANKS-1:0]                 bank_ras_rdy;
  logic [NUM_BANKS-1:0]                 bank_c2p_rdy;

  // PRE or REFPB to ACT and REFPB
  lx_bank_timer_group #(
      .NUM_CNT(NUM_BANKS),
      .NUM_SRC(2),
      .CNT_W  (FIELD_W)
  ) u_act (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    ({gap_le[GAP_RFCPB], gap_le[GAP_RPPB]}),
      .src_lat   ({field_lat[GAP_RFCPB], field_lat[GAP_RPPB]}),
      .load_sel  ({ld_short.refpb, ld_short.pre}),
      .load_phase(short_phase),
      .pend_sel  ({pd_short.refpb, pd_short.pre}),
      .load_cnt  (short_bank),
      .pend_cnt  (pend_short_bank),
      .allowed   (bank_act_ok),
      .ready_next(bank_act_rdy)
  );

  // ACT to RD and WR
  lx_bank_timer_group #(
      .NUM_CNT(NUM_BANKS),
      .NUM_SRC(1),
      .CNT_W  (FIELD_W)
  ) u_rcd (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    (gap_le[GAP_RCD]),
      .src_lat   (field_lat[GAP_RCD]),
      .load_sel  (ld_long.act),
      .load_phase(long_phase),
      .pend_sel  (pd_long.act),
      .load_cnt  (long_bank),
      .pend_cnt  (pend_long_bank),
      .allowed   (bank_col_ok),
      .ready_next(bank_col_rdy)
  );

  // ACT to PRE
  lx_bank_timer_group #(
      .NUM_CNT(NUM_BANKS),
      .NUM_SRC(1),
      .CNT_W  (FIELD_W)
  ) u_ras (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    (gap_le[GAP_RAS]),
      .src_lat   (field_lat[GAP_RAS]),
      .load_sel  (ld_long.act),
      .load_phase(long_phase),
      .pend_sel  (pd_long.act),
      .load_cnt  (long_bank),
      .pend_cnt  (pend_long_bank),
      .allowed   (bank_ras_ok),
      .ready_next(bank_ras_rdy)
  );

  // RD and WR to PRE
  lx_bank_timer_group #(
      .NUM_CNT(NUM_BANKS),
      .NUM_SRC(4),
      .CNT_W  (CNT_W)
  ) u_c2p (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    ({gap_le[GAP_WRP32], gap_le[GAP_WRP16], gap_le[GAP_RTP32], gap_le[GAP_RTP16]}),
      .src_lat   ({gap_lat[GAP_WRP32], gap_lat[GAP_WRP16], gap_lat[GAP_RTP32], gap_lat[GAP_RTP16]}),
      .load_sel  ({ld_long.wr32, ld_long.wr16, ld_long.rd32, ld_long.rd16}),
      .load_phase(long_phase),
      .pend_sel  ({pd_long.wr32, pd_long.wr16, pd_long.rd32, pd_long.rd16}),
      .load_cnt  (long_bank),
      .pend_cnt  (pend_long_bank),
      .allowed   (bank_c2p_ok),
      .ready_next(bank_c2p_rdy)
  );

  // ---------------------------------------------------------------------------
  // Channel counters with several sources
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] rd_ok;
  logic [NUM_PHASES-1:0] wr_ok;
  logic [NUM_PHASES-1:0] mr_ok;
  logic                  rd_rdy;
  logic                  wr_rdy;
  logic                  mr_rdy;

  // Column and MRR to RD and MRR
  lx_bank_timer_group #(
      .NUM_CNT(1),
      .NUM_SRC(5),
      .CNT_W  (CNT_W)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .restart(1'b0),
      .restart_ck('0),
      .src_le({
        gap_le[GAP_CCD16],
        gap_le[GAP_WTR32],
        gap_le[GAP_WTR16],
        gap_le[GAP_CCD32],
        gap_le[GAP_CCD16]
      }),
      .src_lat({
        gap_lat[GAP_CCD16],
        gap_lat[GAP_WTR32],
        gap_lat[GAP_WTR16],
        gap_lat[GAP_CCD32],
        gap_lat[GAP_CCD16]
      }),
      .load_sel({ld_long.mrr, ld_long.wr32, ld_long.wr16, ld_long.rd32, ld_long.rd16}),
      .load_phase(long_phase),
      .pend_sel({pd_long.mrr, pd_long.wr32, pd_long.wr16, pd_long.rd32, pd_long.rd16}),
      .load_cnt(1'b1),
      .pend_cnt(1'b1),
      .allowed(rd_ok),
      .ready_next(rd_rdy)
  );

  // Column and MRR to WR
  lx_bank_timer_group #(
      .NUM_CNT(1),
      .NUM_SRC(5),
      .CNT_W  (CNT_W)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .restart(1'b0),
      .restart_ck('0),
      .src_le({
        gap_le[GAP_RTW16],
        gap_le[GAP_CCD32],
        gap_le[GAP_CCD16],
        gap_le[GAP_RTW32],
        gap_le[GAP_RTW16]
      }),
      .src_lat({
        gap_lat[GAP_RTW16],
        gap_lat[GAP_CCD32],
        gap_lat[GAP_CCD16],
        gap_lat[GAP_RTW32],
        gap_lat[GAP_RTW16]
      }),
      .load_sel({ld_long.mrr, ld_long.wr32, ld_long.wr16, ld_long.rd32, ld_long.rd16}),
      .load_phase(long_phase),
      .pend_sel({pd_long.mrr, pd_long.wr32, pd_long.wr16, pd_long.rd32, pd_long.rd16}),
      .load_cnt(1'b1),
      .pend_cnt(1'b1),
      .allowed(wr_ok),
      .ready_next(wr_rdy)
  );

  // MRW and MRR to any command
  lx_bank_timer_group #(
      .NUM_CNT(1),
      .NUM_SRC(2),
      .CNT_W  (FIELD_W)
  ) u_mr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    ({gap_le[GAP_MRR], gap_le[GAP_MRW]}),
      .src_lat   ({field_lat[GAP_MRR], field_lat[GAP_MRW]}),
      .load_sel  ({ld_long.mrr, ld_long.mrw}),
      .load_phase(long_phase),
      .pend_sel  ({pd_long.mrr, pd_long.mrw}),
      .load_cnt  (1'b1),
      .pend_cnt  (1'b1),
      .allowed   (mr_ok),
      .ready_next(mr_rdy)
  );

  logic [NUM_PHASES-1:0] any_ok;
  logic                  any_rdy;

  // REFAB and PDX to any command
  lx_bank_timer_group #(
      .NUM_CNT(1),
      .NUM_SRC(2),
      .CNT_W  (FIELD_W)
  ) u_any (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    ({gap_le[GAP_XP], gap_le[GAP_RFCAB]}),
      .src_lat   ({field_lat[GAP_XP], field_lat[GAP_RFCAB]}),
      .load_sel  ({ld_short.pdx, ld_short.refab}),
      .load_phase(short_phase),
      .pend_sel  ({pd_short.pdx, pd_short.refab}),
      .load_cnt  (1'b1),
      .pend_cnt  (1'b1),
      .allowed   (any_ok),
      .ready_next(any_rdy)
  );

  // ---------------------------------------------------------------------------
  // Four-activate window
  // ---------------------------------------------------------------------------
  // Each slot holds the window of one of the last four ACTs. The oldest slot
  // must have run out before the next ACT, which then takes it over.
  logic [     FAW_W-1:0]                 faw_oldest;
  logic [   NUM_FAW-1:0]                 faw_load;
  logic [   NUM_FAW-1:0][NUM_PHASES-1:0] faw_slot_ok;
  logic [   NUM_FAW-1:0]                 faw_slot_rdy;
  logic [NUM_PHASES-1:0]                 faw_ok;
  logic                                  faw_rdy;

  always_comb begin
    for (int k = 0; k < NUM_FAW; k++) faw_load[k] = faw_oldest == FAW_W'($unsigned(k));
  end

  lx_bank_timer_group #(
      .NUM_CNT(NUM_FAW),
      .NUM_SRC(1),
      .CNT_W  (FIELD_W)
  ) u_faw (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .restart   (1'b0),
      .restart_ck('0),
      .src_le    (gap_le[GAP_FAW]),
      .src_lat   (field_lat[GAP_FAW]),
      .load_sel  (ld_long.act),
      .load_phase(long_phase),
      .pend_sel  (1'b0),
      .load_cnt  (faw_load),
      .pend_cnt  ('0),
      .allowed   (faw_slot_ok),
      .ready_next(faw_slot_rdy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) faw_oldest <= '0;
    else if (ld_long.act) faw_oldest <= faw_oldest + FAW_STEP;
  end

  assign faw_ok  = faw_slot_ok[faw_oldest];
  assign faw_rdy = pd_long.act ? faw_slot_rdy[faw_oldest+FAW_STEP] : faw_slot_rdy[faw_oldest];

  // ---------------------------------------------------------------------------
  // Channel counters with one source
  // ---------------------------------------------------------------------------
  localparam int CH_RRD_ACT = 0;  // ACT to ACT and REFPB
  localparam int CH_MWR = 1;  // masked WR to masked WR
  localparam int CH_RRD_REF = 2;  // REFPB to ACT
  localparam int CH_PBR = 3;  // REFPB to REFPB
  localparam int CH_PPD = 4;  // PRE and PREA to PRE and PREA
  localparam int CH_RPAB = 5;  // PREA to ACT, REFPB and all-bank commands
  localparam int CH_RPPB = 6;  // PRE to all-bank commands
  localparam int CH_RFCPB = 7;  // REFPB to PREA and all-bank commands
  localparam int CH_XSR = 8;  // SRX to any command but PDE
  localparam int CH_SR = 9;  // SRE to SRX
  localparam int CH_CKE = 10;  // PDE to PDX
  localparam int CH_FC = 11;  // set-point switch to any command
  localparam int NUM_CH = 12;

  localparam int CH_GAP[NUM_CH] = '{
      GAP_RRD,
      GAP_CCDMW,
      GAP_RRD,
      GAP_PBR,
      GAP_PPD,
      GAP_RPAB,
      GAP_RPPB,
      GAP_RFCPB,
      GAP_XSR,
      GAP_SR,
      GAP_CKE,
      GAP_FC
  };

  // A clear comes while the channel sits in self-refresh power-down, and it
  // must not shorten tSR or tCKE. These two counters restart at the new set
  // instead, and keep the old count when that is longer.
  localparam logic [NUM_CH-1:0] CH_RESTART = NUM_CH'((1 << CH_SR) | (1 << CH_CKE));

  logic [NUM_CH-1:0]                 ch_load;
  logic [NUM_CH-1:0]                 ch_pend;
  logic [NUM_CH-1:0]                 ch_long;
  logic [NUM_CH-1:0][     CNT_W-1:0] ch_restart_ck;
  logic [NUM_CH-1:0][NUM_PHASES-1:0] ch_ok;
  logic [NUM_CH-1:0]                 ch_rdy;

  always_comb begin
    ch_restart_ck         = '0;
    ch_restart_ck[CH_SR]  = CNT_W'(timing.t_sr);
    ch_restart_ck[CH_CKE] = CNT_W'(timing.t_cke);
  end

  always_comb begin
    ch_load             = '0;
    ch_pend             = '0;
    ch_long             = '0;
    ch_long[CH_RRD_ACT] = 1'b1;
    ch_long[CH_MWR]     = 1'b1;
    ch_long[CH_FC]      = 1'b1;

    ch_load[CH_RRD_ACT] = ld_long.act;
    ch_load[CH_MWR]     = ld_long.wrm;
    ch_load[CH_RRD_REF] = ld_short.refpb;
    ch_load[CH_PBR]     = ld_short.refpb;
    ch_load[CH_PPD]     = ld_short.pre | ld_short.prea;
    ch_load[CH_RPAB]    = ld_short.prea;
    ch_load[CH_RPPB]    = ld_short.pre;
    ch_load[CH_RFCPB]   = ld_short.refpb;
    ch_load[CH_XSR]     = ld_short.srx;
    ch_load[CH_SR]      = ld_short.sre;
    ch_load[CH_CKE]     = ld_short.pde;
    ch_load[CH_FC]      = ld_long.mrw && long_switch;

    ch_pend[CH_RRD_ACT] = pd_long.act;
    ch_pend[CH_MWR]     = pd_long.wrm;
    ch_pend[CH_RRD_REF] = pd_short.refpb;
    ch_pend[CH_PBR]     = pd_short.refpb;
    ch_pend[CH_PPD]     = pd_short.pre | pd_short.prea;
    ch_pend[CH_RPAB]    = pd_short.prea;
    ch_pend[CH_RPPB]    = pd_short.pre;
    ch_pend[CH_RFCPB]   = pd_short.refpb;
    ch_pend[CH_XSR]     = pd_short.srx;
    ch_pend[CH_SR]      = pd_short.sre;
    ch_pend[CH_CKE]     = pd_short.pde;
    ch_pend[CH_FC]      = pd_long.mrw && pend_long_switch;
  end

  for (genvar k = 0; k < NUM_CH; k++) begin : g_chan
    localparam int WIDTH = CH_RESTART[k] ? RESTART_W : FIELD_W;

    logic [NUM_PHASES-1:0][WIDTH-1:0] ch_lat;

    always_comb begin
      for (int q = 0; q < NUM_PHASES; q++) ch_lat[q] = gap_lat[CH_GAP[k]][q][WIDTH-1:0];
    end

    lx_bank_timer_group #(
        .NUM_CNT(1),
        .NUM_SRC(1),
        .CNT_W  (WIDTH)
    ) u_timer (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear && !CH_RESTART[k]),
        .restart   (clear && CH_RESTART[k]),
        .restart_ck(ch_restart_ck[k][WIDTH-1:0]),
        .src_le    (gap_le[CH_GAP[k]]),
        .src_lat   (ch_lat),
        .load_sel  (ch_load[k]),
        .load_phase(ch_long[k] ? long_phase : short_phase),
        .pend_sel  (ch_pend[k]),
        .load_cnt  (1'b1),
        .pend_cnt  (1'b1),
        .allowed   (ch_ok[k]),
        .ready_next(ch_rdy[k])
    );
  end

  // ---------------------------------------------------------------------------
  // CA bus
  // ---------------------------------------------------------------------------
  // A four-CK command at phase q holds the CA bus up to phase q of the next
  // cycle, and a two-CK command at phase 3 up to phase 1.
  logic [NUM_PHASES-1:0] ca_ok;
  logic [NUM_PHASES-1:0] ca_after_long;

  always_comb begin
    ca_after_long = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      for (int q = 0; q <= p; q++) ca_after_long[p] = ca_after_long[p] | long_phase[q];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ca_ok <= '1;
    else if (long_valid) ca_ok <= ca_after_long;
    else if (short_valid && short_phase[NUM_PHASES-1]) ca_ok <= 4'b1110;
    else ca_ok <= '1;
  end

  // ---------------------------------------------------------------------------
  // Command gates
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] common_ok;
  logic [NUM_PHASES-1:0] awake_ok;
  logic [NUM_PHASES-1:0] all_pre_ok;
  logic                  common_rdy;
  logic                  awake_rdy;
  logic                  all_pre_rdy;

  assign common_ok  = mr_ok & any_ok & ch_ok[CH_FC] & ca_ok;
  assign awake_ok   = common_ok & ch_ok[CH_XSR];
  assign common_rdy = mr_rdy & any_rdy & ch_rdy[CH_FC];
  assign awake_rdy  = common_rdy & ch_rdy[CH_XSR];

  always_comb begin
    all_pre_ok  = '1;
    all_pre_rdy = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      all_pre_ok  = all_pre_ok & bank_ras_ok[b] & bank_c2p_ok[b];
      all_pre_rdy = all_pre_rdy & bank_ras_rdy[b] & bank_c2p_rdy[b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_gate
    assign act_now[b] = bank_act_ok[b] & ch_ok[CH_RRD_ACT] & ch_ok[CH_RRD_REF] & ch_ok[CH_RPAB] & faw_ok & awake_ok;
    assign rd_now[b] = bank_col_ok[b] & rd_ok & awake_ok;
    assign wr_now[b] = bank_col_ok[b] & wr_ok & awake_ok;
    assign wrm_now[b] = bank_col_ok[b] & wr_ok & ch_ok[CH_MWR] & awake_ok;
    assign pre_now[b] = bank_ras_ok[b] & bank_c2p_ok[b] & ch_ok[CH_PPD] & awake_ok;
    assign refpb_now[b] = bank_act_ok[b] & ch_ok[CH_RRD_ACT] & ch_ok[CH_PBR] & ch_ok[CH_RPAB] & awake_ok;

    assign act_ready[b]   = bank_act_rdy[b] & ch_rdy[CH_RRD_ACT] & ch_rdy[CH_RRD_REF] & ch_rdy[CH_RPAB] & faw_rdy
                            & awake_rdy;
    assign rd_ready[b] = bank_col_rdy[b] & rd_rdy & awake_rdy;
    assign wr_ready[b] = bank_col_rdy[b] & wr_rdy & awake_rdy;
    assign wrm_ready[b] = bank_col_rdy[b] & wr_rdy & ch_rdy[CH_MWR] & awake_rdy;
    assign pre_ready[b] = bank_ras_rdy[b] & bank_c2p_rdy[b] & ch_rdy[CH_PPD] & awake_rdy;
    assign refpb_ready[b] = bank_act_rdy[b] & ch_rdy[CH_RRD_ACT] & ch_rdy[CH_PBR] & ch_rdy[CH_RPAB] & awake_rdy;
  end

  assign prea_now      = all_pre_ok & ch_ok[CH_PPD] & ch_ok[CH_RFCPB] & awake_ok;
  assign allbank_now   = ch_ok[CH_RPAB] & ch_ok[CH_RPPB] & ch_ok[CH_RFCPB] & awake_ok;
  assign mrr_now       = allbank_now & rd_ok;
  assign srx_now       = ch_ok[CH_SR] & awake_ok;
  assign pde_now       = common_ok;
  assign pdx_now       = ch_ok[CH_CKE] & awake_ok;

  assign prea_ready    = all_pre_rdy & ch_rdy[CH_PPD] & ch_rdy[CH_RFCPB] & awake_rdy;
  assign allbank_ready = ch_rdy[CH_RPAB] & ch_rdy[CH_RPPB] & ch_rdy[CH_RFCPB] & awake_rdy;
  assign mrr_ready     = allbank_ready & rd_rdy;
  assign srx_ready     = ch_rdy[CH_SR] & awake_rdy;
  assign pde_ready     = common_rdy;
  assign pdx_ready     = ch_rdy[CH_CKE] & awake_rdy;

endmodule
