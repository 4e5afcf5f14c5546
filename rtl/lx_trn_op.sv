// =============================================================================
// lx_trn_op.sv : engine command streams and their data
// =============================================================================

module lx_trn_op
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import lx_trn_op_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    input logic grant_i,

    lx_trn_cfg_if.dst cfg,
    lx_trn_op_if.op   op,
    lx_trn_cmp_if.op  cmp,
    lx_trn_phy_if.op  phy
);

  // Reset is registered once more here, so its net stays within this unit
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int CMD_IDX_W = REPEAT_W + 1;
  localparam int SETUP_CYCLES = 3;
  localparam logic [CMD_IDX_W-1:0] OSC_COMMANDS = CMD_IDX_W'(3);
  localparam logic [REC_W-1:0] OSC_READS = REC_W'(2);
  localparam logic [TRN_MR_CNT_W-1:0] MR_LIMIT = TRN_MR_CNT_W'(TRN_MR_MAX);
  localparam logic [1:0] SETUP_LAST = 2'(unsigned'(SETUP_CYCLES - 1));
  localparam logic [NUM_LANES-1:0] LANE_BIT = 1;
  localparam logic [LANE_W-1:0] LANE_LOW = 0;
  localparam logic [LANE_W-1:0] LANE_HIGH = 1;

  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_SETUP     = 3'd1,
    ST_CODE      = 3'd2,
    ST_ISSUE     = 3'd3,
    ST_WAIT      = 3'd4,
    ST_EXIT_CODE = 3'd5,
    ST_EXIT_MRW  = 3'd6,
    ST_TAKEN     = 3'd7
  } state_e;

  // ---------------------------------------------------------------------------
  // Operation register
  // ---------------------------------------------------------------------------
  state_e                                  state_q;
  logic                                    has_req_q;
  logic                                    stopped_q;
  logic        [          1:0]             setup_q;
  lx_trn_op_e                              kind_q;
  lx_trn_mrw_e                             mrw_q;
  logic        [  POINT_W-1:0]             point_q;
  logic                                    code_set_q;
  logic        [   KIND_W-1:0]             code_kind_q;
  logic        [NUM_LANES-1:0][CODE_W-1:0] code_q;
  logic        [ REPEAT_W-1:0]             repeats_q;
  logic        [NUM_LANES-1:0]             lane_mask_q;
  logic        [     MR_W-1:0]             mr_addr_q;
  logic        [     MR_W-1:0]             mr_data_q;
  logic                                    done_q;
  logic                                    accept;

  // The request is still high in the cycle of its done
  assign accept = (state_q == ST_IDLE) && op.req && !done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q      <= OP_MRW;
      mrw_q       <= MRW_LIST;
      point_q     <= '0;
      code_set_q  <= 1'b0;
      code_kind_q <= '0;
      code_q      <= '0;
      repeats_q   <= '0;
      lane_mask_q <= '0;
      mr_addr_q   <= '0;
      mr_data_q   <= '0;
    end else if (accept) begin
      kind_q      <= op.kind;
      mrw_q       <= op.mrw;
      point_q     <= op.point;
      code_set_q  <= op.code_set;
      code_kind_q <= op.code_kind;
      code_q      <= op.code;
      repeats_q   <= (op.repeats == '0) ? REPEAT_W'(1) : op.repeats;
      lane_mask_q <= op.lane_mask;
      mr_addr_q   <= op.mr_addr;
      mr_data_q   <= op.mr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine table
  // ---------------------------------------------------------------------------
  lx_trn_point_t tab_q;

  always_ff @(posedge clk) begin
    if (!rst_n) tab_q <= '0;
    else tab_q <= cfg.trn.point[point_q];
  end

  // ---------------------------------------------------------------------------
  // Training mode
  // ---------------------------------------------------------------------------
  // The codes and the descriptor value at entry are kept for the exit, which
  // can also come from a stop with no operation
  logic                                       cbt_q;
  logic        [        MR_W-1:0]             desc_addr_q;
  logic        [        MR_W-1:0]             desc_value_q;
  logic        [   NUM_LANES-1:0][CODE_W-1:0] held_ca_q;
  logic        [   NUM_LANES-1:0][CODE_W-1:0] code_read_q;

  // ---------------------------------------------------------------------------
  // Commands of the operation
  // ---------------------------------------------------------------------------
  logic        [   CMD_IDX_W-1:0]             cmd_total_q;
  logic        [   CMD_IDX_W-1:0]             cmd_index_q;
  logic        [       REC_W-1:0]             rec_total;
  lx_trn_rec_e                                rec_kind;
  logic        [   CMD_IDX_W-1:0]             cmd_total;
  logic        [TRN_MR_CNT_W-1:0]             mr_count;

  assign mr_count = (cfg.trn.mr_count > MR_LIMIT) ? MR_LIMIT : cfg.trn.mr_count;

  always_comb begin
    cmd_total = '0;
    rec_total = '0;
    rec_kind  = REC_RDC;
    case (kind_q)
      OP_MRW: begin
        case (mrw_q)
          MRW_LIST:  cmd_total = CMD_IDX_W'(mr_count);
          MRW_ENTER: cmd_total = CMD_IDX_W'(!cbt_q);
          default:   cmd_total = CMD_IDX_W'(cbt_q);
        endcase
      end
      OP_CBT: begin
        cmd_total = CMD_IDX_W'(repeats_q);
        rec_total = REC_W'(repeats_q);
        rec_kind  = REC_CBT;
      end
      OP_RDC: begin
        cmd_total = CMD_IDX_W'(repeats_q);
        rec_total = REC_W'(repeats_q);
        rec_kind  = REC_RDC;
      end
      OP_FIFO: begin
        cmd_total = {repeats_q, 1'b0};
        rec_total = REC_W'(repeats_q);
        rec_kind  = REC_RFF;
      end
      OP_OSC: begin
        cmd_total = OSC_COMMANDS;
        rec_total = OSC_READS;
        rec_kind  = REC_MRR;
      end
      default: ;
    endcase
  end

  // Next command: class, fields and what it starts
  lx_trn_cls_e                 next_cls;
  lx_cmd_e                     next_cmd;
  logic        [ROW_MAX_W-1:0] next_addr;
  logic        [     MR_W-1:0] next_mr_addr;
  logic        [     MR_W-1:0] next_mr_data;
  logic                        next_read;
  logic                        next_write;

  always_comb begin
    next_cls     = CLS_MRW;
    next_cmd     = CMD_MRW;
    next_addr    = '0;
    next_mr_addr = '0;
    next_mr_data = '0;
    next_read    = 1'b0;
    next_write   = 1'b0;
    if (state_q == ST_EXIT_MRW) begin
      next_mr_addr = desc_addr_q;
      next_mr_data = desc_value_q;
    end else begin
      case (kind_q)
        OP_MRW: begin
          case (mrw_q)
            MRW_LIST: begin
              next_mr_addr = cfg.trn.mr[cmd_index_q[TRN_MR_CNT_W-2:0]].addr;
              next_mr_data = cfg.trn.mr[cmd_index_q[TRN_MR_CNT_W-2:0]].data;
            end
            MRW_ENTER: begin
              next_mr_addr = mr_addr_q;
              next_mr_data = mr_data_q | cfg.trn.cbt_set;
            end
            default: begin
              next_mr_addr = desc_addr_q;
              next_mr_data = desc_value_q;
            end
          endcase
        end
        OP_CBT: begin
          next_cls  = CLS_CBT;
          next_cmd  = CMD_CBT;
          next_addr = ROW_MAX_W'(cfg.trn.cbt_pat[cmd_index_q[1:0]]);
          next_read = 1'b1;
        end
        OP_RDC: begin
          next_cls     = CLS_RD;
          next_cmd     = CMD_MPC;
          next_mr_data = cfg.trn.mpc[MPC_RDC];
          next_read    = 1'b1;
        end
        OP_FIFO: begin
          next_cmd = CMD_MPC;
          if (cmd_index_q[0]) begin
            next_cls     = CLS_RD;
            next_mr_data = cfg.trn.mpc[MPC_RFF];
            next_read    = 1'b1;
          end else begin
            next_cls     = CLS_WR;
            next_mr_data = cfg.trn.mpc[MPC_WFF];
            next_write   = 1'b1;
          end
        end
        default: begin
          if (cmd_index_q == '0) begin
            next_cls     = CLS_OSC;
            next_cmd     = CMD_MPC;
            next_mr_data = cfg.trn.mpc[MPC_OSC];
          end else begin
            next_cls     = CLS_MRR;
            next_cmd     = CMD_MRR;
            next_mr_addr = cmd_index_q[1] ? cfg.trn.osc_msb : cfg.trn.osc_lsb;
            next_read    = 1'b1;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic               rd_failed;
  logic               slot_free;
  logic               gaps_free;
  logic               issue;
  logic [PHASE_W-1:0] issue_phase;
  logic               issue_exit;

  assign issue_exit = (state_q == ST_EXIT_MRW) || ((kind_q == OP_MRW) && (mrw_q == MRW_EXIT));
  assign issue = grant_i && slot_free && (((state_q == ST_ISSUE) && !op.stop && !rd_failed
      && (cmd_index_q != cmd_total_q)) || (state_q == ST_EXIT_MRW));

  lx_trn_op_gap u_gap (
      .clk  (clk),
      .rst_n(rst_n),
      .rl   (tab_q.rl),
      .wl   (tab_q.wl),
      .t_ccd(tab_q.t_ccd),
      .t_wtr(tab_q.t_wtr),
      .t_rtw(tab_q.t_rtw),
      .t_mrw(tab_q.t_mrw),
      .t_mrr(tab_q.t_mrr),
      .t_mpc(tab_q.t_mpc),
      .t_cbt(tab_q.t_cbt),
      .t_osc(tab_q.t_osc),
      .cls  (next_cls),
      .ready(slot_free),
      .phase(issue_phase),
      .issue(issue),
      .free (gaps_free)
  );

  lx_cmd_e [NUM_PHASES-1:0]                slot_cmd_q;
  logic    [NUM_PHASES-1:0][ROW_MAX_W-1:0] slot_addr_q;
  logic    [NUM_PHASES-1:0][     MR_W-1:0] slot_mr_addr_q;
  logic    [NUM_PHASES-1:0][     MR_W-1:0] slot_mr_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PHASES; p++) slot_cmd_q[p] <= CMD_NOP;
      slot_addr_q    <= '0;
      slot_mr_addr_q <= '0;
      slot_mr_data_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (issue && issue_phase == p[PHASE_W-1:0]) begin
          slot_cmd_q[p]     <= next_cmd;
          slot_addr_q[p]    <= next_addr;
          slot_mr_addr_q[p] <= next_mr_addr;
          slot_mr_data_q[p] <= next_mr_data;
        end else begin
          slot_cmd_q[p]     <= CMD_NOP;
          slot_addr_q[p]    <= '0;
          slot_mr_addr_q[p] <= '0;
          slot_mr_data_q[p] <= '0;
        end
      end
    end
  end

  // The switch follows the grant as well, so a take-back never lets a slot
  // through
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      phy.cmd[p]         = grant_i ? slot_cmd_q[p] : CMD_NOP;
      phy.cmd_addr[p]    = grant_i ? slot_addr_q[p] : '0;
      phy.cmd_mr_addr[p] = grant_i ? slot_mr_addr_q[p] : '0;
      phy.cmd_mr_data[p] = grant_i ? slot_mr_data_q[p] : '0;
    end
  end

  assign phy.cmd_bank   = '0;
  assign phy.cmd_bl32   = '0;
  assign phy.cmd_masked = '0;

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  // Lanes go in order. The next request follows in the cycle after an
  // acknowledge, with the request still high.
  logic [NUM_LANES-1:0]             todo_q;
  logic                             todo_we_q;
  logic [   KIND_W-1:0]             todo_kind_q;
  logic [NUM_LANES-1:0][CODE_W-1:0] todo_code_q;
  logic                             dly_req_q;
  logic                             dly_we_q;
  logic [DLY_IDX_W-1:0]             dly_idx_q;
  logic [   CODE_W-1:0]             dly_wdata_q;
  logic [   LANE_W-1:0]             dly_lane_q;
  logic                             dly_ack;
  logic                             dly_free;
  logic [NUM_LANES-1:0]             todo_left;
  logic                             dly_start;
  logic [   LANE_W-1:0]             dly_lane;

  assign dly_ack = dly_req_q && phy.dly_ack;
  assign dly_free = !dly_req_q || dly_ack;
  assign todo_left = dly_ack ? (todo_q & ~(LANE_BIT << dly_lane_q)) : todo_q;
  assign dly_lane = todo_left[0] ? LANE_LOW : LANE_HIGH;
  assign dly_start = grant_i && dly_free && (todo_left != '0)
      && (((state_q == ST_CODE) && !op.stop) || (state_q == ST_EXIT_CODE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dly_req_q   <= 1'b0;
      dly_we_q    <= 1'b0;
      dly_idx_q   <= '0;
      dly_wdata_q <= '0;
      dly_lane_q  <= '0;
      code_read_q <= '0;
    end else begin
      if (dly_start) begin
        dly_req_q   <= 1'b1;
        dly_we_q    <= todo_we_q;
        dly_idx_q   <= {dly_lane, todo_kind_q};
        dly_wdata_q <= todo_code_q[dly_lane];
        dly_lane_q  <= dly_lane;
      end else if (dly_ack) begin
        dly_req_q <= 1'b0;
      end
      if (dly_ack && !dly_we_q) code_read_q[dly_lane_q] <= phy.dly_rdata;
    end
  end

  assign phy.dly_req   = dly_req_q;
  assign phy.dly_we    = dly_we_q;
  assign phy.dly_idx   = dly_idx_q;
  assign phy.dly_wdata = dly_wdata_q;

  // ---------------------------------------------------------------------------
  // Read capture and write data
  // ---------------------------------------------------------------------------
  logic                             rd_busy;
  logic                             rd_late;
  logic                             rd_records_done;
  logic                             wr_busy;
  logic [    LFSR_W-1:0]            lfsr_state;
  logic                             seed_load;
  logic                             quiet;
  logic [ NUM_LANES-1:0][OSC_W-1:0] osc_count;
  logic [NUM_PHASES-1:0]            wrdata_en;

  assign seed_load = accept && (op.kind == OP_MRW) && (op.mrw == MRW_LIST);
  assign quiet     = op.stop || stopped_q;

  lx_trn_op_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .rl            (tab_q.rl),
      .phy_rl        (tab_q.phy_rl),
      .push          (issue && next_read),
      .push_phase    (issue_phase),
      .start         (state_q == ST_SETUP && setup_q == '0),
      .start_kind    (rec_kind),
      .start_total   (rec_total),
      .start_lfsr    (lfsr_state),
      .quiet         (quiet),
      .flush         (!grant_i),
      .cbt_pat       (cfg.trn.cbt_pat),
      .rdc_pat       (cfg.trn.rdc_pat),
      .rdc_inv       (cfg.trn.rdc_inv),
      .lane_mask     (lane_mask_q),
      .code          (code_q),
      .rddata        (phy.rddata),
      .rddata_valid  (phy.rddata_valid),
      .cmp_valid     (cmp.valid),
      .cmp_first     (cmp.first),
      .cmp_last      (cmp.last),
      .cmp_timely    (cmp.timely),
      .cmp_lane_mask (cmp.lane_mask),
      .cmp_code      (cmp.code),
      .cmp_data      (cmp.data),
      .cmp_expected  (cmp.expected),
      .cmp_care      (cmp.care),
      .missing_o     (op.missing),
      .failed_o      (rd_failed),
      .late_o        (rd_late),
      .busy_o        (rd_busy),
      .records_done_o(rd_records_done),
      .count_o       (osc_count)
  );

  lx_trn_op_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .wl         (tab_q.wl),
      .issue      (issue && next_write),
      .issue_phase(issue_phase),
      .seed_load  (seed_load),
      .seed       (cfg.trn.seed),
      .flush      (!grant_i),
      .wrdata     (phy.wrdata),
      .wrdata_en  (wrdata_en),
      .wrdata_mask(phy.wrdata_mask),
      .state_o    (lfsr_state),
      .busy_o     (wr_busy)
  );

  assign phy.wrdata_en = grant_i ? wrdata_en : '0;

  // ---------------------------------------------------------------------------
  // Operation state
  // ---------------------------------------------------------------------------
  // A stop in training, with or without an operation, writes back the CA codes
  // held at entry and then issues the exit MRW. Any other stop only waits for
  // what is in flight.
  logic drained;
  logic stop_exit;

  assign drained = !rd_busy && (rd_records_done || quiet) && !wr_busy && dly_free;

  always_comb begin
    stop_exit = 1'b0;
    if (grant_i && op.stop && cbt_q) begin
      case (state_q)
        ST_IDLE:                     stop_exit = !accept;
        ST_SETUP, ST_ISSUE, ST_WAIT: stop_exit = 1'b1;
        ST_CODE:                     stop_exit = dly_free;
        default:                     stop_exit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      has_req_q    <= 1'b0;
      stopped_q    <= 1'b0;
      setup_q      <= '0;
      cmd_total_q  <= '0;
      cmd_index_q  <= '0;
      todo_q       <= '0;
      todo_we_q    <= 1'b0;
      todo_kind_q  <= '0;
      todo_code_q  <= '0;
      cbt_q        <= 1'b0;
      desc_addr_q  <= '0;
      desc_value_q <= '0;
      held_ca_q    <= '0;
    end else begin
      todo_q <= todo_left;
      if (issue) cmd_index_q <= cmd_index_q + 1'b1;
      if ((state_q != ST_IDLE) && (op.stop || !grant_i)) stopped_q <= 1'b1;

      // Entry keeps the codes read before it, and a take-back or the
      // controller's reload after a release ends training
      if (issue && (state_q == ST_ISSUE) && (kind_q == OP_MRW) && (mrw_q == MRW_ENTER)) begin
        cbt_q        <= 1'b1;
        desc_addr_q  <= mr_addr_q;
        desc_value_q <= mr_data_q;
        held_ca_q    <= code_read_q;
      end else if (issue && issue_exit) begin
        cbt_q <= 1'b0;
      end else if (!grant_i) begin
        cbt_q <= 1'b0;
      end

      case (state_q)
        ST_IDLE: begin
          has_req_q <= 1'b0;
          stopped_q <= 1'b0;
          if (accept) begin
            state_q   <= ST_SETUP;
            has_req_q <= 1'b1;
            setup_q   <= '0;
          end
        end

        ST_SETUP: begin
          setup_q <= setup_q + 1'b1;
          if (!grant_i) begin
            state_q <= ST_TAKEN;
          end else if (op.stop) begin
            state_q <= ST_WAIT;
          end else if (setup_q == SETUP_LAST) begin
            state_q     <= ST_CODE;
            cmd_total_q <= cmd_total;
            cmd_index_q <= '0;
            todo_q      <= '0;
            todo_we_q   <= 1'b1;
            todo_kind_q <= code_kind_q;
            todo_code_q <= code_q;
            case (kind_q)
              OP_CODE_WR: todo_q <= lane_mask_q;
              OP_CODE_RD: begin
                todo_q    <= lane_mask_q;
                todo_we_q <= 1'b0;
              end
              OP_MRW: begin
                todo_kind_q <= KIND_W'(DLY_CA);
                if (mrw_q == MRW_ENTER && !cbt_q) begin
                  todo_q    <= '1;
                  todo_we_q <= 1'b0;
                end else if (mrw_q == MRW_EXIT && cbt_q) begin
                  todo_q      <= '1;
                  todo_code_q <= held_ca_q;
                end
              end
              default:    if (code_set_q) todo_q <= lane_mask_q;
            endcase
          end
        end

        ST_CODE: begin
          if (!grant_i) begin
            state_q <= ST_TAKEN;
          end else if (op.stop && dly_free) begin
            state_q <= ST_WAIT;
            todo_q  <= '0;
          end else if (!op.stop && dly_free && todo_left == '0) begin
            state_q <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (!grant_i) state_q <= ST_TAKEN;
          else if (op.stop || rd_failed || (cmd_index_q + CMD_IDX_W'(issue) == cmd_total_q))
            state_q <= ST_WAIT;
        end

        ST_WAIT: begin
          if (!grant_i) state_q <= ST_TAKEN;
          else if (drained && !stop_exit) state_q <= ST_IDLE;
        end

        ST_EXIT_CODE: begin
          if (!grant_i) state_q <= ST_TAKEN;
          else if (dly_free && todo_left == '0) state_q <= ST_EXIT_MRW;
        end

        ST_EXIT_MRW: begin
          if (!grant_i) state_q <= ST_TAKEN;
          else if (issue) state_q <= ST_WAIT;
        end

        default: begin
          todo_q <= '0;
          if (dly_free) state_q <= ST_IDLE;
        end
      endcase

      if (stop_exit) begin
        state_q     <= ST_EXIT_CODE;
        todo_q      <= '1;
        todo_we_q   <= 1'b1;
        todo_kind_q <= KIND_W'(DLY_CA);
        todo_code_q <= held_ca_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------
  logic finish;

  assign finish = has_req_q && (((state_q == ST_WAIT) && grant_i && !stop_exit && drained)
      || ((state_q == ST_TAKEN) && dly_free));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      op.lane_pass <= '0;
      op.data      <= '0;
    end else begin
      done_q <= finish;
      if (finish) begin
        op.data <= '0;
        if (stopped_q || op.stop || !grant_i) begin
          op.lane_pass <= '0;
        end else begin
          case (kind_q)
            OP_CBT, OP_RDC, OP_FIFO: op.lane_pass <= rd_failed ? '0 : lane_mask_q;
            OP_OSC: begin
              op.lane_pass <= (rd_failed || rd_late) ? '0 : lane_mask_q;
              op.data      <= osc_count;
            end
            default:                 op.lane_pass <= lane_mask_q;
          endcase
          if (kind_q == OP_CODE_RD || (kind_q == OP_MRW && mrw_q == MRW_ENTER)) begin
            for (int l = 0; l < NUM_LANES; l++) op.data[l] <= RET_W'(code_read_q[l]);
          end
        end
      end
    end
  end

  assign op.done = done_q;
  assign op.cbt = cbt_q;
  assign op.idle = !issue && !dly_start && !dly_req_q && !rd_busy && !wr_busy && gaps_free && !cbt_q;

endmodule
