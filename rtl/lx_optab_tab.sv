// =============================================================================
// lx_optab_tab.sv : shadow tables and active timing set
// =============================================================================

module lx_optab_tab
  import lx_pkg::*;
#(
    parameter int TAB_DATA_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Register access, word address inside the table space
    input  logic [   POINT_W-1:0] point_i,
    input  logic [           5:0] word_i,
    input  logic                  write_i,
    input  logic [TAB_DATA_W-1:0] wdata_i,
    input  logic [TAB_DATA_W-1:0] wmask_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,

    // Training engine write of one delay code of a point
    input logic                 trn_write_i,
    input logic [  POINT_W-1:0] trn_point_i,
    input logic [DLY_IDX_W-1:0] trn_idx_i,
    input logic [   CODE_W-1:0] trn_code_i,

    // Sequencer view and load
    input  logic       [POINT_W-1:0]             view_point_i,
    output lx_point_t                            view_o,
    input  logic                                 load_i,
    input  logic       [POINT_W-1:0]             load_point_i,
    input  logic       [POINT_W-1:0]             code_point_i,
    output lx_timing_t                           active_o,
    output logic       [NUM_DLY-1:0][CODE_W-1:0] load_codes_o
);

  // ---------------------------------------------------------------------------
  // Word layout
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 6;
  localparam int TIM12_REGS = TIX_PHY_RL;
  localparam int TIMING_W = $bits(lx_timing_t);

  localparam logic [WORD_W-1:0] W_PHY_RL = WORD_W'(TIX_PHY_RL);
  localparam logic [WORD_W-1:0] W_REFI = WORD_W'(TIX_REFI);
  localparam logic [WORD_W-1:0] W_TCK_PS = WORD_W'(TAB_TCK_PS >> 2);
  localparam logic [WORD_W-1:0] W_PMIC_CODE = WORD_W'(TAB_PMIC_CODE >> 2);
  localparam logic [WORD_W-1:0] W_CLK_SEL = WORD_W'(TAB_CLK_SEL >> 2);
  localparam logic [WORD_W-1:0] W_MR_COUNT = WORD_W'(TAB_MR_COUNT >> 2);
  localparam logic [WORD_W-1:0] W_CKELCK = WORD_W'(TAB_T_CKELCK >> 2);
  localparam logic [WORD_W-1:0] W_CKCKEH = WORD_W'(TAB_T_CKCKEH >> 2);
  localparam logic [WORD_W-1:0] W_PRE_MR = WORD_W'(TAB_PRE_MR >> 2);
  localparam logic [WORD_W-1:0] W_SW_MR = WORD_W'(TAB_SW_MR >> 2);
  localparam logic [WORD_W-1:0] W_DLY = WORD_W'(TAB_DLY >> 2);

  localparam int PRE_END = (int'(TAB_PRE_MR) >> 2) + PRE_MR_MAX;
  localparam int SW_END = (int'(TAB_SW_MR) >> 2) + SW_MR_MAX;
  localparam logic [WORD_W-1:0] W_PRE_END = WORD_W'(PRE_END);
  localparam logic [WORD_W-1:0] W_SW_END = WORD_W'(SW_END);

  // The twelve-bit timings sit at the top of lx_timing_t, t_rcd first
  typedef logic [TIM12_REGS*TIM_W-1:0] tim12_t;

  function automatic int tim12_lsb(logic [WORD_W-1:0] word);
    return (TIM12_REGS - 1 - int'(word)) * TIM_W;
  endfunction

  function automatic logic word_mapped(logic [WORD_W-1:0] word);
    return (word <= W_CKELCK) || (word == W_CKCKEH) ||
        ((word >= W_PRE_MR) && (word < W_PRE_END)) ||
        ((word >= W_SW_MR) && (word < W_SW_END)) ||
        (word >= W_DLY);
  endfunction

  function automatic logic [APB_DATA_W-1:0] word_read(lx_point_t t, logic [WORD_W-1:0] word);
    tim12_t                  tim12;
    logic   [APB_DATA_W-1:0] value;
    tim12 = t.timing[TIMING_W-1-:TIM12_REGS*TIM_W];
    value = '0;
    if (word < W_PHY_RL) begin
      value[TIM_W-1:0] = tim12[tim12_lsb(word)+:TIM_W];
    end else begin
      case (word)
        W_PHY_RL:    value[PHYRL_W-1:0] = t.timing.phy_rl;
        W_REFI:      value[REFI_W-1:0] = t.timing.t_refi;
        W_TCK_PS:    value[TCK_PS_W-1:0] = t.tck_ps;
        W_PMIC_CODE: value[7:0] = t.pmic_code;
        W_CLK_SEL:   value[7:0] = t.clk_sel;
        W_CKELCK:    value[TIM_W-1:0] = t.t_ckelck;
        W_CKCKEH:    value[TIM_W-1:0] = t.t_ckckeh;
        W_MR_COUNT:  value = {21'd0, t.sw_count, 3'd0, t.pre_count};
        default: begin
          if (word >= W_DLY) begin
            value[CODE_W-1:0] = t.dly[word-W_DLY];
          end else if (word >= W_SW_MR) begin
            value[15:0] = {t.sw_mr[2'(word-W_SW_MR)].data, t.sw_mr[2'(word-W_SW_MR)].addr};
          end else if (word >= W_PRE_MR) begin
            value[15:0] = {t.pre_mr[4'(word-W_PRE_MR)].data, t.pre_mr[4'(word-W_PRE_MR)].addr};
          end
        end
      endcase
    end
    return value;
  endfunction

  function automatic lx_point_t word_write(lx_point_t t, logic [WORD_W-1:0] word,
                                           logic [TAB_DATA_W-1:0] value);
    lx_point_t next;
    tim12_t    tim12;
    next  = t;
    tim12 = t.timing[TIMING_W-1-:TIM12_REGS*TIM_W];
    if (word < W_PHY_RL) begin
      tim12[tim12_lsb(word)+:TIM_W]             = value[TIM_W-1:0];
      next.timing[TIMING_W-1-:TIM12_REGS*TIM_W] = tim12;
    end else begin
      case (word)
        W_PHY_RL:    next.timing.phy_rl = value[PHYRL_W-1:0];
        W_REFI:      next.timing.t_refi = value[REFI_W-1:0];
        W_TCK_PS:    next.tck_ps = value[TCK_PS_W-1:0];
        W_PMIC_CODE: next.pmic_code = value[7:0];
        W_CLK_SEL:   next.clk_sel = value[7:0];
        W_CKELCK:    next.t_ckelck = value[TIM_W-1:0];
        W_CKCKEH:    next.t_ckckeh = value[TIM_W-1:0];
        W_MR_COUNT: begin
          next.pre_count = value[PRE_CNT_W-1:0];
          next.sw_count  = value[8+:SW_CNT_W];
        end
        default: begin
          if (word >= W_DLY) begin
            next.dly[word-W_DLY] = value[CODE_W-1:0];
          end else if (word >= W_SW_MR) begin
            next.sw_mr[2'(word-W_SW_MR)] = {value[7:0], value[15:8]};
          end else if (word >= W_PRE_MR) begin
            next.pre_mr[4'(word-W_PRE_MR)] = {value[7:0], value[15:8]};
          end
        end
      endcase
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow tables
  // ---------------------------------------------------------------------------
  lx_point_t  [NUM_POINTS-1:0] shadow;
  lx_timing_t                  active;
  logic       [APB_DATA_W-1:0] current;
  logic       [TAB_DATA_W-1:0] merged;

  assign hit_o   = word_mapped(word_i);
  assign current = word_read(shadow[point_i], word_i);
  assign rdata_o = current;
  assign merged  = (current[TAB_DATA_W-1:0] & ~wmask_i) | (wdata_i & wmask_i);

  // An APB write takes effect in its access cycle and completes in the next,
  // so an engine write of the same code in the access cycle is the earlier
  // of the two and gives way. In the completion cycle the engine's is later.
  logic apb_same_code;

  assign apb_same_code = write_i && wmask_i[0] && (point_i == trn_point_i) &&
      (word_i == W_DLY + WORD_W'(trn_idx_i));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      if (write_i) shadow[point_i] <= word_write(shadow[point_i], word_i, merged);
      if (trn_write_i && !apb_same_code) shadow[trn_point_i].dly[trn_idx_i] <= trn_code_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Active set and sequencer view
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else if (load_i) begin
      active <= shadow[load_point_i].timing;
    end
  end

  assign active_o     = active;
  assign view_o       = shadow[view_point_i];
  assign load_codes_o = shadow[code_point_i].dly;

endmodule
