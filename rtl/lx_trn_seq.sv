// =============================================================================
// lx_trn_seq.sv : training runs, tracking and windows
// =============================================================================

module lx_trn_seq
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    // Window handshake and table writes
    output logic                 trn_req_o,
    input  logic                 trn_grant_i,
    input  logic                 trn_revoke_i,
    output logic                 trn_tab_valid_o,
    input  logic                 trn_tab_ready_i,
    output logic [DLY_IDX_W-1:0] trn_tab_idx_o,
    output logic [   CODE_W-1:0] trn_tab_code_o,

    // Controller state
    input logic [POINT_W-1:0] trn_point_i,
    input logic               trn_change_i,
    input logic [   MR_W-1:0] trn_desc_addr_i,
    input logic [   MR_W-1:0] trn_desc_value_i,

    lx_trn_cfg_if.dst  cfg,
    lx_trn_stat_if.seq stat,
    lx_trn_op_if.seq   op,
    lx_trn_eval_if.seq eval
);

  // Reset is registered once more here, so its net stays within this unit
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int LEFT_W = CODE_W + 2;
  localparam int DELTA_W = CODE_W + 1;
  localparam int OFFSET_W = SUM_W + 1;
  localparam int STEP_SUM_W = CODE_W + 2;
  localparam int RESUME_W = CODE_W + 1;

  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(NUM_LANES - 1);
  localparam logic [TRN_MR_CNT_W-1:0] MR_LIST_MAX = TRN_MR_CNT_W'(TRN_MR_MAX);

  // ---------------------------------------------------------------------------
  // States and kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    S_IDLE,
    S_REQ,
    S_PICK,
    S_MRL,
    S_READ,
    S_ENTER,
    S_CENTRE,
    S_SPAN,
    S_CODE,
    S_SETTLE,
    S_OSC,
    S_STEP,
    S_RESTORE,
    S_EXIT,
    S_APPLY,
    S_TABLE,
    S_LEAVE,
    S_DRAIN,
    S_RELEASE,
    S_TAKEN
  } state_e;

  typedef enum logic [1:0] {
    PHASE_MRL,
    PHASE_SWEEP,
    PHASE_FINISH
  } phase_e;


  function automatic logic [KIND_W-1:0] proc_kind(lx_trn_proc_e proc);
    case (proc)
      PROC_CA:                                   return KIND_W'(DLY_CA);
      PROC_RGATE:                                return KIND_W'(DLY_RGATE);
      PROC_RDQ:                                  return KIND_W'(DLY_RDQ);
      PROC_WDQ, PROC_OSC, PROC_TRACK, PROC_IDLE: return KIND_W'(DLY_WDQ);
      default:                                   return KIND_W'(DLY_WDQ);
    endcase
  endfunction

  function automatic lx_trn_op_e proc_op(lx_trn_proc_e proc);
    case (proc)
      PROC_CA:                                     return OP_CBT;
      PROC_WDQ:                                    return OP_FIFO;
      PROC_OSC:                                    return OP_OSC;
      PROC_RGATE, PROC_RDQ, PROC_TRACK, PROC_IDLE: return OP_RDC;
      default:                                     return OP_RDC;
    endcase
  endfunction


  // First enabled kind not yet done, PROC_IDLE when none is left
  function automatic lx_trn_proc_e next_proc(logic [NUM_RUN_PROC-1:0] enable,
                                             logic [NUM_RUN_PROC-1:0] done_mask);
    logic         [NUM_RUN_PROC-1:0] open;
    lx_trn_proc_e                    found;
    open  = enable & ~done_mask;
    found = PROC_IDLE;
    for (int i = NUM_RUN_PROC - 1; i >= 0; i--) begin
      if (open[i]) found = lx_trn_proc_e'(3'(i));
    end
    return found;
  endfunction

  function automatic logic [NUM_RUN_PROC-1:0] through_mask(lx_trn_proc_e proc);
    logic [NUM_RUN_PROC-1:0] mask;
    for (int i = 0; i < NUM_RUN_PROC; i++) mask[i] = unsigned'(3'(i)) <= 3'(proc);
    return mask;
  endfunction

  function automatic logic [DLY_IDX_W-1:0] code_index(logic [LANE_W-1:0] lane,
                                                      logic [KIND_W-1:0] kind);
    return {lane, kind};
  endfunction

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  state_e                                         state;
  state_e                                         state_next;
  logic                                           req;
  logic                                           grant_seen;
  logic                                           leave;
  logic                                           leaving;
  logic                                           granted_state;
  logic                                           take_back;
  logic                                           op_stop;
  logic                                           op_end;
  logic                                           op_ok;

  // Run position
  logic                                           run_busy;
  logic           [     POINT_W-1:0]              run_point;
  phase_e                                         run_phase;
  lx_trn_proc_e                                   run_proc;
  lx_trn_proc_e                                   run_proc_next;
  logic           [TRN_MR_CNT_W-1:0]              mr_index;
  lx_trn_result_e                                 run_result;
  lx_trn_result_e                                 end_pending;
  logic           [     NUM_DLY-1:0]              run_fail;
  logic           [      CODE_W-1:0]              resume;
  logic                                           resume_end;

  // Tracking pass
  logic                                           track_active;
  lx_trn_proc_e                                   track_step;
  logic                                           post_pass;
  logic                                           step_taken;
  logic           [     NUM_DLY-1:0]              track_fail;

  // Work in progress
  logic                                           in_track;
  lx_trn_proc_e                                   work_proc;
  lx_trn_proc_e                                   pick_proc;
  logic           [      KIND_W-1:0]              work_kind;
  logic                                           kind_ready;
  logic                                           cbt_active;
  logic           [   NUM_LANES-1:0][ CODE_W-1:0] saved;
  logic           [   NUM_LANES-1:0]              lane_pass;
  logic           [   NUM_LANES-1:0]              table_mask;
  logic           [   NUM_LANES-1:0][ CODE_W-1:0] new_code;
  logic           [   NUM_LANES-1:0][  OSC_W-1:0] count;
  logic           [   NUM_LANES-1:0]              on_time;
  logic           [   NUM_LANES-1:0][TSTEP_W-1:0] track_step_code;
  logic                                           step_asked;
  logic                                           step_got;
  logic           [      LANE_W-1:0]              table_lane;
  logic           [   NUM_LANES-1:0][  OSC_W-1:0] osc_count;
  logic           [   NUM_LANES-1:0][TSTEP_W-1:0] osc_step;

  // Operation request, held with its fields until done
  logic                                           op_req;
  lx_trn_op_e                                     op_kind;
  logic                                           op_code_set;
  logic           [      KIND_W-1:0]              op_code_kind;
  logic           [   NUM_LANES-1:0][ CODE_W-1:0] op_code;
  logic           [   NUM_LANES-1:0]              op_lane_mask;
  logic           [        MR_W-1:0]              op_mr_addr;
  logic           [        MR_W-1:0]              op_mr_data;

  // ---------------------------------------------------------------------------
  // Configuration views
  // ---------------------------------------------------------------------------
  lx_trn_sweep_t                                  sweep;
  logic           [      KIND_W-1:0]              run_kind;
  logic           [SWEEP_STEP_W-1:0]              run_step;
  logic           [TRN_MR_CNT_W-1:0]              mr_count;
  logic           [     POINT_W-1:0]              job_point;
  lx_trn_base_t   [   NUM_LANES-1:0]              base;

  assign work_kind = proc_kind(work_proc);
  assign sweep = cfg.trn.sweep[work_kind];
  assign run_kind = proc_kind(run_proc);
  assign run_step = (cfg.trn.sweep[run_kind].step == '0) ? SWEEP_STEP_W'(1)
      : cfg.trn.sweep[run_kind].step;
  assign mr_count = (cfg.trn.mr_count > MR_LIST_MAX) ? MR_LIST_MAX : cfg.trn.mr_count;
  assign job_point = run_busy ? run_point : trn_point_i;
  assign base = cfg.trn.base[job_point];
  assign pick_proc = run_busy ? run_proc : track_step;

  // ---------------------------------------------------------------------------
  // Drift while away
  // ---------------------------------------------------------------------------
  logic                                          run_start;
  logic                                          step_end;
  logic                                          sum_idx;
  logic [NUM_LANES-1:0][  CODE_W-1:0]            centre;
  logic [NUM_LANES-1:0][ DELTA_W-1:0]            step_delta;
  logic [NUM_LANES-1:0][OFFSET_W-1:0]            offset;
  logic [NUM_LANES-1:0][NUM_SUMS-1:0][SUM_W-1:0] sums;

  assign run_start = stat.run_start && !run_busy;
  assign sum_idx   = (work_proc == PROC_RGATE);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_delta
    assign step_delta[lane] = DELTA_W'(new_code[lane]) - DELTA_W'(centre[lane]);
  end

  lx_trn_seq_drift #(
      .DELTA_W (DELTA_W),
      .OFFSET_W(OFFSET_W)
  ) u_drift (
      .clk         (clk),
      .rst_n       (rst_n),
      .point_i     (trn_point_i),
      .change_i    (trn_change_i),
      .run_start_i (run_start),
      .step_end_i  (step_end),
      .sum_idx_i   (sum_idx),
      .step_pass_i (lane_pass),
      .step_delta_i(step_delta),
      .sum_o       (sums),
      .offset_o    (offset)
  );

  // ---------------------------------------------------------------------------
  // Sweep positions
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0][CODE_W-1:0] sweep_code;
  logic [NUM_LANES-1:0][CODE_W-1:0] sweep_code_next;
  logic [NUM_LANES-1:0]             mask_now;
  logic [NUM_LANES-1:0]             mask_next;
  logic                             more_now;
  logic                             more_next;
  logic                             settled;
  logic                             sweep_load;
  logic                             sweep_skip;

  assign sweep_load = (state == S_READ) && op_ok && !in_track;
  assign sweep_skip = (state == S_CODE) && !op_req && more_now && (mask_now == '0);

  lx_trn_seq_sweep #(
      .OFFSET_W(OFFSET_W),
      .LEFT_W  (LEFT_W)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .track_i     (in_track),
      .first_i     (sweep.first),
      .last_i      (sweep.last),
      .step_i      (sweep.step),
      .span_i      (cfg.trn.span),
      .load_i      (sweep_load),
      .resume_i    (resume),
      .centre_i    (state == S_CENTRE),
      .codes_i     (saved),
      .offset_i    (offset),
      .centre_o    (centre),
      .span_start_i(state == S_SPAN),
      .skip_i      (sweep_skip),
      .issued_i    ((state == S_CODE) && op_ok),
      .judged_i    (eval.code_valid),
      .code_o      (sweep_code),
      .code_next_o (sweep_code_next),
      .mask_o      (mask_now),
      .mask_next_o (mask_next),
      .more_o      (more_now),
      .more_next_o (more_next),
      .settled_o   (settled)
  );

  // ---------------------------------------------------------------------------
  // Outcome of a kind
  // ---------------------------------------------------------------------------
  logic [NUM_LANES-1:0]             result_pass;
  logic [NUM_LANES-1:0][CODE_W-1:0] result_code;
  logic [NUM_LANES-1:0]             track_mask;
  logic [NUM_LANES-1:0][CODE_W-1:0] track_code;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic signed [STEP_SUM_W-1:0] moved;
      result_pass[lane] = eval.run[lane].width != '0;
      result_code[lane] = result_pass[lane] ? eval.run[lane].centre : saved[lane];

      // Write DQ follows the oscillator from the baseline code
      moved = signed'(STEP_SUM_W'(base[lane].code)) + STEP_SUM_W'(signed'(track_step_code[lane]));
      if (moved < 0) track_code[lane] = '0;
      else if (moved > signed'(STEP_SUM_W'(2 ** CODE_W - 1))) track_code[lane] = '1;
      else track_code[lane] = unsigned'(moved[CODE_W-1:0]);
      track_mask[lane] = base[lane].valid && on_time[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Window control
  // ---------------------------------------------------------------------------
  logic has_work;
  logic track_due;
  logic pass_end;
  logic stop_in_window;

  assign has_work = run_busy || (track_active && cfg.trn.track_en) || track_due
      || (trn_change_i && cfg.trn.track_en);

  assign granted_state = !(state inside {S_IDLE, S_REQ, S_RELEASE, S_TAKEN});
  assign take_back = granted_state && grant_seen && !trn_grant_i;
  assign stop_in_window = stat.run_stop && run_busy;
  assign leaving = leave || trn_revoke_i;

  // Only the writes that leave command-bus training run on after a revoke
  assign op_stop = !trn_grant_i || (state == S_TAKEN)
      || (leaving && !(state inside {S_RESTORE, S_EXIT}));
  assign op_end = op_req && op.done;
  assign op_ok = op_end && !op_stop;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             go;
    lx_trn_op_e                       kind;
    logic [KIND_W-1:0]                code_kind;
    logic [NUM_LANES-1:0][CODE_W-1:0] code;
    logic [NUM_LANES-1:0]             lane_mask;
    logic [MR_W-1:0]                  mr_addr;
    logic [MR_W-1:0]                  mr_data;
  } launch_t;

  function automatic launch_t launch_mrw(logic [MR_W-1:0] addr, logic [MR_W-1:0] data);
    launch_t request;
    request         = '0;
    request.go      = 1'b1;
    request.kind    = OP_MRW;
    request.mr_addr = addr;
    request.mr_data = data;
    return request;
  endfunction

  function automatic launch_t launch_codes(lx_trn_op_e kind, logic [KIND_W-1:0] code_kind,
                                           logic [NUM_LANES-1:0][CODE_W-1:0] code,
                                           logic [NUM_LANES-1:0] mask);
    launch_t request;
    request           = '0;
    request.go        = 1'b1;
    request.kind      = kind;
    request.code_kind = code_kind;
    request.code      = code;
    request.lane_mask = mask;
    return request;
  endfunction

  launch_t              launch;
  logic    [CODE_W-1:0] entry_value;
  logic                 last_lane_done;
  logic                 table_step;

  assign entry_value = trn_desc_value_i | cfg.trn.cbt_set;

  always_comb begin
    state_next = state;
    launch     = '0;

    case (state)
      S_IDLE: if (has_work && !trn_grant_i) state_next = S_REQ;

      S_REQ: begin
        if (trn_grant_i) state_next = S_PICK;
        else if (!has_work) state_next = S_IDLE;
      end

      S_PICK: begin
        if (leaving) begin
          state_next = S_LEAVE;
        end else if (run_busy) begin
          if (run_phase == PHASE_MRL) begin
            if (mr_index < mr_count) begin
              state_next = S_MRL;
              launch     = launch_mrw(cfg.trn.mr[mr_index].addr, cfg.trn.mr[mr_index].data);
            end
          end else if (!kind_ready) begin
            state_next = S_READ;
            launch     = launch_codes(OP_CODE_RD, proc_kind(run_proc), '0, '1);
          end else if (run_phase == PHASE_SWEEP) begin
            if (run_proc == PROC_OSC) begin
              state_next = S_OSC;
              launch     = launch_codes(OP_OSC, proc_kind(run_proc), '0, '1);
            end else if (!resume_end) begin
              state_next = S_CODE;
              launch     = launch_codes(proc_op(run_proc), proc_kind(run_proc), sweep_code, '1);
            end
          end else if (cbt_active) begin
            state_next = S_RESTORE;
            launch     = launch_codes(OP_CODE_WR, KIND_W'(DLY_CA), saved, '1);
          end else begin
            state_next = S_APPLY;
            launch     = launch_codes(OP_CODE_WR, proc_kind(run_proc), result_code, '1);
          end
        end else if (track_active && cfg.trn.track_en && (post_pass || !step_taken)) begin
          state_next = S_READ;
          launch     = launch_codes(OP_CODE_RD, proc_kind(pick_proc), '0, '1);
        end else begin
          state_next = S_DRAIN;
        end
      end

      S_MRL, S_ENTER: if (op_end) state_next = S_PICK;

      S_READ: begin
        if (op_end) begin
          if (op_stop) begin
            state_next = S_LEAVE;
          end else if (in_track) begin
            state_next = S_CENTRE;
          end else if ((run_proc == PROC_CA) && (run_phase == PHASE_SWEEP)) begin
            state_next = S_ENTER;
            launch     = launch_mrw(trn_desc_addr_i, entry_value);
          end else begin
            state_next = S_PICK;
          end
        end
      end

      S_CENTRE: begin
        if (leaving) begin
          state_next = S_LEAVE;
        end else if (work_proc == PROC_WDQ) begin
          state_next = S_OSC;
          launch     = launch_codes(OP_OSC, work_kind, '0, '1);
        end else begin
          state_next = S_SPAN;
        end
      end

      S_SPAN: state_next = leaving ? S_LEAVE : S_CODE;

      // Codes follow back to back while the next one is in range
      S_CODE: begin
        if (!op_req) begin
          if (leaving) state_next = S_LEAVE;
          else if (!more_now) state_next = S_SETTLE;
          else if (mask_now != '0)
            launch = launch_codes(proc_op(work_proc), work_kind, sweep_code, mask_now);
        end else if (op_end) begin
          if (op_stop) begin
            state_next = S_LEAVE;
          end else if (!more_next) begin
            state_next = S_SETTLE;
          end else if (mask_next != '0) begin
            launch = launch_codes(proc_op(work_proc), work_kind, sweep_code_next, mask_next);
          end
        end
      end

      S_SETTLE: begin
        if (leaving) begin
          state_next = S_LEAVE;
        end else if (!in_track) begin
          if (resume_end) state_next = S_PICK;
        end else if (settled) begin
          state_next = S_APPLY;
          launch     = launch_codes(OP_CODE_WR, work_kind, result_code, '1);
        end
      end

      S_OSC: begin
        if (op_end) begin
          if (op_stop) state_next = S_LEAVE;
          else if (in_track) state_next = S_STEP;
          else state_next = S_TABLE;
        end
      end

      S_STEP: begin
        if (leaving) begin
          state_next = S_LEAVE;
        end else if (step_got) begin
          if (track_mask != '0) begin
            state_next = S_APPLY;
            launch     = launch_codes(OP_CODE_WR, work_kind, track_code, track_mask);
          end else begin
            state_next = S_TABLE;
          end
        end
      end

      S_RESTORE: begin
        if (op_end) begin
          state_next = S_EXIT;
          launch     = launch_mrw(trn_desc_addr_i, trn_desc_value_i);
        end
      end

      S_EXIT: if (op_end) state_next = leave ? S_DRAIN : S_PICK;

      S_APPLY: if (op_end) state_next = op_stop ? S_LEAVE : S_TABLE;

      S_TABLE: if (last_lane_done) state_next = S_PICK;

      S_LEAVE: begin
        if (cbt_active) begin
          state_next = S_RESTORE;
          launch     = launch_codes(OP_CODE_WR, KIND_W'(DLY_CA), saved, '1);
        end else begin
          state_next = S_DRAIN;
        end
      end

      S_DRAIN: if (!op_req && op.idle && !trn_tab_valid_o) state_next = S_RELEASE;

      S_RELEASE: if (!trn_grant_i) state_next = S_IDLE;

      S_TAKEN: if (!op_req && op.idle) state_next = S_IDLE;

      default: state_next = S_IDLE;
    endcase

    // A fall of the grant while the request is high is a take-back
    if (take_back) begin
      state_next = S_TAKEN;
      launch     = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  assign trn_tab_valid_o = (state == S_TABLE) && table_mask[table_lane];
  assign trn_tab_idx_o   = code_index(table_lane, work_kind);
  assign trn_tab_code_o  = new_code[table_lane];
  assign table_step      = (state == S_TABLE) && (!trn_tab_valid_o || trn_tab_ready_i);
  assign last_lane_done  = table_step && (table_lane == LAST_LANE);

  // ---------------------------------------------------------------------------
  // End of a kind, a step and a run
  // ---------------------------------------------------------------------------
  logic           lane_fail;
  logic           kind_done;
  logic           pass_done;
  logic           list_done;
  logic           run_end;
  lx_trn_result_e run_end_result;

  assign lane_fail = (work_proc == PROC_OSC) ? !on_time[table_lane] : !lane_pass[table_lane];
  assign kind_done = last_lane_done && !in_track;
  assign pass_done = last_lane_done && in_track;
  assign step_end = pass_done && (work_proc != PROC_WDQ);
  assign list_done = (state == S_PICK) && !leaving && run_busy && (run_phase == PHASE_MRL)
      && (mr_index >= mr_count);

  always_comb begin
    if (run_phase == PHASE_MRL) run_proc_next = next_proc(cfg.trn.proc_en, '0);
    else run_proc_next = next_proc(cfg.trn.proc_en, through_mask(run_proc));
  end

  always_comb begin
    run_end        = 1'b0;
    run_end_result = RESULT_NONE;
    if (run_busy) begin
      if (take_back) begin
        run_end        = 1'b1;
        run_end_result = RESULT_TAKEN;
      end else if (trn_change_i && !granted_state && (state != S_TAKEN)) begin
        run_end        = 1'b1;
        run_end_result = RESULT_CHANGED;
      end else if (stat.run_stop && !granted_state && (state != S_TAKEN)) begin
        run_end        = 1'b1;
        run_end_result = RESULT_STOPPED;
      end else if ((end_pending != RESULT_NONE) && (state == S_DRAIN)
                   && (state_next == S_RELEASE)) begin
        run_end        = 1'b1;
        run_end_result = end_pending;
      end else if ((list_done || kind_done) && (run_proc_next == PROC_IDLE)) begin
        run_end = 1'b1;
        run_end_result = ((run_fail != '0) || (kind_done && lane_fail)) ?
            RESULT_FAILED : RESULT_DONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window and operation registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= S_IDLE;
      req          <= 1'b0;
      grant_seen   <= 1'b0;
      leave        <= 1'b0;
      end_pending  <= RESULT_NONE;
      op_req       <= 1'b0;
      op_kind      <= OP_MRW;
      op_code_set  <= 1'b0;
      op_code_kind <= '0;
      op_code      <= '0;
      op_lane_mask <= '0;
      op_mr_addr   <= '0;
      op_mr_data   <= '0;
      in_track     <= 1'b0;
      work_proc    <= PROC_IDLE;
      kind_ready   <= 1'b0;
      cbt_active   <= 1'b0;
      saved        <= '0;
    end else begin
      state      <= state_next;
      grant_seen <= trn_grant_i;

      if (state_next == S_REQ) req <= 1'b1;
      else if (state_next inside {S_RELEASE, S_TAKEN, S_IDLE}) req <= 1'b0;

      // A revoke, a stop or a change met in a window is a fast release
      if (granted_state && (trn_revoke_i || stop_in_window || trn_change_i)) leave <= 1'b1;
      else if (!granted_state) leave <= 1'b0;

      if (run_end || run_start) end_pending <= RESULT_NONE;
      else if (granted_state && trn_change_i && run_busy) end_pending <= RESULT_CHANGED;
      else if (granted_state && stop_in_window && (end_pending == RESULT_NONE))
        end_pending <= RESULT_STOPPED;

      if (launch.go) begin
        op_req       <= 1'b1;
        op_kind      <= launch.kind;
        op_code_set  <= launch.kind inside {OP_CBT, OP_RDC, OP_FIFO};
        op_code_kind <= launch.code_kind;
        op_code      <= launch.code;
        op_lane_mask <= launch.lane_mask;
        op_mr_addr   <= launch.mr_addr;
        op_mr_data   <= launch.mr_data;
      end else if (op_end) begin
        op_req <= 1'b0;
      end

      if (state == S_PICK) begin
        in_track  <= !run_busy;
        work_proc <= pick_proc;
      end

      // Every window reads the codes of its kind again
      if (state == S_REQ) kind_ready <= 1'b0;
      else if (sweep_load) kind_ready <= 1'b1;
      else if (kind_done || list_done) kind_ready <= 1'b0;

      if ((state == S_READ) && op_ok) begin
        for (int lane = 0; lane < NUM_LANES; lane++) saved[lane] <= op.data[lane][CODE_W-1:0];
      end

      // Training is taken as entered once its MRW has been asked for
      if (take_back) cbt_active <= 1'b0;
      else if ((state == S_READ) && (state_next == S_ENTER)) cbt_active <= 1'b1;
      else if ((state == S_EXIT) && op_ok) cbt_active <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome registers
  // ---------------------------------------------------------------------------
  logic capture_result;
  logic capture_track;

  assign capture_result = (state_next == S_APPLY) && (state inside {S_PICK, S_SETTLE});
  assign capture_track  = (state == S_STEP) && (state_next inside {S_APPLY, S_TABLE});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_pass       <= '0;
      table_mask      <= '0;
      new_code        <= '0;
      count           <= '0;
      on_time         <= '0;
      track_step_code <= '0;
      step_asked      <= 1'b0;
      step_got        <= 1'b0;
      table_lane      <= '0;
      osc_count       <= '0;
      osc_step        <= '0;
      run_fail        <= '0;
      track_fail      <= '0;
    end else begin
      if (capture_result) begin
        lane_pass  <= result_pass;
        table_mask <= result_pass;
        new_code   <= result_code;
      end else if (capture_track) begin
        table_mask <= track_mask;
        new_code   <= track_code;
      end else if ((state == S_OSC) && (state_next == S_TABLE)) begin
        table_mask <= '0;
      end

      if ((state == S_OSC) && op_ok) begin
        for (int lane = 0; lane < NUM_LANES; lane++) count[lane] <= op.data[lane][OSC_W-1:0];
        on_time <= op.lane_pass;
      end

      if (state != S_STEP) begin
        step_asked <= 1'b0;
        step_got   <= 1'b0;
      end else begin
        step_asked <= 1'b1;
        if (eval.step_valid && !step_got) begin
          step_got        <= 1'b1;
          track_step_code <= eval.step;
        end
      end

      if (state != S_TABLE) table_lane <= '0;
      else if (table_step) table_lane <= table_lane + 1'b1;

      if (table_step && !in_track && (work_proc == PROC_OSC) && on_time[table_lane]) begin
        osc_count[table_lane] <= count[table_lane];
        osc_step[table_lane]  <= '0;
      end else if (table_step && in_track && (work_proc == PROC_WDQ) && table_mask[table_lane])
      begin
        osc_count[table_lane] <= count[table_lane];
        osc_step[table_lane]  <= track_step_code[table_lane];
      end

      if (run_start) begin
        run_fail <= '0;
      end else if (table_step && !in_track && lane_fail) begin
        if (work_proc == PROC_OSC) run_fail[code_index(table_lane, KIND_W'(DLY_WDQ))] <= 1'b1;
        else run_fail[code_index(table_lane, work_kind)] <= 1'b1;
      end

      if (table_step && in_track) begin
        if (work_proc != PROC_WDQ) track_fail[code_index(table_lane, work_kind)] <= lane_fail;
        else if (!on_time[table_lane]) track_fail[code_index(table_lane, work_kind)] <= 1'b1;
        else if (table_mask[table_lane]) track_fail[code_index(table_lane, work_kind)] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run position
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_busy   <= 1'b0;
      run_point  <= '0;
      run_phase  <= PHASE_MRL;
      run_proc   <= PROC_IDLE;
      mr_index   <= '0;
      run_result <= RESULT_NONE;
      resume     <= '0;
      resume_end <= 1'b0;
    end else if (run_start) begin
      run_busy  <= 1'b1;
      run_point <= trn_point_i;
      run_phase <= PHASE_MRL;
      run_proc  <= PROC_IDLE;
      mr_index  <= '0;
    end else if (run_end) begin
      run_busy   <= 1'b0;
      run_result <= run_end_result;
    end else if (run_busy) begin
      if ((state == S_MRL) && op_ok) mr_index <= mr_index + 1'b1;

      if (list_done || kind_done) begin
        run_phase <= PHASE_SWEEP;
        run_proc <= run_proc_next;
        resume <= cfg.trn.sweep[proc_kind(run_proc_next)].first;
        resume_end <= cfg.trn.sweep[proc_kind(
            run_proc_next
        )].first > cfg.trn.sweep[proc_kind(
            run_proc_next
        )].last;
      end else if ((state == S_PICK) && !leaving && kind_ready && (run_phase == PHASE_SWEEP)
                   && resume_end && (run_proc != PROC_OSC)) begin
        run_phase <= PHASE_FINISH;
      end

      // A code counts as done once the evaluator has judged it, so a code
      // cut short by a revoke is swept again in the next window
      if (eval.code_valid && (run_phase == PHASE_SWEEP) && !in_track
          && (run_proc != PROC_OSC) && !resume_end) begin
        if ((RESUME_W'(resume) + RESUME_W'(run_step)) > RESUME_W'(cfg.trn.sweep[run_kind].last))
          resume_end <= 1'b1;
        else resume <= resume + CODE_W'(run_step);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracking pass and interval
  // ---------------------------------------------------------------------------
  lx_trn_seq_pass u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .track_en_i    (cfg.trn.track_en),
      .interval_i    (cfg.trn.interval),
      .change_i      (trn_change_i),
      .run_start_i   (run_start),
      .run_busy_i    (run_busy),
      .window_start_i(state == S_REQ),
      .window_end_i  ((state == S_RELEASE) && !trn_grant_i),
      .step_done_i   (pass_done),
      .active_o      (track_active),
      .step_o        (track_step),
      .post_o        (post_pass),
      .step_taken_o  (step_taken),
      .due_o         (track_due),
      .pass_end_o    (pass_end)
  );

  // ---------------------------------------------------------------------------
  // Results, status and events
  // ---------------------------------------------------------------------------
  lx_trn_evt_t evt;

  assign stat.result_we  = table_step && (work_proc != PROC_OSC)
      && !(in_track && (work_proc == PROC_WDQ));
  assign stat.result_idx = code_index(table_lane, work_kind);
  assign stat.result = eval.run[table_lane];

  assign stat.base_we = table_step && !in_track && (work_proc == PROC_OSC) && on_time[table_lane];
  assign stat.base_point = run_point;
  assign stat.base_lane = table_lane;
  assign stat.base = '{valid: 1'b1, code: saved[table_lane], count: count[table_lane]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.run_done <= run_end;
      evt.run_fail <= run_end && (run_end_result == RESULT_FAILED);
      evt.changed <= run_end && (run_end_result == RESULT_CHANGED);
      evt.taken <= take_back;
      evt.taken_cbt <= take_back && cbt_active;
      evt.track_done <= pass_end;
      evt.track_fail <= table_step && in_track
          && ((work_proc == PROC_WDQ) ? !on_time[table_lane] : lane_fail);
      evt.window <= (state == S_REQ) && trn_grant_i;
      evt.rd_missing <= op.missing;
    end
  end

  assign stat.evt = evt;

  always_comb begin
    stat.state            = '0;
    stat.state.run_busy   = run_busy;
    stat.state.window     = req;
    stat.state.granted    = trn_grant_i;
    stat.state.point      = job_point;
    stat.state.result     = run_result;
    stat.state.cbt_active = cbt_active;
    stat.state.code       = op_code[0];
    stat.state.run_fail   = run_fail;
    stat.state.track_fail = track_fail;
    stat.state.sum        = sums;
    stat.state.osc_count  = osc_count;
    stat.state.osc_step   = osc_step;
    if (run_busy) stat.state.proc = (run_phase == PHASE_MRL) ? run_proc_next : run_proc;
    else if (track_active) stat.state.proc = PROC_TRACK;
    else stat.state.proc = PROC_IDLE;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign trn_req_o     = req;

  assign op.req        = op_req;
  assign op.kind       = op_kind;
  assign op.point      = job_point;
  assign op.code_set   = op_code_set;
  assign op.code_kind  = op_code_kind;
  assign op.code       = op_code;
  assign op.repeats    = cfg.trn.repeats;
  assign op.lane_mask  = op_lane_mask;
  assign op.mr_addr    = op_mr_addr;
  assign op.mr_data    = op_mr_data;
  assign op.stop       = op_stop;

  assign eval.clear    = ((state == S_SPAN) && !leaving) || (run_busy && (kind_done || list_done));
  assign eval.step_req = (state == S_STEP) && !step_asked;
  assign eval.count    = count;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_baseline
    assign eval.baseline[lane] = base[lane].count;
  end

endmodule
