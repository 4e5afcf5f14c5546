// =============================================================================
// tb_trn_op.sv : unit testbench of the engine's operation unit
// =============================================================================

module tb_trn_op;
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import trn_op_tb_pkg::*;

  localparam int SEED = 23;
  localparam int NUM_WINDOWS = 600;
  localparam int DONE_LIMIT = 3000;
  localparam int IDLE_LIMIT = 600;
  localparam int DONE_SLACK = 5;
  localparam int TAKE_SLACK = 8;
  localparam int NUM_KINDS_SEEN = 7;

  logic clk;
  logic rst_n;
  logic grant;
  int   errors;
  int   passed;

  lx_trn_cfg_if cfg ();
  lx_trn_op_if op ();
  lx_trn_cmp_if cmp ();
  lx_trn_phy_if phy ();

  lx_trn_op dut (
      .clk     (clk),
      .rst_in_n(rst_n),
      .grant_i (grant),
      .cfg     (cfg),
      .op      (op),
      .cmp     (cmp),
      .phy     (phy)
  );

  logic [MR_W-1:0] desc_addr;
  logic [MR_W-1:0] desc_value;

  trn_op_phy u_phy (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant       (grant),
      .trn         (cfg.trn),
      .desc_addr   (desc_addr),
      .cmd         (phy.cmd),
      .cmd_addr    (phy.cmd_addr),
      .cmd_mr_addr (phy.cmd_mr_addr),
      .cmd_mr_data (phy.cmd_mr_data),
      .wrdata      (phy.wrdata),
      .wrdata_en   (phy.wrdata_en),
      .wrdata_mask (phy.wrdata_mask),
      .rddata      (phy.rddata),
      .rddata_valid(phy.rddata_valid),
      .dly_req     (phy.dly_req),
      .dly_we      (phy.dly_we),
      .dly_idx     (phy.dly_idx),
      .dly_wdata   (phy.dly_wdata),
      .dly_ack     (phy.dly_ack),
      .dly_rdata   (phy.dly_rdata)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void finish_test();
    $display("trn_op: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "trn_op failed");
    end
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 30) finish_test();
  endtask

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  lx_trn_point_t tables[NUM_POINTS];

  task automatic pick_tables();
    for (int n = 0; n < NUM_POINTS; n++) begin
      lx_trn_point_t t;
      t         = '0;
      t.rl      = TIM_W'($urandom_range(40, 6));
      t.wl      = TIM_W'($urandom_range(int'(t.rl), 4));
      t.phy_rl  = PHYRL_W'($urandom_range(6));
      t.t_ccd   = TIM_W'($urandom_range(4) == 0 ? $urandom_range(16, 9) : 8);
      t.t_wtr   = TIM_W'($urandom_range(16, 4));
      t.t_rtw   = TIM_W'($urandom_range(12));
      t.t_mrw   = TIM_W'($urandom_range(24, 4));
      t.t_mrr   = TIM_W'($urandom_range(24, 4));
      t.t_mpc   = TIM_W'($urandom_range(24, 2));
      t.t_cbt   = TIM_W'($urandom_range(24, 2));
      t.t_osc   = OSC_TIME_W'($urandom_range(300, 16));
      tables[n] = t;
    end
    // One point with the shortest gaps, to make back-to-back bursts dense
    tables[0].t_ccd = 8;
    tables[0].t_cbt = 2;
    tables[0].t_mpc = 2;
  endtask

  task automatic pick_config();
    lx_trn_cfg_t            c;
    logic        [MR_W-1:0] operands[4];
    c           = '0;
    operands[0] = MR_W'($urandom());
    for (int i = 1; i < 4; i++) begin
      bit clash;
      do begin
        operands[i] = MR_W'($urandom());
        clash       = 1'b0;
        for (int j = 0; j < i; j++) if (operands[j] == operands[i]) clash = 1'b1;
      end while (clash);
    end
    for (int i = 0; i < NUM_MPC; i++) c.mpc[i] = operands[i];
    desc_addr  = 8'd13;
    desc_value = MR_W'($urandom()) & 8'h3f;
    c.cbt_set  = 8'h01 << $urandom_range(5);
    desc_value = desc_value & ~c.cbt_set;
    c.osc_lsb  = 8'd37;
    c.osc_msb  = 8'd38;
    c.mr_count = TRN_MR_CNT_W'($urandom_range(10));
    for (int i = 0; i < TRN_MR_MAX; i++) begin
      c.mr[i].addr = MR_W'($urandom_range(60, 14));
      c.mr[i].data = MR_W'($urandom());
    end
    for (int i = 0; i < NUM_CBT_PAT; i++) c.cbt_pat[i] = CBT_PAT_W'($urandom());
    c.rdc_pat = BURST_BEATS'($urandom());
    c.rdc_inv = {LANE_DATA_W'($urandom()), LANE_DATA_W'($urandom())};
    c.seed    = ($urandom_range(7) == 0) ? '0 : SEED_W'($urandom());
    c.repeats = REPEAT_W'(4);
    for (int n = 0; n < NUM_POINTS; n++) c.point[n] = tables[n];
    cfg.trn = c;
  endtask

  task automatic pick_eyes();
    for (int i = 0; i < NUM_DLY; i++) begin
      u_phy.eye_centre[i]  = $urandom_range(200, 40);
      u_phy.eye_half[i]    = $urandom_range(10, 3);
      u_phy.table_codes[i] = CODE_W'(u_phy.eye_centre[i]);
      u_phy.codes[i]       = CODE_W'(u_phy.eye_centre[i]);
    end
    for (int l = 0; l < NUM_LANES; l++) u_phy.osc_base[l] = OSC_W'($urandom_range(60000, 1000));
    u_phy.osc_count = u_phy.osc_base;
  endtask

  // ---------------------------------------------------------------------------
  // Timing rules, from the specification's tables
  // ---------------------------------------------------------------------------
  localparam int K_MRW = 0;
  localparam int K_MRR = 1;
  localparam int K_RDC = 2;
  localparam int K_WFF = 3;
  localparam int K_RFF = 4;
  localparam int K_OSC = 5;
  localparam int K_CBT = 6;

  function automatic int kind_of(input lx_cmd_e command, input logic [MR_W-1:0] operand);
    case (command)
      CMD_MRW: return K_MRW;
      CMD_MRR: return K_MRR;
      CMD_CBT: return K_CBT;
      CMD_MPC: begin
        if (operand == cfg.trn.mpc[MPC_RDC]) return K_RDC;
        if (operand == cfg.trn.mpc[MPC_WFF]) return K_WFF;
        if (operand == cfg.trn.mpc[MPC_RFF]) return K_RFF;
        return K_OSC;
      end
      default: return -1;
    endcase
  endfunction

  function automatic bit data_read(input int k);
    return k == K_MRR || k == K_RDC || k == K_RFF || k == K_CBT;
  endfunction

  function automatic int min_gap(input int x, input int y, input lx_trn_point_t t);
    int gap;
    gap = (x == K_CBT) ? 2 : 4;
    if (x == K_MRW && int'(t.t_mrw) > gap) gap = t.t_mrw;
    if (x == K_MRR && int'(t.t_mrr) > gap) gap = t.t_mrr;
    if ((x == K_RDC || x == K_WFF || x == K_RFF || x == K_OSC)
        && (y == K_MRW || y == K_CBT || y == K_OSC) && int'(t.t_mpc) > gap)
      gap = t.t_mpc;
    if (x == K_OSC && y == K_MRR && int'(t.t_osc) > gap) gap = t.t_osc;
    if (x == K_OSC && (y == K_RDC || y == K_WFF || y == K_RFF) && int'(t.t_mpc) > gap)
      gap = t.t_mpc;
    if (x == K_CBT && (y == K_CBT || y == K_MRW) && int'(t.t_cbt) > gap) gap = t.t_cbt;
    if (data_read(x) && (data_read(y) || y == K_WFF) && int'(t.t_ccd) > gap) gap = t.t_ccd;
    if (data_read(x) && y == K_WFF && int'(t.rl) + 8 + int'(t.t_rtw) - int'(t.wl) > gap)
      gap = int'(t.rl) + 8 + int'(t.t_rtw) - int'(t.wl);
    if (x == K_WFF && data_read(y) && int'(t.wl) + 8 + int'(t.t_wtr) > gap)
      gap = int'(t.wl) + 8 + int'(t.t_wtr);
    if (x == K_WFF && y == K_WFF && int'(t.t_ccd) > gap) gap = t.t_ccd;
    return gap;
  endfunction

  // ---------------------------------------------------------------------------
  // Slot monitor
  // ---------------------------------------------------------------------------
  // Every engine command meets every rule against every earlier one, and a
  // repeat after the first of its operation is at the first CK allowed
  int            cycle;
  int            last_ck            [NUM_KINDS_SEEN];
  bit            last_seen          [NUM_KINDS_SEEN];
  lx_trn_point_t cur_tab;
  bit            flow_on;
  bit            flow_started;
  int            flow_index;
  lx_trn_op_e    flow_kind;
  int            flow_total;
  int            count_back_to_back;

  function automatic int flow_next_kind();
    if (flow_kind == OP_CBT) return K_CBT;
    if (flow_kind == OP_RDC) return K_RDC;
    return (flow_index % 2 == 0) ? K_WFF : K_RFF;
  endfunction

  function automatic int earliest_ck(input int y);
    int ck;
    ck = 0;
    for (int x = 0; x < NUM_KINDS_SEEN; x++) begin
      if (last_seen[x] && last_ck[x] + min_gap(x, y, cur_tab) > ck)
        ck = last_ck[x] + min_gap(x, y, cur_tab);
    end
    return ck;
  endfunction

  always @(posedge clk) begin
    int seen;
    int due;
    seen = 0;
    due  = -1;
    if (flow_on && flow_started && flow_index < flow_total) due = earliest_ck(flow_next_kind());
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (phy.cmd[p] != CMD_NOP) begin
        int k;
        int ck;
        seen++;
        k  = kind_of(phy.cmd[p], phy.cmd_mr_data[p]);
        ck = 4 * cycle + p;
        `FAIL_IF(!grant, "engine command while not granted")
        `FAIL_IF(k < 0, $sformatf("command %0d from the engine", phy.cmd[p]))
        if (k >= 0) begin
          for (int x = 0; x < NUM_KINDS_SEEN; x++) begin
            if (last_seen[x]) begin
              `FAIL_IF(ck - last_ck[x] < min_gap(x, k, cur_tab),
                           $sformatf("kind %0d at CK %0d only %0d CK after kind %0d, rule %0d", k,
                                     ck, ck - last_ck[x], x, min_gap(x, k, cur_tab)))
            end
          end
          if (due >= 0) begin
            `FAIL_IF(ck != due || k != flow_next_kind(),
                     $sformatf("repeat kind %0d at CK %0d, due kind %0d at CK %0d", k, ck,
                               flow_next_kind(), due))
            if (ck - last_ck[k] == min_gap(k, k, cur_tab)) count_back_to_back++;
          end
          last_ck[k]   = ck;
          last_seen[k] = 1'b1;
          if (flow_on) begin
            flow_started = 1'b1;
            flow_index++;
          end
        end
      end
    end
    `FAIL_IF(seen > 1, "two engine commands in one cycle")
    if (due >= 0 && seen == 0 && due < 4 * cycle + 4) begin
      fail($sformatf("repeat due at CK %0d not issued", due));
    end
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Records and events
  // ---------------------------------------------------------------------------
  typedef struct {
    int                                cycle;
    logic                              first;
    logic                              last;
    logic                              timely;
    logic [NUM_LANES-1:0]              lane_mask;
    logic [NUM_LANES-1:0][CODE_W-1:0]  code;
    logic [NUM_LANES-1:0][BURST_W-1:0] data;
    logic [NUM_LANES-1:0][BURST_W-1:0] expected;
    logic [NUM_LANES-1:0][BURST_W-1:0] care;
  } record_t;

  record_t                            got           [$];
  int                                 missing_count;
  int                                 missing_cycle;
  int                                 done_cycle;
  bit                                 done_seen;
  logic    [NUM_LANES-1:0]            done_pass;
  logic    [NUM_LANES-1:0][RET_W-1:0] done_data;

  always @(posedge clk) begin
    if (cmp.valid) begin
      got.push_back('{cycle, cmp.first, cmp.last, cmp.timely, cmp.lane_mask, cmp.code, cmp.data,
                    cmp.expected, cmp.care});
    end
    if (op.missing) begin
      missing_count++;
      if (missing_cycle < 0) missing_cycle = cycle;
    end
    if (op.done) begin
      done_cycle = cycle;
      done_seen  = 1'b1;
      done_pass  = op.lane_pass;
      done_data  = op.data;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference of the read returns
  // ---------------------------------------------------------------------------
  // Phases fill the oldest read in order. A read not whole when a phase comes
  // after its deadline, or never whole, is missing. It fails every later read
  // of the operation, whose phases are then thrown away.
  typedef struct {
    bit                                        whole;
    bit                                        timely;
    logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] data;
  } outcome_t;

  task automatic predict(input int read_base, input int deliv_base, input int total,
                         output outcome_t result[$], output bit failed, output int last_deadline);
    int       r;
    int       fill;
    bit       on_time;
    outcome_t current;
    result.delete();
    failed        = 1'b0;
    r             = read_base;
    fill          = 0;
    on_time       = 1'b1;
    current       = '{1'b0, 1'b0, '0};
    last_deadline = -1;
    for (int i = read_base; i < u_phy.reads.size(); i++) last_deadline = u_phy.reads[i].deadline;
    for (int i = deliv_base; i < u_phy.delivered.size() && !failed; i++) begin
      int pos;
      pos = u_phy.delivered[i].pos;
      if (r >= u_phy.reads.size()) begin
        fail($sformatf("model delivered phase %0d with no read of the operation", pos));
        break;
      end
      if (pos / 4 > u_phy.reads[r].deadline) begin
        failed = 1'b1;
        break;
      end
      if (pos != u_phy.reads[r].nominal + fill) on_time = 1'b0;
      current.data[fill] = u_phy.delivered[i].data;
      fill++;
      if (fill == BURST_PHASES) begin
        current.whole  = 1'b1;
        current.timely = on_time;
        result.push_back(current);
        r++;
        fill    = 0;
        on_time = 1'b1;
        current = '{1'b0, 1'b0, '0};
      end
    end
    if (r < u_phy.reads.size()) failed = 1'b1;
    while (result.size() < total && failed) result.push_back('{1'b0, 1'b0, '0});
  endtask

  function automatic logic [NUM_LANES-1:0][BURST_W-1:0] lanes(
      input logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] data);
    logic [NUM_LANES-1:0][BURST_W-1:0] out;
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < BURST_BEATS; b++) out[l][b*8+:8] = data[b/2][(b%2)*16+l*8+:8];
    end
    return out;
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  typedef struct {
    lx_trn_op_e                       kind;
    lx_trn_mrw_e                      mrw;
    int                               point;
    bit                               code_set;
    int                               code_kind;
    logic [NUM_LANES-1:0][CODE_W-1:0] code;
    int                               repeats;
    logic [NUM_LANES-1:0]             lane_mask;
  } op_t;

  typedef struct {
    lx_cmd_e              cmd;
    logic [ROW_MAX_W-1:0] addr;
    logic [MR_W-1:0]      mr_addr;
    logic [MR_W-1:0]      mr_data;
  } expect_cmd_t;

  typedef struct {
    logic                 we;
    logic [DLY_IDX_W-1:0] idx;
    logic [CODE_W-1:0]    code;
  } expect_access_t;

  logic [NUM_LANES-1:0][CODE_W-1:0] held_ca;
  bit                               reset_pending;
  int                               count_ops          [8];
  int                               count_stops;
  int                               count_takes;
  int                               count_failed;
  int                               count_late;
  int                               count_exit_on_stop;
  int                               count_edge_whole;

  function automatic int reps(input op_t o);
    return (o.repeats == 0) ? 1 : o.repeats;
  endfunction

  function automatic int records_of(input op_t o);
    if (o.kind == OP_CBT || o.kind == OP_RDC || o.kind == OP_FIFO) return reps(o);
    if (o.kind == OP_OSC) return 2;
    return 0;
  endfunction

  task automatic expected_commands(input op_t o, input bit training, output expect_cmd_t list[$]);
    int count;
    list.delete();
    case (o.kind)
      OP_MRW: begin
        if (o.mrw == MRW_LIST) begin
          count = (cfg.trn.mr_count > TRN_MR_MAX) ? TRN_MR_MAX : cfg.trn.mr_count;
          for (int i = 0; i < count; i++) begin
            list.push_back('{CMD_MRW, '0, cfg.trn.mr[i].addr, cfg.trn.mr[i].data});
          end
        end else if (o.mrw == MRW_ENTER && !training) begin
          list.push_back('{CMD_MRW, '0, desc_addr, desc_value | cfg.trn.cbt_set});
        end else if (o.mrw == MRW_EXIT && training) begin
          list.push_back('{CMD_MRW, '0, desc_addr, desc_value});
        end
      end
      OP_CBT: begin
        for (int r = 0; r < reps(o); r++) begin
          list.push_back('{CMD_CBT, ROW_MAX_W'(cfg.trn.cbt_pat[r%4]), '0, '0});
        end
      end
      OP_RDC:
      for (int r = 0; r < reps(o); r++) list.push_back('{CMD_MPC, '0, '0, cfg.trn.mpc[MPC_RDC]});
      OP_FIFO: begin
        for (int r = 0; r < reps(o); r++) begin
          list.push_back('{CMD_MPC, '0, '0, cfg.trn.mpc[MPC_WFF]});
          list.push_back('{CMD_MPC, '0, '0, cfg.trn.mpc[MPC_RFF]});
        end
      end
      OP_OSC: begin
        list.push_back('{CMD_MPC, '0, '0, cfg.trn.mpc[MPC_OSC]});
        list.push_back('{CMD_MRR, '0, cfg.trn.osc_lsb, '0});
        list.push_back('{CMD_MRR, '0, cfg.trn.osc_msb, '0});
      end
      default: ;
    endcase
  endtask

  task automatic expected_accesses(input op_t o, input bit training,
                                   output expect_access_t list[$]);
    list.delete();
    case (o.kind)
      OP_MRW: begin
        if (o.mrw == MRW_ENTER && !training) begin
          list.push_back('{1'b0, DLY_IDX_W'(DLY_CA), u_phy.codes[DLY_CA]});
          list.push_back('{1'b0, DLY_IDX_W'(4 + DLY_CA), u_phy.codes[4+DLY_CA]});
        end else if (o.mrw == MRW_EXIT && training) begin
          list.push_back('{1'b1, DLY_IDX_W'(DLY_CA), held_ca[0]});
          list.push_back('{1'b1, DLY_IDX_W'(4 + DLY_CA), held_ca[1]});
        end
      end
      OP_CODE_RD: begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (o.lane_mask[l]) begin
            list.push_back('{1'b0, DLY_IDX_W'(l * 4 + o.code_kind), u_phy.codes[l*4+o.code_kind]});
          end
        end
      end
      default: begin
        if (o.kind == OP_CODE_WR || o.code_set) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            if (o.lane_mask[l]) list.push_back('{1'b1, DLY_IDX_W'(l * 4 + o.code_kind), o.code[l]});
          end
        end
      end
    endcase
  endtask

  // Drive one operation, with a stop or a take-back after the given number of
  // cycles (negative for none), and check all it did
  task automatic run_op(input op_t o, input int stop_after, input int take_after);
    int                                         cmd_base;
    int                                         read_base;
    int                                         deliv_base;
    int                                         access_base;
    int                                         start_cycle;
    int                                         stop_cycle;
    int                                         take_cycle;
    int                                         waited;
    bit                                         training;
    bit                                         stop_training;
    bit                                         stopped;
    bit                                         taken;
    bit                                         failed;
    int                                         last_deadline;
    expect_cmd_t                                want_cmds     [$];
    expect_access_t                             want_access   [$];
    outcome_t                                   outcome       [$];
    logic           [NUM_LANES-1:0]             pass;
    logic           [NUM_LANES-1:0][ RET_W-1:0] data;
    logic           [NUM_LANES-1:0][CODE_W-1:0] read_code;

    read_code     = '0;
    training      = op.cbt;
    stop_training = 1'b0;
    cmd_base      = u_phy.commands.size();
    read_base     = u_phy.reads.size();
    deliv_base    = u_phy.delivered.size();
    access_base   = u_phy.accesses.size();
    expected_commands(o, training, want_cmds);
    expected_accesses(o, training, want_access);
    got.delete();
    missing_count = 0;
    missing_cycle = -1;
    done_seen     = 1'b0;
    stop_cycle    = -1;
    take_cycle    = -1;
    count_ops[o.kind]++;

    cur_tab      = tables[o.point];
    u_phy.rl     = tables[o.point].rl;
    u_phy.wl     = tables[o.point].wl;
    u_phy.phy_rl = tables[o.point].phy_rl;
    flow_on      = (o.kind == OP_CBT || o.kind == OP_RDC || o.kind == OP_FIFO);
    flow_started = 1'b0;
    flow_index   = 0;
    flow_kind    = o.kind;
    flow_total   = (o.kind == OP_FIFO) ? 2 * reps(o) : reps(o);

    op.req       = 1'b1;
    op.kind      = o.kind;
    op.mrw       = o.mrw;
    op.point     = POINT_W'(o.point);
    op.code_set  = o.code_set;
    op.code_kind = KIND_W'(o.code_kind);
    op.code      = o.code;
    op.repeats   = REPEAT_W'(o.repeats);
    op.lane_mask = o.lane_mask;
    op.mr_addr   = desc_addr;
    op.mr_data   = desc_value;
    start_cycle  = cycle;

    waited       = 0;
    while (!done_seen) begin
      @(negedge clk);
      waited++;
      // Training as the unit sees it when it takes the stop
      if (stop_cycle >= 0 && cycle == stop_cycle + 1) stop_training = op.cbt;
      if (waited == stop_after) begin
        op.stop    = 1'b1;
        stop_cycle = cycle;
        flow_on    = 1'b0;
      end
      if (waited == take_after) begin
        grant      = 1'b0;
        take_cycle = cycle;
        flow_on    = 1'b0;
      end
      if (missing_cycle >= 0) flow_on = 1'b0;
      if (waited > DONE_LIMIT) begin
        fail($sformatf("operation %0d not done after %0d cycles", o.kind, DONE_LIMIT));
        break;
      end
    end
    flow_on = 1'b0;
    stopped = stop_cycle >= 0 && stop_cycle < done_cycle;
    taken   = take_cycle >= 0 && take_cycle < done_cycle;
    if (stopped) count_stops++;
    if (taken) count_takes++;

    // Request falls, or the next one follows, in the cycle after done
    op.req = 1'b0;
    data   = done_data;
    pass   = done_pass;

    // Delay-code accesses: a prefix of the expected ones, whole unless cut
    // short, then the CA write-back of a stop in training
    begin
      int made;
      int tail;
      made = u_phy.accesses.size() - access_base;
      tail = 0;
      for (int i = 0; i < made; i++) begin
        automatic access_t a = u_phy.accesses[access_base+i];
        bit                back;
        bit                fits;
        back = stopped && stop_training && a.first > stop_cycle;
        fits = i < want_access.size() && a.we == want_access[i].we && a.idx == want_access[i].idx
            && a.code == want_access[i].code;
        if (back) begin
          tail++;
          `FAIL_IF(
              !a.we || a.idx != DLY_IDX_W'((tail - 1) * 4 + DLY_CA) || a.code != held_ca[tail-1],
              $sformatf("CA write-back %0d of a stop: %0b %0d %h", tail, a.we, a.idx, a.code))
        end else begin
          // A take-back reloads the codes, so a read after it sees the table
          if (taken && !a.we && a.cycle >= take_cycle && i < want_access.size()) begin
            fits = a.idx == want_access[i].idx;
          end
          `FAIL_IF(!fits, $sformatf(
                   "delay-code access %0d of op %0d: %0b %0d %h", i, o.kind, a.we, a.idx, a.code))
          if (fits && o.kind == OP_MRW && o.mrw == MRW_ENTER) held_ca[a.idx[DLY_IDX_W-1]] = a.code;
          if (!a.we) read_code[a.idx[DLY_IDX_W-1]] = a.code;
        end
      end
      if (!stopped && !taken) begin
        `FAIL_IF(made != want_access.size(), $sformatf("op %0d made %0d of %0d code accesses",
                                                       o.kind, made, want_access.size()))
      end
      if (stopped && stop_training && !taken)
        `FAIL_IF(tail != 2 && !(o.kind == OP_MRW && o.mrw == MRW_EXIT), $sformatf(
                 "stop in training wrote back %0d CA codes", tail))
    end

    // Command stream: a prefix of the expected one, whole unless cut short,
    // then the exit of a stop in training
    begin
      int issued;
      int extra;
      issued = u_phy.commands.size() - cmd_base;
      extra  = 0;
      for (int i = 0; i < issued; i++) begin
        automatic cmd_t c = u_phy.commands[cmd_base+i];
        if (i < want_cmds.size() && c.cmd == want_cmds[i].cmd && c.addr == want_cmds[i].addr
            && c.mr_addr == want_cmds[i].mr_addr && c.mr_data == want_cmds[i].mr_data
            && !(stopped && c.cycle > stop_cycle)) begin
          passed++;
        end else if (stopped && c.cmd == CMD_MRW && c.mr_addr == desc_addr
                     && c.mr_data == desc_value && i == issued - 1) begin
          extra = 1;
          passed++;
          count_exit_on_stop++;
        end else begin
          fail($sformatf(
               "op %0d command %0d: %0d addr %h mr %h/%h at cycle %0d",
               o.kind,
               i,
               c.cmd,
               c.addr,
               c.mr_addr,
               c.mr_data,
               c.cycle
               ));
        end
        if (missing_cycle >= 0 && data_read(kind_of(c.cmd, c.mr_data))) begin
          `FAIL_IF(c.cycle > missing_cycle + 1, "read issued after a missing burst")
        end
      end
      if (!stopped && !taken && missing_cycle < 0) begin
        `FAIL_IF(issued != want_cmds.size(), $sformatf("op %0d issued %0d of %0d commands", o.kind,
                                                       issued, want_cmds.size()))
      end
      if (stopped && stop_training && !taken) begin
        `FAIL_IF(extra == 0 && !(o.kind == OP_MRW && o.mrw == MRW_EXIT),
                 "stop in command-bus training without the exit MRW")
      end
      if (stopped || taken) begin
        `FAIL_IF(u_phy.training && !taken, "stopped operation done in command-bus training")
      end
    end

    // Read returns and compare records
    predict(read_base, deliv_base, records_of(o), outcome, failed, last_deadline);
    if (failed && !taken) count_failed++;
    if (o.kind == OP_CBT || o.kind == OP_RDC || o.kind == OP_FIFO) begin
      if (!stopped && !taken) begin
        `FAIL_IF(got.size() != records_of(o), $sformatf("op %0d gave %0d records of %0d", o.kind,
                                                        got.size(), records_of(o)))
      end
      for (int k = 0; k < got.size() && k < outcome.size(); k++) begin
        logic [NUM_LANES-1:0][BURST_W-1:0] want_data;
        logic [NUM_LANES-1:0][BURST_W-1:0] want_expected;
        logic [NUM_LANES-1:0][BURST_W-1:0] want_care;
        want_data     = lanes(outcome[k].data);
        want_care     = '1;
        want_expected = '0;
        for (int l = 0; l < NUM_LANES; l++) begin
          if (o.kind == OP_CBT) begin
            want_expected[l] = BURST_W'(cfg.trn.cbt_pat[k%4]);
            want_care[l]     = BURST_W'(8'h3f);
          end else if (o.kind == OP_RDC) begin
            for (int b = 0; b < BURST_BEATS; b++) begin
              want_expected[l][b*8+:8] = {8{cfg.trn.rdc_pat[b]}} ^ cfg.trn.rdc_inv[l];
            end
          end
        end
        if (o.kind == OP_FIFO && read_base + k < u_phy.reads.size()) begin
          want_expected = lanes(u_phy.wff_sent[u_phy.reads[read_base+k].wff]);
        end
        if (!outcome[k].timely) count_late++;
        `FAIL_IF(got[k].first != (k == 0) || got[k].last != (k == records_of(o
                 ) - 1) || got[k].timely != outcome[k].timely || got[k].lane_mask != o.lane_mask ||
                     got[k].code != o.code,
                 $sformatf(
                 "op %0d record %0d: first %0b last %0b timely %0b (expected %0b)",
                 o.kind,
                 k,
                 got[k].first,
                 got[k].last,
                 got[k].timely,
                 outcome[k].timely
                 ))
        if (outcome[k].whole) begin
          `FAIL_IF(got[k].data != want_data, $sformatf("op %0d record %0d data", o.kind, k))
        end
        if (o.kind != OP_FIFO || read_base + k < u_phy.reads.size()) begin
          `FAIL_IF(got[k].expected != want_expected || got[k].care != want_care,
                   $sformatf("op %0d record %0d expected data or care", o.kind, k))
        end
        if (stopped) `FAIL_IF(got[k].cycle > stop_cycle, "compare record after the stop")
      end
    end else begin
      `FAIL_IF(got.size() != 0, $sformatf("op %0d gave compare records", o.kind))
    end
    if (!taken) begin
      `FAIL_IF(missing_count != (failed ? 1 : 0),
               $sformatf("op %0d: %0d missing pulses, expected %0d", o.kind, missing_count, failed))
    end

    // Completion time: after every read is in or past its deadline and every
    // write phase is out, and promptly
    begin
      int settle;
      settle = start_cycle + 2;
      if (stopped && stop_cycle > settle) settle = stop_cycle;
      for (int i = deliv_base; i < u_phy.delivered.size(); i++) begin
        if (u_phy.delivered[i].pos / 4 > settle) settle = u_phy.delivered[i].pos / 4;
      end
      if (failed && !taken && last_deadline > settle) settle = last_deadline;
      for (int i = cmd_base; i < u_phy.commands.size(); i++) begin
        automatic cmd_t c = u_phy.commands[i];
        if (c.cycle > settle) settle = c.cycle;
        if (c.cmd == CMD_MPC && c.mr_data == cfg.trn.mpc[MPC_WFF]) begin
          int last_write;
          last_write = c.cycle + PHY_CMD_LEAD + (c.phase + int'(cur_tab.wl) + 7) / 4;
          if (last_write > settle && !taken) settle = last_write;
        end
      end
      for (int i = access_base; i < u_phy.accesses.size(); i++) begin
        if (u_phy.accesses[i].cycle > settle) settle = u_phy.accesses[i].cycle;
      end

      // Reads a failure left unissued are recorded one a cycle
      foreach (got[k]) if (got[k].cycle > settle) settle = got[k].cycle;
      `FAIL_IF(done_cycle <= settle && !taken, $sformatf(
               "op %0d done at cycle %0d, not after %0d", o.kind, done_cycle, settle))
      if (taken) begin
        `FAIL_IF(done_cycle > take_cycle + TAKE_SLACK,
                 $sformatf("op %0d done %0d cycles after the take-back", o.kind,
                           done_cycle - take_cycle))
      end else begin
        `FAIL_IF(done_cycle > settle + DONE_SLACK, $sformatf(
                 "op %0d done %0d cycles after it settled", o.kind, done_cycle - settle))
      end
    end

    // Lane flags and data
    if (stopped || taken) begin
      `FAIL_IF(pass != '0, "stopped operation passed lanes")
    end else begin
      logic [NUM_LANES-1:0] want_pass;
      want_pass = o.lane_mask;
      if ((o.kind == OP_CBT || o.kind == OP_RDC || o.kind == OP_FIFO) && failed) want_pass = '0;
      if (o.kind == OP_OSC) begin
        if (failed || outcome.size() < 2 || !outcome[0].timely || !outcome[1].timely) begin
          want_pass = '0;
        end else begin
          for (int l = 0; l < NUM_LANES; l++) begin
            logic [RET_W-1:0] count;
            count = {outcome[1].data[0][l*8+:8], outcome[0].data[0][l*8+:8]};
            `FAIL_IF(data[l] != count || count != u_phy.osc_count[l], $sformatf(
                     "oscillator count of lane %0d: %h, expected %h", l, data[l], u_phy.osc_count[l]
                     ))
          end
        end
      end
      if (o.kind == OP_CODE_RD) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (o.lane_mask[l]) begin
            `FAIL_IF(data[l] != RET_W'(read_code[l]),
                     $sformatf("code read back on lane %0d: %h, PHY %h", l, data[l], read_code[l]))
          end
        end
      end
      `FAIL_IF(pass != want_pass, $sformatf(
               "op %0d/%0d lane pass %b, expected %b stop %0d take %0d done %0d start %0d",
               o.kind,
               o.mrw,
               pass,
               want_pass,
               stop_cycle,
               take_cycle,
               done_cycle,
               start_cycle
               ))
    end
  endtask

  // Release the window: wait for idle, then the controller's reload. The
  // exit MRW may reach the pins in the first idle cycle.
  task automatic end_window(input int hold, input bit new_config);
    int waited;
    waited = 0;
    if (op.cbt && grant) op.stop = 1'b1;
    while (!op.idle && grant) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_LIMIT) begin
        fail("engine not idle for release");
        break;
      end
    end
    if (grant) begin
      @(negedge clk);
      `FAIL_IF(op.cbt || u_phy.training, "released in command-bus training")
    end
    op.stop = 1'b0;
    grant   = 1'b0;
    if (new_config) begin
      pick_config();
      pick_eyes();
    end
    repeat (hold) @(negedge clk);
    grant = 1'b1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic op_t make_op(input lx_trn_op_e kind, input int point);
    op_t o;
    o.kind      = kind;
    o.mrw       = MRW_LIST;
    o.point     = point;
    o.code_set  = ($urandom_range(3) != 0);
    o.code_kind = $urandom_range(3);
    o.repeats   = ($urandom_range(5) == 0) ? $urandom_range(15) : $urandom_range(6, 1);
    o.lane_mask = ($urandom_range(3) == 0) ? NUM_LANES'($urandom_range(3)) : '1;
    for (int l = 0; l < NUM_LANES; l++) begin
      int centre;
      centre    = u_phy.eye_centre[l*4+o.code_kind];
      o.code[l] = CODE_W'($urandom_range(centre + 14, centre - 14));
    end
    case (kind)
      OP_CBT:  o.code_kind = DLY_CA;
      OP_RDC:  o.code_kind = ($urandom_range(1) == 0) ? DLY_RGATE : DLY_RDQ;
      OP_FIFO: o.code_kind = DLY_WDQ;
      OP_OSC:  o.code_set = 1'b0;
      OP_MRW:  o.code_set = 1'b0;
      default: ;
    endcase
    if (kind == OP_CBT || kind == OP_RDC || kind == OP_FIFO) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        int centre;
        centre    = u_phy.eye_centre[l*4+o.code_kind];
        o.code[l] = CODE_W'($urandom_range(centre + 14, centre - 14));
      end
    end
    return o;
  endfunction

  task automatic add_faults(input int count);
    for (int i = 0; i < count; i++) begin
      fault_t fault;
      case ($urandom_range(
          9
      ))
        0:       fault = '{FAULT_MISSING, 0, 0};
        1:       fault = '{FAULT_LATE, 0, $urandom_range(32, 1)};
        2:       fault = '{FAULT_DROP, $urandom_range(7), 0};
        3:       fault = '{FAULT_GAP, $urandom_range(7, 1), $urandom_range(8, 1)};
        default: fault = '{FAULT_NONE, 0, 0};
      endcase
      u_phy.faults.push_back(fault);
    end
  endtask

  // The request is held into reset, so that it never falls before done while
  // the unit is out of reset
  task automatic reset_unit(input int cycles);
    rst_n   = 1'b0;
    flow_on = 1'b0;
    repeat (2) @(negedge clk);
    grant   = 1'b0;
    op.req  = 1'b0;
    op.stop = 1'b0;
    flow_on = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);
    u_phy.faults.delete();
  endtask

  // A window of random operations, kept legal for the state of training
  task automatic random_window(input int point);
    int count;
    count = $urandom_range(10, 1);
    for (int i = 0; i < count; i++) begin
      op_t o;
      int  stop_after;
      int  take_after;
      int  pick;
      pick = $urandom_range(99);
      if (op.cbt) begin
        if (pick < 70) o = make_op(OP_CBT, point);
        else if (pick < 80) o = make_op(OP_CODE_RD, point);
        else begin
          o     = make_op(OP_MRW, point);
          o.mrw = MRW_EXIT;
        end
      end else begin
        if (pick < 8) o = make_op(OP_MRW, point);
        else if (pick < 20) begin
          o     = make_op(OP_MRW, point);
          o.mrw = MRW_ENTER;
        end else if (pick < 45) o = make_op(OP_RDC, point);
        else if (pick < 65) o = make_op(OP_FIFO, point);
        else if (pick < 75) o = make_op(OP_OSC, point);
        else if (pick < 87) o = make_op(OP_CODE_WR, point);
        else o = make_op(OP_CODE_RD, point);
      end
      if ($urandom_range(3) == 0) add_faults($urandom_range(4, 1));
      stop_after = ($urandom_range(9) == 0) ? $urandom_range(60, 1) : -1;
      take_after = ($urandom_range(24) == 0) ? $urandom_range(60, 1) : -1;
      run_op(o, stop_after, take_after);
      u_phy.faults.delete();
      if (take_after >= 0 && !grant) begin
        op.stop = 1'b0;
        repeat ($urandom_range(20, 6)) @(negedge clk);
        grant = 1'b1;
        @(negedge clk);
        return;
      end
      if (op.stop) return;
      // Sometimes a gap between operations, sometimes none
      if ($urandom_range(2) == 0) repeat ($urandom_range(6, 1)) @(negedge clk);
    end
    // A revoke in training with no operation takes the stop path alone
    if (op.cbt && $urandom_range(1) == 0) begin
      int waited;
      op.stop = 1'b1;
      waited  = 0;
      while (op.cbt && waited < IDLE_LIMIT) begin
        @(negedge clk);
        waited++;
      end
      @(negedge clk);
      `FAIL_IF(op.cbt || u_phy.training, "revoke in training with no operation left training")
      count_exit_on_stop++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic directed_run(input int point);
    op_t o;

    // Run start, CA sweep in training and its exit
    o = make_op(OP_MRW, point);
    run_op(o, -1, -1);
    o     = make_op(OP_MRW, point);
    o.mrw = MRW_ENTER;
    run_op(o, -1, -1);
    `FAIL_IF(!op.cbt || !u_phy.training, "training not entered")
    for (int c = 0; c < 4; c++) begin
      o           = make_op(OP_CBT, point);
      o.repeats   = 4;
      o.lane_mask = '1;
      run_op(o, -1, -1);
    end
    o     = make_op(OP_MRW, point);
    o.mrw = MRW_EXIT;
    run_op(o, -1, -1);
    `FAIL_IF(op.cbt || u_phy.training, "training not left")

    // Gate sweep with a lost burst, a late one and a short one
    o         = make_op(OP_RDC, point);
    o.repeats = 4;
    u_phy.faults.push_back('{FAULT_NONE, 0, 0});
    u_phy.faults.push_back('{FAULT_MISSING, 0, 0});
    run_op(o, -1, -1);
    u_phy.faults.delete();
    o         = make_op(OP_RDC, point);
    o.repeats = 4;
    for (int i = 0; i < 4; i++) u_phy.faults.push_back('{FAULT_LATE, 0, 5});
    run_op(o, -1, -1);
    u_phy.faults.delete();
    o         = make_op(OP_RDC, point);
    o.repeats = 6;
    u_phy.faults.push_back('{FAULT_DROP, 3, 0});
    run_op(o, -1, -1);
    u_phy.faults.delete();

    // Last phase on the last phase of the deadline cycle, then one later
    for (int shift = 0; shift < 2; shift++) begin
      o           = make_op(OP_RDC, point);
      o.repeats   = 3;
      o.code_set  = 1'b1;
      o.code_kind = DLY_RGATE;
      o.lane_mask = '1;
      for (int l = 0; l < NUM_LANES; l++) o.code[l] = CODE_W'(u_phy.eye_centre[l*4+DLY_RGATE]);
      u_phy.faults.push_back('{FAULT_EDGE, 0, shift});
      run_op(o, -1, -1);
      u_phy.faults.delete();
      `FAIL_IF((missing_count != 0) != (shift != 0), $sformatf(
               "burst %0d phase past its deadline gave %0d missing", shift, missing_count))
      if (shift == 0) count_edge_whole++;
    end

    // Write FIFO, oscillator and code accesses
    o         = make_op(OP_FIFO, point);
    o.repeats = 3;
    run_op(o, -1, -1);
    o = make_op(OP_OSC, point);
    run_op(o, -1, -1);
    o = make_op(OP_CODE_WR, point);
    run_op(o, -1, -1);
    o = make_op(OP_CODE_RD, point);
    run_op(o, -1, -1);
    end_window(8, 1'b0);
  endtask

  // A stop part way through each kind of operation
  task automatic directed_stops(input int point);
    lx_trn_op_e kinds[6] = '{OP_CBT, OP_RDC, OP_FIFO, OP_OSC, OP_CODE_WR, OP_MRW};
    foreach (kinds[i]) begin
      for (int at = 1; at < 24; at += 5) begin
        op_t o;
        if (kinds[i] == OP_CBT) begin
          o     = make_op(OP_MRW, point);
          o.mrw = MRW_ENTER;
          run_op(o, -1, -1);
        end
        o         = make_op(kinds[i], point);
        o.repeats = 6;
        if (kinds[i] == OP_MRW) o.mrw = MRW_LIST;
        run_op(o, at, -1);
        end_window($urandom_range(12, 4), 1'b0);
      end
    end
  endtask

  // A take-back part way through each kind of operation
  task automatic directed_takes(input int point);
    lx_trn_op_e kinds[5] = '{OP_CBT, OP_RDC, OP_FIFO, OP_OSC, OP_CODE_WR};
    foreach (kinds[i]) begin
      for (int at = 2; at < 30; at += 7) begin
        op_t o;
        if (kinds[i] == OP_CBT) begin
          o     = make_op(OP_MRW, point);
          o.mrw = MRW_ENTER;
          run_op(o, -1, -1);
        end
        o         = make_op(kinds[i], point);
        o.repeats = 8;
        run_op(o, -1, at);
        `FAIL_IF(op.cbt, "training flag held after a take-back")
        repeat (10) @(negedge clk);
        grant = 1'b1;
        @(negedge clk);
      end
    end
  endtask

  initial begin
    int seed;
    int windows;

    // The seed and length are fixed, and can be changed for a longer search
    seed    = SEED;
    windows = NUM_WINDOWS;
    void'($value$plusargs("trn_seed=%d", seed));
    void'($value$plusargs("trn_windows=%d", windows));
    void'($urandom(seed));
    errors             = 0;
    passed             = 0;
    cycle              = 0;
    count_back_to_back = 0;
    count_stops        = 0;
    count_takes        = 0;
    count_failed       = 0;
    count_late         = 0;
    count_exit_on_stop = 0;
    count_edge_whole   = 0;
    flow_on            = 1'b0;
    held_ca            = '0;
    foreach (last_seen[k]) last_seen[k] = 1'b0;
    foreach (count_ops[k]) count_ops[k] = 0;
    rst_n   = 1'b0;
    grant   = 1'b0;
    op.req  = 1'b0;
    op.stop = 1'b0;
    op.kind = OP_MRW;
    op.mrw  = MRW_LIST;
    pick_tables();
    pick_config();
    pick_eyes();
    cur_tab = tables[0];
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // First cycle after reset: no slot, no request
    `FAIL_IF(phy.cmd != '0 || phy.dly_req || op.done, "engine outputs active after reset")
    grant = 1'b1;
    @(negedge clk);

    for (int point = 0; point < NUM_POINTS; point++) begin
      end_window(120, 1'b0);
      directed_run(point);
    end
    directed_stops(0);
    directed_stops(2);
    directed_takes(1);

    for (int window = 0; window < windows; window++) begin
      int point;
      point = $urandom_range(NUM_POINTS - 1);
      end_window((point == cur_tab_index()) ? $urandom_range(20, 3) : 120, window % 40 == 20);
      cur_tab = tables[point];
      // Reset in mid-operation now and then
      if (window % 50 == 25) begin
        fork
          random_window(point);
          repeat ($urandom_range(40, 5)) @(negedge clk);
        join_any
        disable fork;
        reset_unit(3);
        grant = 1'b1;
        @(negedge clk);
        continue;
      end
      random_window(point);
    end
    end_window(10, 1'b0);

    $display(
        "operations: %0d MRW, %0d CBT, %0d RDC, %0d FIFO, %0d OSC, %0d code writes, %0d code reads",
        count_ops[OP_MRW], count_ops[OP_CBT], count_ops[OP_RDC], count_ops[OP_FIFO],
        count_ops[OP_OSC], count_ops[OP_CODE_WR], count_ops[OP_CODE_RD]);
    $display("stops %0d, take-backs %0d, failed codes %0d, late records %0d", count_stops,
             count_takes, count_failed, count_late);
    $display("exits on a stop %0d, repeats at the exact gap %0d, bursts whole at the deadline %0d",
             count_exit_on_stop, count_back_to_back, count_edge_whole);
    `FAIL_IF(u_phy.errors != 0, $sformatf("%0d PHY model errors", u_phy.errors))
    `FAIL_IF(
        count_back_to_back == 0 || count_failed == 0 || count_exit_on_stop == 0
             || count_takes == 0 || count_late == 0 || count_edge_whole == 0,
        "a case was never reached")
    passed += u_phy.checks;
    finish_test();
  end

  function automatic int cur_tab_index();
    for (int n = 0; n < NUM_POINTS; n++) if (tables[n] == cur_tab) return n;
    return -1;
  endfunction

endmodule
