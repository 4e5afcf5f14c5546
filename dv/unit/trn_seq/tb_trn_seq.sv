// =============================================================================
// tb_trn_seq.sv : unit testbench of the engine sequencer
// =============================================================================

module tb_trn_seq;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  localparam int SEED = 11;
  localparam int RELEASE_BOUND = 64;
  localparam int TRACK_WINDOW_BOUND = 256;
  localparam int DESC_ADDR = 8'h0d;
  localparam int DESC_VALUE = 8'h05;
  localparam int CBT_SET = 8'h60;
  localparam int OSC_BASE = 1000;
  localparam int OSC_PER_CODE = 16;
  localparam int RUN_TIMEOUT = 400_000;
  localparam int NUM_RANDOM_RUNS = 6;

  localparam int K_CA = DLY_CA;
  localparam int K_WDQ = DLY_WDQ;
  localparam int K_RDQ = DLY_RDQ;
  localparam int K_GATE = DLY_RGATE;

  logic   clk;
  logic   rst_n;
  int     errors;
  int     passed;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void finish_test();
    $display("trn_seq: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "trn_seq failed");
    end
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 30) finish_test();
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
    else passed++;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  lx_trn_cfg_if cfg ();
  lx_trn_stat_if stat ();
  lx_trn_op_if op ();
  lx_trn_eval_if eval ();

  logic                 trn_req;
  logic                 trn_grant;
  logic                 trn_revoke;
  logic                 tab_valid;
  logic                 tab_ready;
  logic [DLY_IDX_W-1:0] tab_idx;
  logic [   CODE_W-1:0] tab_code;
  logic [  POINT_W-1:0] point;
  logic                 change;

  lx_trn_seq dut (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .trn_req_o       (trn_req),
      .trn_grant_i     (trn_grant),
      .trn_revoke_i    (trn_revoke),
      .trn_tab_valid_o (tab_valid),
      .trn_tab_ready_i (tab_ready),
      .trn_tab_idx_o   (tab_idx),
      .trn_tab_code_o  (tab_code),
      .trn_point_i     (point),
      .trn_change_i    (change),
      .trn_desc_addr_i (8'(DESC_ADDR)),
      .trn_desc_value_i(8'(DESC_VALUE)),
      .cfg             (cfg),
      .stat            (stat),
      .op              (op),
      .eval            (eval)
  );

  // ---------------------------------------------------------------------------
  // Registers seen by the sequencer
  // ---------------------------------------------------------------------------
  lx_trn_cfg_t  trn_cfg;
  lx_trn_base_t base_mem  [NUM_POINTS] [NUM_LANES];
  lx_trn_run_t  result_mem[   NUM_DLY];
  logic         run_start;
  logic         run_stop;

  always_comb begin
    cfg.trn = trn_cfg;
    for (int p = 0; p < NUM_POINTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) cfg.trn.base[p][l] = base_mem[p][l];
    end
  end

  assign stat.run_start = run_start;
  assign stat.run_stop  = run_stop;

  // Event counts
  int n_run_done;
  int n_run_fail;
  int n_changed;
  int n_taken;
  int n_taken_cbt;
  int n_track_done;
  int n_track_fail;
  int n_window_evt;
  int n_rdmiss_evt;

  always @(posedge clk) begin
    if (stat.base_we) base_mem[stat.base_point][stat.base_lane] <= stat.base;
    if (stat.result_we) result_mem[stat.result_idx] <= stat.result;
    n_run_done   <= n_run_done + int'(stat.evt.run_done);
    n_run_fail   <= n_run_fail + int'(stat.evt.run_fail);
    n_changed    <= n_changed + int'(stat.evt.changed);
    n_taken      <= n_taken + int'(stat.evt.taken);
    n_taken_cbt  <= n_taken_cbt + int'(stat.evt.taken_cbt);
    n_track_done <= n_track_done + int'(stat.evt.track_done);
    n_track_fail <= n_track_fail + int'(stat.evt.track_fail);
    n_window_evt <= n_window_evt + int'(stat.evt.window);
    n_rdmiss_evt <= n_rdmiss_evt + int'(stat.evt.rd_missing);
  end

  // ---------------------------------------------------------------------------
  // Channel: PHY codes, eyes, table and DRAM training state
  // ---------------------------------------------------------------------------
  int phy       [   NUM_DLY];
  int table_code[NUM_POINTS] [  NUM_DLY];
  int eye_centre[NUM_POINTS] [NUM_KINDS] [NUM_LANES];
  int eye_half  [NUM_POINTS] [NUM_KINDS] [NUM_LANES];
  int drift     [ NUM_KINDS];
  int bias      [ NUM_KINDS] [NUM_LANES];
  bit osc_late  [ NUM_LANES];
  bit cbt_mode;
  int window_ca [ NUM_LANES];

  function automatic bit in_eye(input int p, input int k, input int l, input int x);
    int centre;
    centre = eye_centre[p][k][l] + bias[k][l] + ((k == K_CA) ? 0 : drift[k]);
    return (x >= centre - eye_half[p][k][l]) && (x <= centre + eye_half[p][k][l]);
  endfunction

  function automatic bit read_ok(input int p, input int l);
    return in_eye(p, K_GATE, l, phy[l*4+K_GATE]) && in_eye(p, K_RDQ, l, phy[l*4+K_RDQ]);
  endfunction

  function automatic int osc_count(input int l);
    return OSC_BASE + 50 * l + OSC_PER_CODE * drift[K_WDQ];
  endfunction

  function automatic void reload();
    for (int i = 0; i < NUM_DLY; i++) phy[i] = table_code[point][i];
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-ins for the controller, the operation unit and the evaluator
  // ---------------------------------------------------------------------------
  // Controller knobs
  bit     win_en;
  int     prep_min;
  int     prep_max;
  int     revoke_pct;
  int     revoke_next;
  int     revoke_min;
  int     revoke_max;
  int     longest;
  int     release_limit;
  bit     force_take_back;
  bit     stop_in_window;
  bit     engine_reset;
  bit     long_windows;

  // Operation knobs: nominal latencies in cycles, and jitter
  int     lat_code;
  int     lat_mrw;
  int     lat_sweep_base;
  int     lat_per_repeat    [      8];
  int     lat_osc;
  int     jitter;
  int     eval_delay_max;
  int     missing_pct;

  // Controller state
  logic   grant_q;
  logic   revoke_q;
  bit     seen_low;
  int     prep;
  int     prep_target;
  longint grant_first;
  longint revoke_first;
  int     revoke_at;
  bit     post_expected;
  bit     window_post;
  bit     window_run;
  int     window_reads;
  int     windows;
  int     revokes;
  int     take_backs;
  longint take_back_at;
  int     max_release;
  int     max_track_window;
  int     track_windows;
  int     post_window_reads;
  int     table_writes;
  int     index_writes      [NUM_DLY];
  longint pass_end;
  bit     pass_gap_open;
  int     interval_checks;

  // Operation state
  typedef struct {
    lx_trn_op_e kind;
    int         point;
    int         code_kind;
    int         code[NUM_LANES];
    bit         mask[NUM_LANES];
    int         mr_addr;
    int         mr_data;
  } op_fields_t;

  logic                                  op_done_q;
  logic       [NUM_LANES-1:0]            op_pass_q;
  logic       [NUM_LANES-1:0][RET_W-1:0] op_data_q;
  logic                                  op_idle_q;
  logic                                  op_missing_q;
  bit                                    op_busy;
  int                                    op_left;
  bit                                    op_cut;
  bit                                    op_judge;
  int                                    op_tail;
  op_fields_t                            cur_op;
  int                                    mrw_log         [$];
  int                                    mr_list_seen    [$];
  int                                    ops_started;
  int                                    partial_masks;
  int                                    cut_list_writes;
  int                                    empty_positions;
  int                                    run_point_model;
  int                                    rdmiss_sent;

  // Evaluator state
  typedef struct {
    longint due;
    int     code[NUM_LANES];
    bit     mask[NUM_LANES];
    bit     pass[NUM_LANES];
  } judged_t;

  judged_t                                  judge_queue  [        $];
  int                                       run_first    [NUM_LANES];
  int                                       run_len      [NUM_LANES];
  int                                       run_last     [NUM_LANES];
  int                                       best_first   [NUM_LANES];
  int                                       best_last    [NUM_LANES];
  int                                       best_len     [NUM_LANES];
  logic                                     eval_valid_q;
  lx_trn_run_t [NUM_LANES-1:0]              eval_run_q;
  logic                                     step_valid_q;
  logic        [NUM_LANES-1:0][TSTEP_W-1:0] step_q;
  int                                       step_wait;

  assign trn_grant       = grant_q;
  assign trn_revoke      = revoke_q;
  assign tab_ready       = grant_q;
  assign op.done         = op_done_q;
  assign op.lane_pass    = op_pass_q;
  assign op.data         = op_data_q;
  assign op.idle         = op_idle_q;
  assign op.missing      = op_missing_q;
  assign eval.code_valid = eval_valid_q;
  assign eval.run        = eval_run_q;
  assign eval.step_valid = step_valid_q;
  assign eval.step       = step_q;
  assign eval.code_pass  = '0;

  function automatic int tracking_step(input int count, input int baseline);
    longint product;
    int     value;
    product = longint'(count - baseline) * longint'(trn_cfg.gain);
    value   = int'(product >>> trn_cfg.shift);
    if (value > int'(trn_cfg.clamp)) value = trn_cfg.clamp;
    if (value < -int'(trn_cfg.clamp)) value = -int'(trn_cfg.clamp);
    return value;
  endfunction

  function automatic int op_latency(input op_fields_t f);
    int base;
    case (f.kind)
      OP_CODE_WR, OP_CODE_RD: base = lat_code;
      OP_MRW: base = lat_mrw;
      OP_OSC: base = lat_osc;
      default: base = lat_sweep_base + int'(trn_cfg.repeats) * lat_per_repeat[int'(f.kind)];
    endcase
    return base + ((jitter > 0) ? $urandom_range(jitter) : 0);
  endfunction

  function automatic lx_trn_run_t best_run(input int l);
    lx_trn_run_t r;
    r = '0;
    if (best_len[l] > 0) begin
      r.first  = 8'(best_first[l]);
      r.last   = 8'(best_last[l]);
      r.centre = 8'((best_first[l] + best_last[l]) >> 1);
      r.width  = 8'(best_len[l]);
    end
    return r;
  endfunction

  // The longest run of passing codes in sweep order, the first one on a tie
  function automatic void judge(input judged_t j);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!j.mask[l]) continue;
      if (j.pass[l]) begin
        if (run_len[l] == 0) run_first[l] = j.code[l];
        run_last[l] = j.code[l];
        run_len[l]++;
        if (run_len[l] > best_len[l]) begin
          best_len[l]   = run_len[l];
          best_first[l] = run_first[l];
          best_last[l]  = run_last[l];
        end
      end else begin
        run_len[l] = 0;
      end
    end
  endfunction

  // Effect of an operation on the channel, at its start
  function automatic void op_begin(input op_fields_t f);
    if (f.kind inside {OP_CBT, OP_RDC, OP_FIFO, OP_CODE_WR}) begin
      for (int l = 0; l < NUM_LANES; l++) if (f.mask[l]) phy[l*4+f.code_kind] = f.code[l];
    end
    case (f.kind)
      OP_CBT:  if (!cbt_mode) fail("CBT issued outside command-bus training");
      OP_RDC, OP_FIFO, OP_OSC, OP_CODE_RD: begin
        if (cbt_mode) fail($sformatf("%s issued in command-bus training", f.kind.name()));
      end
      OP_MRW: begin
        if (cbt_mode && (f.mr_addr != DESC_ADDR)) fail("MRW to another register in training");
      end
      default: ;
    endcase
  endfunction

  // Effect at its end. A cut operation may or may not have issued its MRW.
  function automatic void op_finish(input op_fields_t f, input bit cut);
    judged_t j;
    op_pass_q <= '1;
    op_data_q <= '0;
    case (f.kind)
      OP_CODE_RD: begin
        for (int l = 0; l < NUM_LANES; l++) op_data_q[l] <= RET_W'(phy[l*4+f.code_kind]);
      end
      OP_MRW: begin
        // A cut write of the MR list never reaches the DRAM, a cut
        // descriptor write may
        if (cut && (f.mr_addr != DESC_ADDR)) cut_list_writes++;
        if (!cut || ((f.mr_addr == DESC_ADDR) && ($urandom_range(1) == 1))) begin
          mrw_log.push_back((f.mr_addr << 8) | f.mr_data);
          if (f.mr_addr == DESC_ADDR) begin
            if ((f.mr_data & CBT_SET) != 0) begin
              if (f.mr_data != (DESC_VALUE | CBT_SET)) fail("training entry with a wrong value");
              cbt_mode = 1'b1;
            end else begin
              if (f.mr_data != DESC_VALUE) fail("training exit with a wrong value");
              if (cbt_mode) begin
                for (int l = 0; l < NUM_LANES; l++) begin
                  check(phy[l*4+K_CA] == window_ca[l], $sformatf(
                        "lane %0d CA code %0d at the exit, %0d at the window's start",
                        l,
                        phy[l*4+K_CA],
                        window_ca[l]
                        ));
                end
              end
              cbt_mode = 1'b0;
            end
          end else begin
            mr_list_seen.push_back((f.mr_addr << 8) | f.mr_data);
          end
        end
      end
      OP_OSC: begin
        for (int l = 0; l < NUM_LANES; l++) begin
          op_data_q[l] <= RET_W'(osc_count(l));
          op_pass_q[l] <= !osc_late[l];
        end
      end
      default: ;
    endcase
    if ((f.kind inside {OP_CBT, OP_RDC, OP_FIFO}) && !cut) begin
      j.due = cycle + 1 + ((eval_delay_max > 0) ? $urandom_range(eval_delay_max) : 0);
      for (int l = 0; l < NUM_LANES; l++) begin
        j.code[l] = f.code[l];
        j.mask[l] = f.mask[l];
        case (f.kind)
          OP_CBT:  j.pass[l] = in_eye(f.point, K_CA, l, phy[l*4+K_CA]);
          OP_RDC:  j.pass[l] = read_ok(f.point, l);
          default: j.pass[l] = read_ok(f.point, l) && in_eye(f.point, K_WDQ, l, phy[l*4+K_WDQ]);
        endcase
      end
      judge_queue.push_back(j);
    end
  endfunction

  function automatic op_fields_t sample_op();
    op_fields_t f;
    f.kind      = op.kind;
    f.point     = int'(op.point);
    f.code_kind = int'(op.code_kind);
    for (int l = 0; l < NUM_LANES; l++) begin
      f.code[l] = int'(op.code[l]);
      f.mask[l] = op.lane_mask[l];
    end
    f.mr_addr = int'(op.mr_addr);
    f.mr_data = int'(op.mr_data);
    return f;
  endfunction

  function automatic bit same_op(input op_fields_t a, input op_fields_t b);
    bit same;
    same = (a.kind == b.kind) && (a.code_kind == b.code_kind) && (a.mr_addr == b.mr_addr)
        && (a.mr_data == b.mr_data);
    for (int l = 0; l < NUM_LANES; l++)
    same &= (a.code[l] == b.code[l]) && (a.mask[l] == b.mask[l]);
    return same;
  endfunction

  always @(posedge clk) begin
    cycle++;

    // Evaluator
    eval_valid_q <= 1'b0;
    step_valid_q <= 1'b0;
    if (eval.clear) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        run_len[l]  = 0;
        best_len[l] = 0;
      end
      if (judge_queue.size() != 0) fail("evaluator cleared with a code still to judge");
      judge_queue.delete();
    end
    if ((judge_queue.size() != 0) && (judge_queue[0].due <= cycle)) begin
      judge(judge_queue.pop_front());
      eval_valid_q <= 1'b1;
    end
    for (int l = 0; l < NUM_LANES; l++) eval_run_q[l] <= best_run(l);
    if (eval.step_req) step_wait = 1 + $urandom_range(2);
    else if (step_wait > 0) begin
      step_wait--;
      if (step_wait == 0) begin
        step_valid_q <= 1'b1;
        for (int l = 0; l < NUM_LANES; l++) begin
          step_q[l] <= TSTEP_W'(tracking_step(int'(eval.count[l]), int'(eval.baseline[l])));
        end
      end
    end

    // Operation unit, whose operation is lost in an engine reset
    op_done_q <= 1'b0;
    if (!rst_n) begin
      op_busy = 1'b0;
      op_tail = 0;
    end
    op_missing_q <= (missing_pct > 0) && ($urandom_range(99) < missing_pct);
    if (op_missing_q) rdmiss_sent++;
    if (op_busy) begin
      if (!op.req || !same_op(sample_op(), cur_op))
        fail("operation request changed ahead of its done");

      if (!grant_q && !op.stop) fail("operation in flight not stopped after the grant fell");

      if (op.stop && !op_cut && (op_left > 2)) begin
        op_cut  = 1'b1;
        op_left = 1 + $urandom_range(3);
      end
      op_left--;
      if (op_left <= 0) begin
        op_busy = 1'b0;
        op_done_q <= 1'b1;
        op_finish(cur_op, op_cut);
        op_tail = $urandom_range(6);
      end
    end else if (op.req && !op_done_q) begin
      cur_op = sample_op();
      if (!grant_q) fail($sformatf("%s started without the grant", cur_op.kind.name()));
      if (cur_op.point != int'(point)) fail("operation on another point than the active one");
      if ((cur_op.kind inside {OP_CBT, OP_RDC, OP_FIFO, OP_CODE_WR}) && !cur_op.mask[0]
          && !cur_op.mask[1])
        begin
        fail($sformatf("%s with no lane", cur_op.kind.name()));
        empty_positions++;
      end
      if (cur_op.kind == OP_CODE_RD) window_reads++;
      if ((cur_op.kind == OP_RDC) && (cur_op.mask[0] != cur_op.mask[1])) partial_masks++;
      op_begin(cur_op);
      op_busy = 1'b1;
      op_cut  = 1'b0;
      op_left = op_latency(cur_op);
      ops_started++;
    end else if (op_tail > 0) begin
      op_tail--;
    end
    op_idle_q <= !op_busy && (op_tail == 0) && !(op.req && !op_done_q);

    if (stat.evt.track_done) begin
      pass_end      = cycle;
      pass_gap_open = 1'b1;
    end
    if (change) pass_gap_open = 1'b0;

    // A run keeps its own point while the active point moves ahead of a pulse

    if (rst_n && (cycle > 20) && stat.state.run_busy && (int'(stat.state.point) != run_point_model))

      fail($sformatf("STATUS point %0d during a run of point %0d", stat.state.point, run_point_model
           ));


    // Table writes, ready exactly while granted
    if (tab_valid && grant_q) begin
      table_code[point][tab_idx] = int'(tab_code);
      table_writes++;
      index_writes[tab_idx]++;
    end

    // The request falls at once after a take-back

    if ((take_back_at > 0) && (cycle == take_back_at + 2) && trn_req)

      fail("request still high after a take-back");


    // Grant, revoke, release and take-back
    if (!grant_q) begin
      if (!trn_req) seen_low = 1'b1;
      if (trn_req && seen_low && win_en) begin
        prep++;
        if (prep >= prep_target) begin
          grant_q <= 1'b1;
          seen_low = 1'b0;
          prep = 0;
          prep_target = $urandom_range(prep_max, prep_min);
          grant_first = cycle + 1;
          revoke_at = (($urandom_range(99) < revoke_pct) || (revoke_next > 0)) ?
              $urandom_range(revoke_max, revoke_min) : -1;
          if (revoke_next > 0) revoke_next--;
          windows++;
          if (pass_gap_open && !post_expected && !stat.state.run_busy) begin
            check(cycle + 1 - pass_end >= longint'(trn_cfg.interval), $sformatf(
                  "tracking pass %0d cycles after the last, interval %0d",
                  cycle + 1 - pass_end,
                  trn_cfg.interval
                  ));
            interval_checks++;
          end
          pass_gap_open = 1'b0;
          window_post   = post_expected;
          post_expected = 1'b0;
          window_run    = stat.state.run_busy;
          window_reads  = 0;
          for (int l = 0; l < NUM_LANES; l++) window_ca[l] = phy[l*4+K_CA];
        end
      end else begin
        prep = 0;
      end
    end else if (!trn_req) begin
      grant_q  <= 1'b0;
      revoke_q <= 1'b0;
      if (engine_reset) begin
        cbt_mode     = 1'b0;
        engine_reset = 1'b0;
      end
      if (cbt_mode) fail("release in command-bus training");
      if ((op_busy || (op_tail > 0)) && rst_n) fail("release with an operation in flight");

      // A window that ends on its own leaves the PHY on the table's codes
      if (!revoke_q && !stop_in_window && rst_n) begin
        for (int i = 0; i < NUM_DLY; i++) begin
          check(phy[i] == table_code[point][i], $sformatf(
                "PHY code %0d is %0d at release, table %0d", i, phy[i], table_code[point][i]));
        end
      end
      stop_in_window = 1'b0;
      if (revoke_q) begin
        check(cycle - revoke_first <= RELEASE_BOUND, $sformatf(
              "release %0d cycles after the revoke", cycle - revoke_first));
        if (cycle - revoke_first > max_release) max_release = int'(cycle - revoke_first);
      end
      if (!window_run && !stat.state.run_busy && !window_post && !long_windows) begin
        track_windows++;
        check(window_reads <= 1, $sformatf("%0d tracking steps in one window", window_reads));
        check(cycle - grant_first <= TRACK_WINDOW_BOUND, $sformatf(
              "tracking window of %0d cycles", cycle - grant_first));
        if (cycle - grant_first > max_track_window) max_track_window = int'(cycle - grant_first);
      end
      if (window_post) post_window_reads = window_reads;
      reload();
    end else begin
      if (!revoke_q && ((cycle - grant_first == longint'(revoke_at))
                        || (cycle - grant_first >= longint'(longest - 1)))) begin
        revoke_q <= 1'b1;
        revoke_first = cycle + 1;
        revokes++;
      end
      if (force_take_back || (revoke_q && (release_limit != 0)
                              && (cycle >= revoke_first + release_limit))) begin
        grant_q  <= 1'b0;
        revoke_q <= 1'b0;
        take_backs++;
        take_back_at    = cycle;
        force_take_back = 1'b0;

        // The controller's descriptor write after the reload ends training
        cbt_mode        = 1'b0;
        reload();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected outcomes, from the specification's procedures
  // ---------------------------------------------------------------------------
  typedef struct {
    bit pass;
    int first;
    int last;
    int centre;
    int width;
  } outcome_t;

  int sum_model [ NUM_LANES] [        2];
  int snap_model[NUM_POINTS] [NUM_LANES] [2];
  bit snap_valid[NUM_POINTS];
  bit offset_due[ NUM_LANES] [        2];

  // Running sum of a lane and sum index, from the flat status field
  function automatic int dut_sum(input int l, input int si);
    logic [NUM_LANES*NUM_SUMS*SUM_W-1:0] flat;
    logic [                   SUM_W-1:0] value;
    flat  = stat.state.sum;
    value = flat[(l*NUM_SUMS+si)*SUM_W+:SUM_W];
    return value[SUM_W-1] ? int'(value) - (1 << SUM_W) : int'(value);
  endfunction

  function automatic int sum_index(input int k);
    return (k == K_GATE) ? SUM_RGATE : SUM_RDQ;
  endfunction

  // Pass of one code of kind k on lane l with the other codes as in codes[]
  function automatic bit code_passes(input int p, input int k, input int l, input int x,
                                     input int codes[NUM_DLY]);
    int c[NUM_DLY];
    c        = codes;
    c[l*4+k] = x;
    case (k)
      K_CA: return in_eye(p, K_CA, l, x);
      K_WDQ:
      return in_eye(
          p, K_WDQ, l, x
      ) && in_eye(
          p, K_GATE, l, c[l*4+K_GATE]
      ) && in_eye(
          p, K_RDQ, l, c[l*4+K_RDQ]
      );
      default: return in_eye(p, K_GATE, l, c[l*4+K_GATE]) && in_eye(p, K_RDQ, l, c[l*4+K_RDQ]);
    endcase
  endfunction

  function automatic outcome_t longest_run(input int p, input int k, input int l,
                                           input int codes[$], input int others[NUM_DLY]);
    outcome_t o;
    int       run_start;
    int       run_count;
    int       best_start;
    int       best_count;
    run_count  = 0;
    best_count = 0;
    best_start = 0;
    run_start  = 0;
    for (int i = 0; i < codes.size(); i++) begin
      if (code_passes(p, k, l, codes[i], others)) begin
        if (run_count == 0) run_start = i;
        run_count++;
        if (run_count > best_count) begin
          best_count = run_count;
          best_start = run_start;
        end
      end else begin
        run_count = 0;
      end
    end
    o.pass  = best_count > 0;
    o.width = best_count;
    if (o.pass) begin
      o.first  = codes[best_start];
      o.last   = codes[best_start+best_count-1];
      o.centre = (o.first + o.last) >> 1;
    end else begin
      o.first  = 0;
      o.last   = 0;
      o.centre = 0;
    end
    return o;
  endfunction

  function automatic outcome_t expect_run(input int p, input int k, input int l,
                                          input int others[NUM_DLY]);
    int codes[$];
    int step;
    step = (trn_cfg.sweep[k].step == 0) ? 1 : int'(trn_cfg.sweep[k].step);
    for (int x = int'(trn_cfg.sweep[k].first); x <= int'(trn_cfg.sweep[k].last); x += step) begin
      codes.push_back(x);
    end
    return longest_run(p, k, l, codes, others);
  endfunction

  function automatic outcome_t expect_track(input int p, input int k, input int l, input int c,
                                            input int offset, input int others[NUM_DLY],
                                            output int centre);
    int codes[$];
    int low;
    int high;
    low    = int'(trn_cfg.sweep[k].first);
    high   = int'(trn_cfg.sweep[k].last);
    centre = c + offset;
    if (centre > high) centre = high;
    if (centre < low) centre = low;
    for (int i = -int'(trn_cfg.span); i <= int'(trn_cfg.span); i++) begin
      if ((centre + i >= low) && (centre + i <= high)) codes.push_back(centre + i);
    end
    return longest_run(p, k, l, codes, others);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic tick(input int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_start();
    @(negedge clk);
    run_start       = 1'b1;
    run_point_model = int'(point);
    @(negedge clk);
    run_start = 1'b0;
  endtask

  task automatic pulse_stop();
    @(negedge clk);
    run_stop = 1'b1;
    @(negedge clk);
    run_stop = 1'b0;
  endtask

  // The point changes at the load step of the change, a few cycles ahead of
  // the pulse at its final descriptor write
  task automatic pulse_change(input int new_point);
    @(negedge clk);
    point = POINT_W'(new_point);
    reload();
    repeat (3) @(negedge clk);
    change = 1'b1;
    if (trn_cfg.track_en) post_expected = 1'b1;
    @(negedge clk);
    change = 1'b0;
  endtask

  task automatic wait_count(ref int counter, input int target, input int limit, input string what);
    int waited;
    waited = 0;
    while ((counter < target) && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    check(counter >= target, $sformatf("%s within %0d cycles", what, limit));
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((trn_req || grant_q || op_busy) && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    check(!trn_req && !grant_q, "engine idle");
  endtask

  task automatic default_knobs();
    win_en          = 1'b1;
    prep_min        = 2;
    prep_max        = 10;
    revoke_pct      = 0;
    revoke_next     = 0;
    revoke_min      = 5;
    revoke_max      = 150;
    longest         = 2000;
    release_limit   = 120;
    force_take_back = 1'b0;
    stop_in_window  = 1'b0;
    engine_reset    = 1'b0;
    long_windows    = 1'b0;
    lat_code        = 4;
    lat_mrw         = 5;
    lat_sweep_base  = 14;
    lat_per_repeat  = '{0, 1, 2, 4, 0, 0, 0, 0};
    lat_osc         = 34;
    jitter          = 0;
    eval_delay_max  = 2;
    missing_pct     = 0;
    for (int k = 0; k < NUM_KINDS; k++) begin
      drift[k] = 0;
      for (int l = 0; l < NUM_LANES; l++) bias[k][l] = 0;
    end
    for (int l = 0; l < NUM_LANES; l++) osc_late[l] = 1'b0;
  endtask

  task automatic default_config();
    trn_cfg          = '0;
    trn_cfg.proc_en  = '1;
    trn_cfg.track_en = 1'b0;
    for (int k = 0; k < NUM_KINDS; k++)
      trn_cfg.sweep[k] = '{first: 8'd0, last: 8'd127, step: 4'd1};
    trn_cfg.repeats  = 4'd4;
    trn_cfg.passes   = 4'd4;
    trn_cfg.interval = 24'd300;
    trn_cfg.span     = 8'd4;
    trn_cfg.gain     = 16'sd1;
    trn_cfg.shift    = 5'd4;
    trn_cfg.clamp    = 7'd31;
    trn_cfg.cbt_set  = 8'(CBT_SET);
    trn_cfg.mr_count = 4'd3;
    for (int i = 0; i < TRN_MR_MAX; i++) begin
      trn_cfg.mr[i].addr = 8'(8'h20 + i);
      trn_cfg.mr[i].data = 8'(8'h90 + i);
    end
  endtask

  // Eyes of every point, and table codes inside them but off centre
  task automatic random_eyes();
    for (int p = 0; p < NUM_POINTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        eye_centre[p][K_CA][l]   = $urandom_range(90, 30);
        eye_centre[p][K_WDQ][l]  = $urandom_range(90, 30);
        eye_centre[p][K_RDQ][l]  = $urandom_range(90, 30);
        eye_centre[p][K_GATE][l] = $urandom_range(90, 30);
        eye_half[p][K_CA][l]     = $urandom_range(14, 6);
        eye_half[p][K_WDQ][l]    = $urandom_range(12, 6);
        eye_half[p][K_RDQ][l]    = $urandom_range(14, 8);
        eye_half[p][K_GATE][l]   = $urandom_range(8, 5);
        for (int k = 0; k < NUM_KINDS; k++) begin
          table_code[p][l*4+k] = eye_centre[p][k][l] + $urandom_range(4) - 2;
        end
      end
    end
    reload();
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int p = 0; p < NUM_POINTS; p++) begin
      snap_valid[p] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) begin
        base_mem[p][l] = '0;
        for (int s = 0; s < 2; s++) snap_model[p][l][s] = 0;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int s = 0; s < 2; s++) begin
        sum_model[l][s]  = 0;
        offset_due[l][s] = 1'b0;
      end
    end
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // A full run of the active point, checked against the eyes
  task automatic full_run(input string name, input bit expect_fail_lane = 1'b0,
                          input int fail_idx = 0);
    int       start_done;
    int       start_windows;
    int       others        [NUM_DLY];
    int       prior         [NUM_DLY];
    outcome_t o;
    int       p;

    p = int'(point);
    for (int i = 0; i < NUM_DLY; i++) begin
      others[i] = table_code[p][i];
      prior[i]  = table_code[p][i];
    end
    start_done    = n_run_done;
    start_windows = windows;
    mr_list_seen.delete();
    foreach (index_writes[i]) index_writes[i] = 0;
    pulse_start();
    tick(2);
    check(stat.state.run_busy, {name, ": run busy after START"});
    wait_count(n_run_done, start_done + 1, RUN_TIMEOUT, {name, ": run ends"});
    wait_idle(500);

    // Kinds in procedure order, each with the codes that the run set prior it
    for (int kind_step = 0; kind_step < 4; kind_step++) begin
      int k;
      k = (kind_step == 0) ? K_CA : (kind_step == 1) ? K_GATE : (kind_step == 2) ? K_RDQ : K_WDQ;
      if (!trn_cfg.proc_en[(kind_step==0)?0 : kind_step]) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          check(table_code[p][l*4+k] == prior[l*4+k], {name, ": disabled kind left alone"});
        end
        continue;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        o = expect_run(p, k, l, others);
        if (o.pass) others[l*4+k] = o.centre;
        check(table_code[p][l*4+k] == others[l*4+k], $sformatf(
              "%s: table code %0d is %0d, expected %0d",
              name,
              l * 4 + k,
              table_code[p][l*4+k],
              others[l*4+k]
              ));
        check(phy[l*4+k] == table_code[p][l*4+k], $sformatf(
              "%s: PHY code %0d differs from the table after release", name, l * 4 + k));
        check(
            (result_mem[l*4+k].width == 8'(o.width)) && (result_mem[l*4+k].first == 8'(o.first))
              && (result_mem[l*4+k].last == 8'(o.last))
              && (result_mem[l*4+k].centre == 8'(o.centre)),
            $sformatf(
            "%s: RESULT %0d is %0d..%0d centre %0d width %0d, expected %0d..%0d %0d %0d",
            name,
            l * 4 + k,
            result_mem[l*4+k].first,
            result_mem[l*4+k].last,
            result_mem[l*4+k].centre,
            result_mem[l*4+k].width,
            o.first,
            o.last,
            o.centre,
            o.width
            ));
        check(stat.state.run_fail[l*4+k] == !o.pass, $sformatf(
              "%s: FAIL bit %0d is %0b", name, l * 4 + k, stat.state.run_fail[l*4+k]));
        if (!o.pass) begin
          check(table_code[p][l*4+k] == prior[l*4+k], {name, ": failed code left in the table"});
          check(index_writes[l*4+k] == 0, $sformatf(
                "%s: failed code %0d written to the table", name, l * 4 + k));
        end
      end
    end

    // Oscillator baseline with the write DQ centres
    for (int l = 0; l < NUM_LANES; l++) begin
      if (!trn_cfg.proc_en[4]) break;
      check(base_mem[p][l].valid && (int'(base_mem[p][l].count) == osc_count(l
            )) && (int'(base_mem[p][l].code) == table_code[p][l*4+K_WDQ]), $sformatf(
            "%s: baseline of lane %0d is %0b %0d %0d",
            name,
            l,
            base_mem[p][l].valid,
            base_mem[p][l].count,
            base_mem[p][l].code
            ));
      check((int'(stat.state.osc_count[l]) == osc_count(l)) && (stat.state.osc_step[l] == '0), {
            name, ": OSC_LAST after the baseline"});
    end

    check(stat.state.result == (expect_fail_lane ? RESULT_FAILED : RESULT_DONE), $sformatf(
          "%s: result %s", name, stat.state.result.name()));
    if (expect_fail_lane) check(stat.state.run_fail[fail_idx], {name, ": expected FAIL bit"});
    check(!stat.state.run_busy && !cbt_mode, {name, ": idle and out of training after the run"});

    // MR list at the start, each entry in order, repeats only of a cut entry
    begin
      int want_index;
      want_index = 0;
      foreach (mr_list_seen[i]) begin
        int want;
        want = (int'(trn_cfg.mr[want_index].addr) << 8) | int'(trn_cfg.mr[want_index].data);
        if (mr_list_seen[i] == want) want_index++;
        else if ((want_index == 0)
                 || (mr_list_seen[i] != ((int'(trn_cfg.mr[want_index-1].addr) << 8)
                                         | int'(trn_cfg.mr[want_index-1].data))))
          fail($sformatf("%s: MR list write %04h out of order", name, mr_list_seen[i]));
        if (want_index == int'(trn_cfg.mr_count)) break;
      end
      check(want_index == int'(trn_cfg.mr_count), $sformatf(
            "%s: %0d of %0d MR list entries written", name, want_index, trn_cfg.mr_count));
    end
    $display("%s: %0d windows, %0d revokes so far, worst release %0d cycles", name,
             windows - start_windows, revokes, max_release);
  endtask

  // One tracking pass, checked against the eyes and the drift model
  task automatic track_pass(input string name, input bit post, input bit expect_fail = 1'b0);
    int       start_done;
    int       p;
    int       others     [NUM_DLY];
    int       c          [NUM_DLY];
    outcome_t o;
    int       centre;
    int       offset;

    p = int'(point);
    for (int i = 0; i < NUM_DLY; i++) begin
      others[i] = table_code[p][i];
      c[i]      = table_code[p][i];
    end
    start_done = n_track_done;
    foreach (index_writes[i]) index_writes[i] = 0;
    wait_count(n_track_done, start_done + 1, 20000, {name, ": tracking pass ends"});
    tick(4);

    // Read gate, then read DQ with the new gate codes
    for (int s = 0; s < 2; s++) begin
      int k;
      k = (s == 0) ? K_GATE : K_RDQ;
      for (int l = 0; l < NUM_LANES; l++) begin
        int si;
        si = sum_index(k);
        offset = (offset_due[l][si] && snap_valid[p]) ? sum_model[l][si] - snap_model[p][l][si] : 0;
        o = expect_track(p, k, l, c[l*4+k], offset, others, centre);
        offset_due[l][si] = 1'b0;
        if (o.pass) begin
          others[l*4+k] = o.centre;
          sum_model[l][si] += o.centre - centre;
          if (sum_model[l][si] > 511) sum_model[l][si] = 511;
          if (sum_model[l][si] < -512) sum_model[l][si] = -512;
        end
        check(table_code[p][l*4+k] == others[l*4+k], $sformatf(
              "%s: table code %0d is %0d, expected %0d (read %0d, offset %0d)",
              name,
              l * 4 + k,
              table_code[p][l*4+k],
              others[l*4+k],
              c[l*4+k],
              offset
              ));
        check(stat.state.track_fail[l*4+k] == !o.pass, $sformatf(
              "%s: tracking FAIL bit %0d", name, l * 4 + k));
        check(dut_sum(l, si) == sum_model[l][si], $sformatf(
              "%s: sum of lane %0d kind %0d is %0d, expected %0d",
              name,
              l,
              k,
              dut_sum(
                  l, si
              ),
              sum_model[l][si]
              ));
        if (!o.pass) begin
          check(phy[l*4+k] == c[l*4+k], {name, ": failing code written back"});
          check(index_writes[l*4+k] == 0, $sformatf(
                "%s: failing code %0d written to the table", name, l * 4 + k));
        end
      end
    end

    // Write DQ from the baseline and the oscillator
    for (int l = 0; l < NUM_LANES; l++) begin
      int step;
      int want;
      if (!base_mem[p][l].valid) continue;
      step = tracking_step(osc_count(l), int'(base_mem[p][l].count));
      want = int'(base_mem[p][l].code) + step;
      if (want < 0) want = 0;
      if (want > 255) want = 255;
      check(table_code[p][l*4+K_WDQ] == want, $sformatf(
            "%s: write DQ code of lane %0d is %0d, expected %0d",
            name,
            l,
            table_code[p][l*4+K_WDQ],
            want
            ));
      check((int'(stat.state.osc_count[l]) == osc_count(l
            )) && (int'(signed'(stat.state.osc_step[l])) == step), {name, ": OSC_LAST"});
    end
    if (post)
      check(post_window_reads == 3, $sformatf(
            "%s: %0d steps in the post-change window", name, post_window_reads));
  endtask

  task automatic point_change(input int new_point);
    int old_point;
    old_point = int'(point);
    if (new_point != old_point) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < 2; s++) begin
          snap_model[old_point][l][s] = sum_model[l][s];
          offset_due[l][s]            = 1'b1;
        end
      end
      snap_valid[old_point] = 1'b1;
    end
    pulse_change(new_point);
  endtask


  // A change pulse between two windows of a run ends it with CHANGED
  task automatic change_in_run();
    int done0;
    int changed0;
    int windows0;
    int writes0;
    default_knobs();
    default_config();
    random_eyes();
    revoke_pct = 100;
    revoke_min = 20;
    revoke_max = 40;
    done0      = n_run_done;
    changed0   = n_changed;
    windows0   = windows;
    pulse_start();
    wait_count(windows, windows0 + 3, 20000, "change in a run: three windows");
    win_en = 1'b0;
    while (grant_q) tick();
    tick(5);
    check(stat.state.run_busy && trn_req, "change in a run: run waits for its next window");
    writes0 = table_writes;
    point_change(1);
    tick(3);
    check(n_run_done == done0 + 1 && n_changed == changed0 + 1, "change in a run: run ends");
    check(stat.state.result == RESULT_CHANGED, $sformatf(
          "change in a run: result %s", stat.state.result.name()));
    check(!stat.state.run_busy, "change in a run: run no longer busy");
    tick(40);
    check(!trn_req && (table_writes == writes0), "change in a run: no request or write after it");
    win_en = 1'b1;
    point_change(0);
  endtask

  // A lane whose eye lies outside the sweep fails its kind and the run
  task automatic no_pass_in_run();
    int fail0;
    default_knobs();
    default_config();
    random_eyes();
    bias[K_RDQ][0] = 100;
    fail0          = n_run_fail;
    full_run("run with no read DQ pass", 1'b1, 0 * 4 + K_RDQ);
    check(n_run_fail == fail0 + 1, "run with no pass: RUN_FAIL event");
    check(stat.state.run_fail[0*4+K_WDQ], "run with no pass: write DQ of the lane fails too");
    wait_idle(1000);
    bias[K_RDQ][0] = 0;
  endtask

  // Tracking after a run, with a drift injected on every tracked kind
  task automatic drift_tracking();
    default_knobs();
    default_config();
    random_eyes();
    full_run("run before tracking");
    wait_idle(1000);
    drift[K_GATE]    = 2;
    drift[K_RDQ]     = -3;
    drift[K_WDQ]     = 3;
    trn_cfg.track_en = 1'b1;
    track_pass("tracking pass 1", 1'b0);
    drift[K_GATE] = 5;
    drift[K_RDQ]  = -4;
    drift[K_WDQ]  = 6;
    track_pass("tracking pass 2", 1'b0);

    // Tracking at the low end of the gate range, where lane 0 starts from a
    // code below FIRST and skips the codes under it
    if (table_code[point][1*4+K_GATE] < table_code[point][0*4+K_GATE] + 12) begin
      eye_centre[point][K_GATE][1]  = table_code[point][0*4+K_GATE] + 20;
      table_code[point][1*4+K_GATE] = table_code[point][0*4+K_GATE] + 20;
      reload();
    end
    trn_cfg.sweep[K_GATE].first = 8'(table_code[point][0*4+K_GATE] + 1);
    drift[K_GATE]               = 3;
    partial_masks               = 0;
    track_pass("tracking at the end of the range", 1'b0);
    check(partial_masks > 0, "end of the range: a lane left out of some codes");
    // Both lanes from the same code just below FIRST: the first positions
    // have no lane in range and are left out
    for (int l = 0; l < NUM_LANES; l++) begin
      eye_centre[point][K_GATE][l]  = table_code[point][0*4+K_GATE] - drift[K_GATE];
      table_code[point][l*4+K_GATE] = table_code[point][0*4+K_GATE];
    end
    reload();
    trn_cfg.sweep[K_GATE].first = 8'(table_code[point][0*4+K_GATE] + 1);
    empty_positions             = 0;
    track_pass("tracking from below FIRST on both lanes", 1'b0);
    check(empty_positions == 0, "positions with no lane issue nothing");
    trn_cfg.sweep[K_GATE].first = 8'd0;

    // Steps cut by revokes are done again in later windows
    revoke_pct                  = 50;
    revoke_min                  = 20;
    revoke_max                  = 200;
    drift[K_GATE]               = 4;
    drift[K_RDQ]                = -2;
    drift[K_WDQ]                = 4;
    track_pass("tracking pass with revokes", 1'b0);

    // A post-change window cut by a revoke leaves the rest of the pass to
    // later windows
    revoke_pct  = 0;
    revoke_next = 1;
    revoke_min  = 30;
    revoke_max  = 60;
    point_change(int'(point));
    track_pass("post-change pass cut by a revoke", 1'b0);
    trn_cfg.track_en = 1'b0;
    wait_idle(2000);
  endtask

  // A lane whose gate eye has moved far away fails its step and is left alone
  task automatic no_pass_in_tracking();
    int fail0;
    int code_gate;
    int code_rdq;
    int sums      [2];
    fail0            = n_track_fail;
    bias[K_GATE][1]  = 40;
    code_gate        = table_code[point][1*4+K_GATE];
    code_rdq         = table_code[point][1*4+K_RDQ];
    sums[0]          = sum_model[1][SUM_RDQ];
    sums[1]          = sum_model[1][SUM_RGATE];
    trn_cfg.track_en = 1'b1;
    track_pass("tracking with no gate pass", 1'b0);
    check(n_track_fail > fail0, "no gate pass: TRACK_FAIL event");
    check(stat.state.track_fail[1*4+K_GATE], "no gate pass: FAIL bit of the gate code");
    check(table_code[point][1*4+K_GATE] == code_gate && table_code[point][1*4+K_RDQ] == code_rdq,
          "no gate pass: table codes of the lane left");
    check(sum_model[1][SUM_RDQ] == sums[0] && sum_model[1][SUM_RGATE] == sums[1],
          "no gate pass: sums of the lane left");
    bias[K_GATE][1] = 0;
    track_pass("tracking after the gate returns", 1'b0);
    check(!stat.state.track_fail[1*4+K_GATE], "gate returns: FAIL bit cleared");
    trn_cfg.track_en = 1'b0;
    wait_idle(2000);
  endtask

  // Wide tracking moves, each undone by a firmware edit of the table, push
  // the gate sum to its limit
  task automatic sum_limit();
    int p;
    default_knobs();
    default_config();
    random_eyes();
    full_run("run before the sum limit");
    wait_idle(1000);
    p                          = int'(point);
    long_windows               = 1'b1;
    longest                    = 8000;
    trn_cfg.span               = 8'd64;
    trn_cfg.sweep[K_GATE].last = 8'd255;
    trn_cfg.sweep[K_RDQ].last  = 8'd255;
    trn_cfg.track_en           = 1'b1;
    for (int i = 0; i < 10; i++) begin
      drift[K_GATE] = 60;
      track_pass($sformatf("wide move %0d", i), 1'b0);
      trn_cfg.track_en = 1'b0;
      wait_idle(20000);
      drift[K_GATE] = 0;
      for (int l = 0; l < NUM_LANES; l++) table_code[p][l*4+K_GATE] -= 60;
      reload();
      trn_cfg.track_en = 1'b1;
    end
    check(dut_sum(0, SUM_RGATE) == 511 && dut_sum(1, SUM_RGATE) == 511, $sformatf(
          "gate sums %0d and %0d at the limit", dut_sum(0, SUM_RGATE), dut_sum(1, SUM_RGATE)));
    trn_cfg.track_en = 1'b0;
    wait_idle(20000);
    long_windows = 1'b0;
  endtask

  // A long stay at point 0 with drift, then a return to point 1 (finding T4)
  task automatic running_sum();
    int       track_fail0;
    outcome_t o;
    int       centre;
    int       others      [NUM_DLY];
    default_knobs();
    default_config();
    @(negedge clk);
    point = 2'd1;
    random_eyes();
    reset_all();
    for (int p = 0; p < NUM_POINTS; p++) begin
      for (int l = 0; l < NUM_LANES; l++) eye_half[p][K_GATE][l] = 5;
    end
    full_run("run of point 1");
    wait_idle(1000);

    // Drift while at point 1 gives it a snapshot other than zero
    trn_cfg.track_en = 1'b1;
    drift[K_GATE]    = 5;
    drift[K_RDQ]     = 1;
    drift[K_WDQ]     = 1;
    track_pass("stay at point 1", 1'b0);
    trn_cfg.track_en = 1'b0;
    wait_idle(2000);
    check(dut_sum(0, SUM_RGATE) != 0, "gate sum moved at point 1");
    point_change(0);
    full_run("run of point 0");
    wait_idle(1000);
    trn_cfg.track_en = 1'b1;
    for (int i = 1; i <= 4; i++) begin
      drift[K_GATE] = 5 + 3 * i;
      drift[K_RDQ]  = 1 + i;
      drift[K_WDQ]  = 1 + 2 * i;
      track_pass($sformatf("stay at point 0, pass %0d", i), 1'b0);
    end
    wait_idle(2000);
    check(dut_sum(0, SUM_RGATE) - snap_model[1][0][SUM_RGATE] > int'(trn_cfg.span), $sformatf(
          "gate sum moved past the span since point 1, to %0d", dut_sum(0, SUM_RGATE)));

    // The narrow sweep alone would miss the gate eye of point 1
    for (int i = 0; i < NUM_DLY; i++) others[i] = table_code[1][i];
    o = expect_track(1, K_GATE, 0, table_code[1][0*4+K_GATE], 0, others, centre);
    check(!o.pass, "return to point 1: the gate eye is beyond the span without the offset");

    track_fail0 = n_track_fail;
    point_change(1);
    track_pass("post-change pass at point 1", 1'b1);
    check(n_track_fail == track_fail0, "return to point 1: no tracking failure");
    track_pass("second pass at point 1", 1'b0);
    trn_cfg.track_en = 1'b0;
    wait_idle(2000);
  endtask

  // A release that does not come in time, in command-bus training
  task automatic take_back_in_training();
    int done0;
    int taken0;
    int cbt0;
    default_knobs();
    default_config();
    random_eyes();
    trn_cfg.mr_count = 4'd0;
    lat_code         = 30;
    release_limit    = 6;
    revoke_pct       = 100;
    revoke_min       = 50;
    revoke_max       = 60;
    done0            = n_run_done;
    taken0           = n_taken;
    cbt0             = n_taken_cbt;
    pulse_start();
    wait_count(n_run_done, done0 + 1, 20000, "take-back: run ends");
    check(n_taken == taken0 + 1 && n_taken_cbt == cbt0 + 1, "take-back: TAKEN and TAKEN_CBT");
    check(stat.state.result == RESULT_TAKEN, $sformatf(
          "take-back: result %s", stat.state.result.name()));
    check(!stat.state.cbt_active, "take-back: training flag cleared");
    wait_idle(1000);
    tick(50);
    check(!trn_req, "take-back: no request once the run has ended");

    // A controller reset during a tracking window
    default_knobs();
    trn_cfg.track_en = 1'b1;
    taken0           = n_taken;
    while (!grant_q) tick();
    tick(30);
    force_take_back = 1'b1;
    wait_count(n_taken, taken0 + 1, 100, "take-back in tracking: TAKEN");
    trn_cfg.track_en = 1'b0;
    wait_idle(2000);
  endtask

  // STOP between windows and in a window
  task automatic stop_cases();
    int done0;
    int windows0;
    default_knobs();
    default_config();
    random_eyes();
    revoke_pct = 100;
    revoke_min = 20;
    revoke_max = 40;
    done0      = n_run_done;
    windows0   = windows;
    pulse_start();
    wait_count(windows, windows0 + 2, 20000, "stop: two windows");
    win_en = 1'b0;
    while (grant_q) tick();
    tick(3);
    pulse_stop();
    tick(2);
    check(n_run_done == done0 + 1 && stat.state.result == RESULT_STOPPED, "stop between windows");
    tick(10);
    check(!trn_req, "stop between windows: request withdrawn");

    win_en     = 1'b1;
    revoke_pct = 0;
    done0      = n_run_done;
    pulse_start();
    while (!grant_q) tick();
    tick($urandom_range(80, 20));
    stop_in_window = 1'b1;
    pulse_stop();
    wait_count(n_run_done, done0 + 1, RELEASE_BOUND + 4, "stop in a window: run ends");
    check(stat.state.result == RESULT_STOPPED, "stop in a window: STOPPED");
    wait_idle(200);
  endtask

  // An engine reset in a window of command-bus training
  task automatic reset_in_window();
    int waited;
    default_knobs();
    default_config();
    random_eyes();
    pulse_start();
    waited = 0;
    while (!stat.state.cbt_active && waited < 5000) begin
      tick();
      waited++;
    end
    check(stat.state.cbt_active, "reset in a window: training reached");
    tick(5);
    engine_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check(!trn_req, "reset in a window: request low in reset");
    check(!op.req, "reset in a window: no operation in reset");
    @(negedge clk);
    rst_n = 1'b1;
    tick(3);
    check(!stat.state.run_busy && (stat.state.result == RESULT_NONE), "reset clears the run");
    wait_idle(200);
    for (int p = 0; p < NUM_POINTS; p++) begin
      snap_valid[p] = 1'b0;
      for (int l = 0; l < NUM_LANES; l++) base_mem[p][l] = '0;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < 2; k++) begin
        sum_model[l][k]  = 0;
        offset_due[l][k] = 1'b0;
      end
    end
    full_run("run after an engine reset");
    wait_idle(1000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    rst_n           = 1'b0;
    run_start       = 1'b0;
    run_stop        = 1'b0;
    change          = 1'b0;
    point           = '0;
    cycle           = 0;
    grant_q         = 1'b0;
    revoke_q        = 1'b0;
    op_done_q       = 1'b0;
    op_idle_q       = 1'b1;
    op_missing_q    = 1'b0;
    rdmiss_sent     = 0;
    op_busy         = 1'b0;
    op_tail         = 0;
    cbt_mode        = 1'b0;
    seen_low        = 1'b0;
    pass_gap_open   = 1'b0;
    interval_checks = 0;
    prep            = 0;
    prep_target     = 2;
    default_knobs();
    default_config();
    random_eyes();
    reset_all();
    rdmiss_sent = n_rdmiss_evt;

    // Full runs over many windows with revokes at random times
    for (int r = 0; r < NUM_RANDOM_RUNS; r++) begin
      default_config();
      random_eyes();
      revoke_pct     = 80;
      revoke_min     = 3;
      revoke_max     = 160;
      jitter         = 2;
      eval_delay_max = 3;
      missing_pct    = 1;
      for (int k = 0; k < NUM_KINDS; k++) trn_cfg.sweep[k].step = 4'(1 + (r % 3));
      if (r == 1) trn_cfg.proc_en = 5'b11110;
      if (r == 2) trn_cfg.mr_count = 4'd0;
      full_run($sformatf("random run %0d", r));
      wait_idle(1000);
    end
    check(revokes > 50, $sformatf("%0d revokes in the random runs", revokes));

    // The first windows are revoked inside the MR list
    default_config();
    random_eyes();
    revoke_next      = 3;
    revoke_min       = 4;
    revoke_max       = 12;
    lat_mrw          = 6;
    trn_cfg.mr_count = 4'd8;
    cut_list_writes  = 0;
    full_run("run with its MR list cut by revokes");
    check(cut_list_writes > 0, "MR list: a list write cut by a revoke");
    wait_idle(1000);
    lat_mrw     = 5;
    missing_pct = 0;
    tick(8);
    check(n_rdmiss_evt == rdmiss_sent, $sformatf(
          "%0d missing-read events for %0d reported", n_rdmiss_evt, rdmiss_sent));

    change_in_run();
    no_pass_in_run();
    drift_tracking();
    no_pass_in_tracking();
    sum_limit();
    running_sum();
    take_back_in_training();
    stop_cases();
    reset_in_window();

    check(max_track_window <= TRACK_WINDOW_BOUND, "tracking windows within their bound");
    check(track_windows >= 10, $sformatf("%0d tracking windows measured", track_windows));
    check(interval_checks >= 5, $sformatf("%0d tracking intervals measured", interval_checks));
    check(n_window_evt <= windows && n_window_evt >= windows - 2, $sformatf(
          "%0d window events for %0d grants", n_window_evt, windows));
    $display("windows %0d, revokes %0d, take-backs %0d, worst release %0d cycles", windows,
             revokes, take_backs, max_release);
    $display("tracking windows %0d, longest %0d cycles", track_windows, max_track_window);
    finish_test();
  end

  // Watchdog
  initial begin
    repeat (20_000_000) @(posedge clk);
    fail("watchdog");
    finish_test();
  end

endmodule
