// =============================================================================
// lx_fsc_init.sv : initialization and firmware MR commands
// =============================================================================

module lx_fsc_init
  import lx_pkg::*;
  import lx_fsc_pkg::*;
#(
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Firmware requests
    input logic               init_req_i,
    input logic [POINT_W-1:0] boot_point_i,
    input logic [       15:0] init_t1_i,
    input logic [       15:0] init_t3_i,
    input logic [       15:0] init_t5_i,
    input logic               mr_req_i,
    input logic               mr_read_i,
    input logic               change_idle_i,
    input logic               fsp_op_i,

    // Sequence
    input  logic         [ PRE_CNT_W-1:0] pre_count_i,
    input  logic         [  SW_CNT_W-1:0] sw_count_i,
    input  logic                          acked_i,
    input  logic                          load_done_i,
    input  lx_pwr_e                       pwr_state_i,
    input  logic                          mrr_valid_i,
    input  logic         [      MR_W-1:0] mrr_data_i,
    output logic                          active_o,
    output lx_fsc_kind_e                  kind_o,
    output logic         [LIST_IDX_W-1:0] index_o,
    output logic                          cmd_load_o,
    output logic                          wr_sel_o,
    output logic                          op_sel_o,
    output logic                          load_req_o,
    output logic                          pm_block_o,
    output logic                          pm_wake_o,

    // Status
    output logic               init_busy_o,
    output logic               init_done_o,
    output logic [POINT_W-1:0] boot_point_o,
    output logic               init_start_o,
    output logic               init_finish_o,
    output logic               mr_busy_o,
    output logic               mr_waiting_o,
    output logic [   MR_W-1:0] mrr_data_o,
    output logic               mr_finish_o,
    output logic               dram_reset_n_o
);

  typedef enum logic [3:0] {
    I_IDLE,
    I_RESET,
    I_RELEASE,
    I_LOAD,
    I_PDX,
    I_WAKE,
    I_DESC,
    I_PRE,
    I_SW,
    I_FINAL,
    I_MR_WAKE,
    I_MR_CMD,
    I_MR_DATA
  } init_state_e;

  init_state_e                 state;
  init_state_e                 state_d;
  logic                        settled;
  logic        [PRE_CNT_W-1:0] index;
  logic        [PRE_CNT_W-1:0] index_d;
  logic        [PRE_CNT_W-1:0] index_next;
  logic        [  TIMER_W-1:0] timer;
  logic        [  TIMER_W-1:0] timer_value;
  logic                        timer_load;
  logic                        timer_zero;
  logic                        init_busy;
  logic                        init_done;
  logic        [  POINT_W-1:0] boot_point;
  logic                        dram_reset_n;
  logic                        mr_pending;
  logic        [     MR_W-1:0] mrr_data;
  logic                        load_req;
  logic                        mr_waiting;
  logic                        awake;
  logic                        pre_more;
  logic                        sw_more;
  logic                        start_init;
  logic                        release_reset;
  logic                        finish_init;
  logic                        finish_mr;
  logic                        load_start;

  assign mr_waiting = mr_pending || mr_req_i;
  assign timer_zero = timer == '0;
  assign awake      = settled && (pwr_state_i == PWR_ACTIVE);
  assign index_next = index + 1'b1;
  assign pre_more   = index_next < pre_count_i;
  assign sw_more    = index_next < PRE_CNT_W'(sw_count_i);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d       = state;
    index_d       = index;
    timer_load    = 1'b0;
    timer_value   = '0;
    start_init    = 1'b0;
    release_reset = 1'b0;
    finish_init   = 1'b0;
    finish_mr     = 1'b0;
    load_start    = 1'b0;

    case (state)
      I_IDLE: begin
        if (init_req_i && !init_done && change_idle_i) begin
          state_d     = I_RESET;
          start_init  = 1'b1;
          timer_load  = 1'b1;
          timer_value = TIMER_W'(init_t1_i);
        end else if (mr_waiting && init_done && change_idle_i) begin
          state_d = I_MR_WAKE;
        end
      end

      I_RESET: begin
        if (timer_zero) begin
          state_d       = I_RELEASE;
          release_reset = 1'b1;
          timer_load    = 1'b1;
          timer_value   = TIMER_W'(init_t3_i);
        end
      end

      // The boot set is loaded ahead of PDX, so that every gap from PDX on
      // is timed by that set and not by the reset value of the active set
      I_RELEASE: begin
        if (timer_zero) begin
          state_d    = I_LOAD;
          load_start = 1'b1;
        end
      end

      I_LOAD: begin
        if (load_done_i) state_d = I_PDX;
      end

      I_PDX: begin
        if (acked_i) begin
          state_d     = I_WAKE;
          timer_load  = 1'b1;
          timer_value = TIMER_W'(init_t5_i);
        end
      end

      I_WAKE: begin
        if (timer_zero) state_d = I_DESC;
      end

      I_DESC: begin
        if (acked_i) begin
          index_d = '0;
          if (pre_count_i != '0) state_d = I_PRE;
          else if (sw_count_i != '0) state_d = I_SW;
          else state_d = I_FINAL;
        end
      end

      I_PRE: begin
        if (acked_i) begin
          index_d = pre_more ? index_next : '0;
          if (pre_more) state_d = I_PRE;
          else if (sw_count_i != '0) state_d = I_SW;
          else state_d = I_FINAL;
        end
      end

      I_SW: begin
        if (acked_i) begin
          index_d = sw_more ? index_next : '0;
          state_d = sw_more ? I_SW : I_FINAL;
        end
      end

      I_FINAL: begin
        if (acked_i) begin
          state_d     = I_IDLE;
          finish_init = 1'b1;
        end
      end

      // Firmware command, with the channel kept awake throughout
      I_MR_WAKE: begin
        if (awake) state_d = I_MR_CMD;
      end

      I_MR_CMD: begin
        if (acked_i) begin
          state_d   = mr_read_i ? I_MR_DATA : I_IDLE;
          finish_mr = !mr_read_i;
        end
      end

      I_MR_DATA: begin
        if (mrr_valid_i) begin
          state_d   = I_IDLE;
          finish_mr = 1'b1;
        end
      end

      default: state_d = I_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= I_IDLE;
      settled      <= 1'b0;
      index        <= '0;
      timer        <= '0;
      init_busy    <= 1'b0;
      init_done    <= 1'b0;
      boot_point   <= '0;
      dram_reset_n <= 1'b0;
      mr_pending   <= 1'b0;
      mrr_data     <= '0;
      load_req     <= 1'b0;
    end else begin
      state    <= state_d;
      settled  <= state_d == state;
      index    <= index_d;
      load_req <= load_start;

      if (timer_load) begin
        timer <= timer_value;
      end else if (!timer_zero) begin
        timer <= timer - 1'b1;
      end

      if (start_init) begin
        init_busy  <= 1'b1;
        boot_point <= boot_point_i;
      end
      if (release_reset) dram_reset_n <= 1'b1;
      if (finish_init) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end

      if (mr_req_i) mr_pending <= 1'b1;
      if (finish_mr) mr_pending <= 1'b0;
      if (state == I_MR_DATA && mrr_valid_i) mrr_data <= mrr_data_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Command and outputs
  // ---------------------------------------------------------------------------
  // Initialization writes every select as set point 0, firmware writes as the
  // active set
  always_comb begin
    kind_o = KIND_NONE;
    if (state_d == I_PDX) kind_o = KIND_PDX;
    if (state_d == I_DESC || state_d == I_FINAL) kind_o = KIND_DESC;
    if (state_d == I_PRE) kind_o = KIND_PRE_LIST;
    if (state_d == I_SW) kind_o = KIND_SW_LIST;
    if (state_d == I_MR_CMD) kind_o = KIND_FIRMWARE;
  end

  assign wr_sel_o       = (state_d == I_MR_CMD) && fsp_op_i;
  assign op_sel_o       = (state_d == I_MR_CMD) && fsp_op_i;
  assign index_o        = index_d[LIST_IDX_W-1:0];
  assign cmd_load_o     = (state_d != state) || ((state != I_IDLE) && acked_i);
  assign active_o       = state != I_IDLE;
  assign load_req_o     = load_req;
  assign pm_block_o     = (state == I_MR_WAKE) || (state == I_MR_CMD) || (state == I_MR_DATA);
  assign pm_wake_o      = state == I_MR_WAKE;
  assign init_busy_o    = init_busy;
  assign init_done_o    = init_done;
  assign boot_point_o   = boot_point;
  assign init_start_o   = start_init;
  assign init_finish_o  = finish_init;
  assign mr_busy_o      = mr_pending;
  assign mr_waiting_o   = mr_waiting;
  assign mrr_data_o     = mrr_data;
  assign mr_finish_o    = finish_mr;
  assign dram_reset_n_o = dram_reset_n;

endmodule
