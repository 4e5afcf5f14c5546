// =============================================================================
// tb_fsc.sv : unit testbench of the frequency change sequencer
// =============================================================================

module tb_fsc;
  import lx_pkg::*;

  localparam int SEED = 11;
  localparam int NUM_RANDOM = 40;
  localparam int WAIT_LIMIT = 20000;
  localparam int TO_DRAIN = 200;
  localparam int TO_HS = 60;
  localparam int TO_PEER = 300;
  localparam int INIT_T1 = 12;
  localparam int INIT_T3 = 8;
  localparam int INIT_T5 = 5;
  localparam logic [7:0] SP_ADDR = 8'd13;
  localparam int SP_WR_BIT = 6;
  localparam int SP_OP_BIT = 7;
  localparam int OVERHEAD_LIMIT = 64;

  typedef enum int {
    ANSWER_ACK,
    ANSWER_NACK,
    ANSWER_NONE,
    ANSWER_LATE
  } answer_e;

  typedef enum int {
    END_DONE,
    END_PARKED_ABORT,
    END_DRAIN_ABORT,
    END_CATCHUP_ABORT,
    END_STAGED_ABORT,
    END_FATAL
  } end_e;

  typedef struct {
    logic [7:0] desc;
    bit         op;
    int         point;
  } model_t;

  logic clk;
  logic rst_n;
  logic rst_l_n;
  logic rst_f_n;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Each instance can also be reset on its own
  logic reset_l_only;
  logic reset_f_only;

  assign rst_l_n = rst_n && !reset_l_only;
  assign rst_f_n = rst_n && !reset_f_only;

  // ---------------------------------------------------------------------------
  // Leader and follower with their surroundings
  // ---------------------------------------------------------------------------
  logic    [1:0] role_lead;
  logic          dvfs_req_l;
  logic    [1:0] dvfs_point_l;
  logic          dvfs_ack_l;
  logic    [5:0] dvfs_status_l;
  logic          dvfs_req_f;
  logic    [1:0] dvfs_point_f;
  logic          dvfs_ack_f;
  logic    [5:0] dvfs_status_f;
  logic          pmic_req;
  logic    [7:0] pmic_vsel;
  logic          pmic_ack;
  logic          pmic_nack;
  logic          clkc_req;
  logic    [7:0] clkc_sel;
  logic          clkc_ack;
  logic          clkc_nack;
  logic          pmic_req_f;
  logic    [7:0] pmic_vsel_f;
  logic          clkc_req_f;
  logic    [7:0] clkc_sel_f;
  logic          l_req;
  logic    [1:0] l_point;
  logic          l_tag;
  logic    [1:0] l_cmd;
  logic          l_park;
  logic          l_done;
  logic          f_req;
  logic    [1:0] f_point;
  logic          f_tag;
  logic    [1:0] f_cmd;
  logic          f_park;
  logic          f_done;
  logic          reset_n_l;
  logic          reset_n_f;
  lx_evt_t       evt_l;
  lx_evt_t       evt_f;

  lx_cfg_if cfg_l ();
  lx_seq_if seq_l ();
  lx_cfg_if cfg_f ();
  lx_seq_if seq_f ();

  // Either side of the peer port can be played by the testbench instead
  bit         scripted = 1'b0;
  logic       script_park;
  logic       script_done;
  logic       script_tag_f;
  logic       script_req;
  logic [1:0] script_point;
  logic       script_tag_l;
  logic [1:0] script_cmd;
  logic       to_l_park;
  logic       to_l_done;
  logic       to_l_tag;
  logic       to_f_req;
  logic [1:0] to_f_point;
  logic       to_f_tag;
  logic [1:0] to_f_cmd;

  assign to_l_park  = scripted ? script_park : f_park;
  assign to_l_done  = scripted ? script_done : f_done;
  assign to_l_tag   = scripted ? script_tag_f : f_tag;
  assign to_f_req   = scripted ? script_req : l_req;
  assign to_f_point = scripted ? script_point : l_point;
  assign to_f_tag   = scripted ? script_tag_l : l_tag;
  assign to_f_cmd   = scripted ? script_cmd : l_cmd;

  lx_fsc u_lead (
      .clk           (clk),
      .rst_in_n      (rst_l_n),
      .cfg           (cfg_l),
      .seq           (seq_l),
      .role_i        (role_lead),
      .dvfs_req_i    (dvfs_req_l),
      .dvfs_point_i  (dvfs_point_l),
      .dvfs_ack_o    (dvfs_ack_l),
      .dvfs_status_o (dvfs_status_l),
      .pmic_req_o    (pmic_req),
      .pmic_vsel_o   (pmic_vsel),
      .pmic_ack_i    (pmic_ack),
      .pmic_nack_i   (pmic_nack),
      .clkc_req_o    (clkc_req),
      .clkc_sel_o    (clkc_sel),
      .clkc_ack_i    (clkc_ack),
      .clkc_nack_i   (clkc_nack),
      .peer_req_o    (l_req),
      .peer_point_o  (l_point),
      .peer_tag_o    (l_tag),
      .peer_cmd_o    (l_cmd),
      .peer_park_o   (l_park),
      .peer_done_o   (l_done),
      .peer_req_i    (f_req),
      .peer_point_i  (f_point),
      .peer_tag_i    (to_l_tag),
      .peer_cmd_i    (f_cmd),
      .peer_park_i   (to_l_park),
      .peer_done_i   (to_l_done),
      .dram_reset_n_o(reset_n_l),
      .evt_o         (evt_l)
  );

  lx_fsc u_follow (
      .clk           (clk),
      .rst_in_n      (rst_f_n),
      .cfg           (cfg_f),
      .seq           (seq_f),
      .role_i        (ROLE_FOLLOWER),
      .dvfs_req_i    (dvfs_req_f),
      .dvfs_point_i  (dvfs_point_f),
      .dvfs_ack_o    (dvfs_ack_f),
      .dvfs_status_o (dvfs_status_f),
      .pmic_req_o    (pmic_req_f),
      .pmic_vsel_o   (pmic_vsel_f),
      .pmic_ack_i    (1'b0),
      .pmic_nack_i   (1'b0),
      .clkc_req_o    (clkc_req_f),
      .clkc_sel_o    (clkc_sel_f),
      .clkc_ack_i    (1'b0),
      .clkc_nack_i   (1'b0),
      .peer_req_o    (f_req),
      .peer_point_o  (f_point),
      .peer_tag_o    (f_tag),
      .peer_cmd_o    (f_cmd),
      .peer_park_o   (f_park),
      .peer_done_o   (f_done),
      .peer_req_i    (to_f_req),
      .peer_point_i  (to_f_point),
      .peer_tag_i    (to_f_tag),
      .peer_cmd_i    (to_f_cmd),
      .peer_park_i   (l_park),
      .peer_done_i   (l_done),
      .dram_reset_n_o(reset_n_f),
      .evt_o         (evt_f)
  );

  fsc_env u_env_l (
      .clk         (clk),
      .rst_n       (rst_l_n),
      .dram_reset_n(reset_n_l),
      .cfg         (cfg_l),
      .seq         (seq_l)
  );

  fsc_env u_env_f (
      .clk         (clk),
      .rst_n       (rst_f_n),
      .dram_reset_n(reset_n_f),
      .cfg         (cfg_f),
      .seq         (seq_f)
  );

  fsc_device u_pmic (
      .clk (clk),
      .req (pmic_req),
      .code(pmic_vsel),
      .ack (pmic_ack),
      .nack(pmic_nack)
  );

  fsc_device u_clkc (
      .clk (clk),
      .req (clkc_req),
      .code(clkc_sel),
      .ack (clkc_ack),
      .nack(clkc_nack)
  );

  // ---------------------------------------------------------------------------
  // Sticky events and order stamps
  // ---------------------------------------------------------------------------
  lx_evt_t events_l;
  lx_evt_t events_f;
  longint  cycle;
  longint  park_cycle;
  longint  go_cycle;
  longint  first_hs_cycle;
  longint  follow_load_cycle;
  longint  follow_done_cycle;
  longint  ack_cycle;

  always @(posedge clk) begin
    cycle    <= cycle + 1;
    events_l <= events_l | evt_l;
    events_f <= events_f | evt_f;
    if (f_park && park_cycle < 0) park_cycle <= cycle;
    if (l_cmd == PEER_GO && go_cycle < 0) go_cycle <= cycle;
    if ((pmic_req || clkc_req) && first_hs_cycle < 0) first_hs_cycle <= cycle;
    if (seq_f.load_req && follow_load_cycle < 0) follow_load_cycle <= cycle;
    if (f_done && follow_done_cycle < 0) follow_done_cycle <= cycle;
    if (dvfs_ack_l && ack_cycle < 0) ack_cycle <= cycle;
    if (rst_f_n && (pmic_req_f !== 1'b0 || clkc_req_f !== 1'b0))
      fail("follower drives a device request");
  end

  // Cycles of the commands and handshakes that the clock waits count from.
  // A sequence command reaches the PHY two cycles after its acknowledge.
  localparam int CMD_TO_PHY = 2;

  longint       lead_pde            [$];
  longint       lead_pdx            [$];
  longint       follow_pde          [$];
  longint       follow_pdx          [$];
  longint       follow_parks        [$];
  longint       clock_reqs          [$];
  longint       clock_acks          [$];
  longint       peer_cmds           [$];
  longint       follow_falls        [$];
  longint       follow_starts       [$];
  longint       lead_park_cycle;
  longint       done_event_cycle;
  longint       abort_event_cycle;
  longint       timeout_event_cycle;
  int           done_events;
  logic         clkc_req_q;
  logic         clkc_ack_q;
  logic         f_park_q;
  logic         to_f_req_q;
  logic         f_busy_q;
  logic   [1:0] l_cmd_q;

  function automatic bit seq_issued(logic req, logic ack, lx_cmd_e cmd, lx_cmd_e which);
    return req && ack && cmd == which;
  endfunction

  always @(posedge clk) begin
    clkc_req_q <= clkc_req;
    clkc_ack_q <= clkc_ack;
    f_park_q   <= f_park;
    to_f_req_q <= to_f_req;
    f_busy_q   <= seq_f.chg_busy;
    if (seq_f.chg_busy && !f_busy_q) follow_starts.push_back(cycle);
    l_cmd_q <= l_cmd;
    if (seq_issued(seq_l.cmd_req, seq_l.cmd_ack, seq_l.cmd, CMD_PDE)) lead_pde.push_back(cycle);
    if (seq_issued(seq_l.cmd_req, seq_l.cmd_ack, seq_l.cmd, CMD_PDX)) lead_pdx.push_back(cycle);
    if (seq_issued(seq_f.cmd_req, seq_f.cmd_ack, seq_f.cmd, CMD_PDE)) follow_pde.push_back(cycle);
    if (seq_issued(seq_f.cmd_req, seq_f.cmd_ack, seq_f.cmd, CMD_PDX)) follow_pdx.push_back(cycle);
    if (f_park && !f_park_q) follow_parks.push_back(cycle);
    if (clkc_req && !clkc_req_q) clock_reqs.push_back(cycle);
    if (clkc_ack && !clkc_ack_q) clock_acks.push_back(cycle);
    if (l_cmd != l_cmd_q && (l_cmd == PEER_GO || l_cmd == PEER_ABORT)) peer_cmds.push_back(cycle);
    if (!to_f_req && to_f_req_q) follow_falls.push_back(cycle);
    if (l_req && to_l_park && to_l_tag == l_tag && lead_park_cycle < 0) lead_park_cycle <= cycle;
    if (evt_l.chg_done) begin
      done_events++;
      done_event_cycle <= cycle;
    end
    if (evt_l.chg_abort && abort_event_cycle < 0) abort_event_cycle <= cycle;
    if (evt_l.peer_timeout && timeout_event_cycle < 0) timeout_event_cycle <= cycle;
  end

  task automatic clear_stamps();
    park_cycle          = -1;
    go_cycle            = -1;
    first_hs_cycle      = -1;
    follow_load_cycle   = -1;
    follow_done_cycle   = -1;
    ack_cycle           = -1;
    lead_park_cycle     = -1;
    done_event_cycle    = -1;
    abort_event_cycle   = -1;
    timeout_event_cycle = -1;
    done_events         = 0;
    events_l            = '0;
    events_f            = '0;
    lead_pde.delete();
    lead_pdx.delete();
    follow_pde.delete();
    follow_pdx.delete();
    follow_parks.delete();
    clock_reqs.delete();
    clock_acks.delete();
    peer_cmds.delete();
    follow_falls.delete();
    follow_starts.delete();
    u_env_l.log.delete();
    u_env_f.log.delete();
    u_pmic.log.delete();
    u_clkc.log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  task automatic report();
    $display("fsc: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

  task automatic fail(input string message);
    failed++;
    $display("ERROR %0t: %s", $time, message);
    if (failed > 30) begin
      $display("too many errors");
      report();
    end
  endtask

  task automatic check(input bit condition, input string message);
    if (condition) passed++;
    else fail(message);
  endtask

  task automatic compare(input string what, input string seen[$], input string expected[$]);
    bit same;
    same = seen.size() == expected.size();
    for (int i = 0; same && i < seen.size(); i++) same = seen[i] == expected[i];
    if (same) begin
      passed++;
    end else begin
      fail($sformatf("%s sequence differs", what));
      $display("  expected: %p", expected);
      $display("  seen:     %p", seen);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the command sequence
  // ---------------------------------------------------------------------------
  model_t model_l;
  model_t model_f;

  function automatic logic [7:0] with_selects(logic [7:0] value, bit wr, bit op);
    value[SP_WR_BIT] = wr;
    value[SP_OP_BIT] = op;
    return value;
  endfunction

  // A descriptor write that changes the operating select is marked, because
  // the bank unit holds every command for tFC after it
  function automatic string mrw_text(logic [7:0] addr, logic [7:0] data, bit switch_op = 1'b0);
    return $sformatf("MRW %02h %02h%s", addr, data, switch_op ? " tFC" : "");
  endfunction

  // An MRW from a list or firmware, with the descriptor rule
  function automatic void push_mrw(ref string q[$], ref model_t m, input logic [7:0] addr,
                                   input logic [7:0] data, input bit wr, input bit op);
    if (addr == SP_ADDR) begin
      m.desc = data;
      q.push_back(mrw_text(addr, with_selects(data, wr, op), op != m.op));
    end else begin
      q.push_back(mrw_text(addr, data));
    end
  endfunction

  function automatic void push_desc(ref string q[$], ref model_t m, input bit wr, input bit op);
    q.push_back(mrw_text(SP_ADDR, with_selects(m.desc, wr, op), op != m.op));
  endfunction

  function automatic void push_list(ref string q[$], ref model_t m, input lx_point_t t,
                                    input bit switch_list, input bit wr, input bit op);
    int count;
    count = switch_list ? int'(t.sw_count) : int'(t.pre_count);
    if (!switch_list && count > PRE_MR_MAX) count = PRE_MR_MAX;
    if (switch_list && count > SW_MR_MAX) count = SW_MR_MAX;
    for (int i = 0; i < count; i++) begin
      lx_mr_pair_t pair;
      pair = switch_list ? t.sw_mr[i] : t.pre_mr[i];
      push_mrw(q, m, pair.addr, pair.data, wr, op);
    end
  endfunction

  function automatic void expect_init(ref string q[$], ref model_t m, input lx_point_t t,
                                      input int boot);
    m.desc = '0;
    m.op   = 1'b0;
    q.push_back($sformatf("LOAD %0d", boot));
    q.push_back("CMD_PDX");
    push_desc(q, m, 1'b0, 1'b0);
    push_list(q, m, t, 1'b0, 1'b0, 1'b0);
    push_list(q, m, t, 1'b1, 1'b0, 1'b0);
    push_desc(q, m, 1'b0, 1'b0);
    m.point = boot;
  endfunction

  function automatic void expect_change(ref string q[$], ref model_t m, input lx_point_t t,
                                        input int target, input end_e how);
    if (how == END_DRAIN_ABORT) return;
    q.push_back("CMD_PREA");
    if (how == END_CATCHUP_ABORT) return;
    push_desc(q, m, !m.op, m.op);
    push_list(q, m, t, 1'b0, !m.op, m.op);
    if (how == END_STAGED_ABORT) begin
      push_desc(q, m, m.op, m.op);
      return;
    end
    q.push_back("CMD_SRE");
    q.push_back("CMD_PDE");
    case (how)
      END_DONE: begin
        q.push_back($sformatf("LOAD %0d", target));
        q.push_back("CMD_PDX");
        q.push_back("CMD_SRX");
        push_list(q, m, t, 1'b1, !m.op, m.op);
        push_desc(q, m, !m.op, !m.op);
        m.op    = !m.op;
        m.point = target;
      end
      END_PARKED_ABORT: begin
        q.push_back("CMD_PDX");
        q.push_back("CMD_SRX");
        push_desc(q, m, m.op, m.op);
      end
      default: ;
    endcase
  endfunction

  // Device requests of the leader in order, with the answers given to each
  // forward step (0, 1) and undo request (2, 3)
  function automatic void plan_handshakes(
      ref string pmic[$], ref string clkc[$], ref bit dev_pmic[$], ref answer_e dev_answer[$],
      input int from, input int target, input answer_e answers[4]);
    lx_point_t old_t;
    lx_point_t new_t;
    bit        speed_up;
    bit        completed[2];
    bit        is_pmic  [2];
    int        failed;
    int        undo;
    old_t    = u_env_l.tables[from];
    new_t    = u_env_l.tables[target];
    speed_up = new_t.tck_ps < old_t.tck_ps;
    if (from == target) return;
    is_pmic[0]   = speed_up;
    is_pmic[1]   = !speed_up;
    completed[0] = 1'b0;
    completed[1] = 1'b0;
    failed       = -1;
    for (int step = 0; step < 2 && failed < 0; step++) begin
      if (is_pmic[step]) pmic.push_back($sformatf("PMIC %02h", new_t.pmic_code));
      else clkc.push_back($sformatf("CLK %02h", new_t.clk_sel));
      dev_pmic.push_back(is_pmic[step]);
      dev_answer.push_back(answers[step]);
      completed[step] = (answers[step] == ANSWER_ACK) || (answers[step] == ANSWER_LATE);
      if (answers[step] != ANSWER_ACK) failed = step;
    end
    undo = 2;
    for (int step = 1; step >= 0 && failed >= 0; step--) begin
      if (step <= failed && completed[step]) begin
        if (is_pmic[step]) pmic.push_back($sformatf("PMIC %02h", old_t.pmic_code));
        else clkc.push_back($sformatf("CLK %02h", old_t.clk_sel));
        dev_pmic.push_back(is_pmic[step]);
        dev_answer.push_back(answers[undo]);
        if (answers[undo] != ANSWER_ACK) break;
        undo++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock waits
  // ---------------------------------------------------------------------------
  // The bank unit may place a PDE in any slot of its cycle, so slot 3 is taken
  function automatic longint after_slot3(logic [TIM_W-1:0] ck);
    return (longint'(ck) + 6) / 4;
  endfunction

  function automatic longint whole_cycles(logic [TIM_W-1:0] ck);
    return (longint'(ck) + 3) / 4;
  endfunction

  // The first clock request is that of the change and the second its undo.
  // T_CKELCK is of the clock before a request, T_CKCKEH of the clock after
  // an acknowledge.
  task automatic check_clock_waits(input string what, input int from, input int target,
                                   input bit leader);
    lx_point_t old_t;
    lx_point_t new_t;
    old_t = u_env_l.tables[from];
    new_t = u_env_l.tables[target];

    foreach (clock_reqs[i]) begin
      logic   [TIM_W-1:0] ckelck;
      longint             earliest;
      ckelck = (i == 0) ? old_t.t_ckelck : new_t.t_ckelck;
      check(lead_pde.size() != 0 && (!leader || lead_park_cycle >= 0), {
            what, ": clock request before both PDEs"});
      if (lead_pde.size() != 0) begin
        earliest = lead_pde[0] + CMD_TO_PHY + after_slot3(ckelck);
        if (leader && lead_park_cycle - 1 + after_slot3(ckelck) > earliest) begin
          earliest = lead_park_cycle - 1 + after_slot3(ckelck);
        end
        check(
            clock_reqs[i] >= earliest, $sformatf(
            "%s: clock request %0d in cycle %0d, allowed from %0d", what, i, clock_reqs[i], earliest
            ));
      end
    end

    foreach (clock_acks[j]) begin
      logic   [TIM_W-1:0] ckckeh;
      longint             settle_end;
      ckckeh     = (j == 0) ? new_t.t_ckckeh : old_t.t_ckckeh;
      settle_end = clock_acks[j] + whole_cycles(ckckeh);
      foreach (clock_reqs[i]) begin
        if (clock_reqs[i] > clock_acks[j]) begin
          check(clock_reqs[i] >= settle_end, $sformatf(
                "%s: clock request in cycle %0d, T_CKCKEH runs to %0d",
                what,
                clock_reqs[i],
                settle_end
                ));
        end
      end
      foreach (peer_cmds[i]) begin
        if (peer_cmds[i] > clock_acks[j]) begin
          check(peer_cmds[i] >= settle_end, $sformatf(
                "%s: go or abort in cycle %0d, T_CKCKEH runs to %0d", what, peer_cmds[i], settle_end
                ));
        end
      end
      foreach (lead_pdx[i]) begin
        if (lead_pdx[i] + CMD_TO_PHY > clock_acks[j]) begin
          check(lead_pdx[i] + CMD_TO_PHY >= settle_end, $sformatf(
                "%s: PDX in cycle %0d, T_CKCKEH runs to %0d",
                what,
                lead_pdx[i] + CMD_TO_PHY,
                settle_end
                ));
        end
      end
    end

    foreach (follow_parks[i]) begin
      check(follow_pde.size() != 0 && follow_parks[i] > follow_pde[0] + CMD_TO_PHY, {
            what, ": park before the cycle after the follower's PDE"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic program_device(input bit pmic, input answer_e answer, input int step_delay);
    if (pmic) begin
      u_pmic.answers.push_back(
          answer == ANSWER_NACK ? u_pmic.ANSWER_NACK :
                               answer == ANSWER_NONE ? u_pmic.ANSWER_NONE : u_pmic.ANSWER_ACK);
      u_pmic.delays.push_back(step_delay);
    end else begin
      u_clkc.answers.push_back(
          answer == ANSWER_NACK ? u_clkc.ANSWER_NACK :
                               answer == ANSWER_NONE ? u_clkc.ANSWER_NONE : u_clkc.ANSWER_ACK);
      u_clkc.delays.push_back(step_delay);
    end
  endtask

  // A clock_delay of zero or more replaces the clock controller's random delay
  int clock_delay = -1;

  function automatic int answer_delay(answer_e answer, bit pmic = 1'b1);
    // A late ack is committed in the last cycle the request is seen
    if (answer == ANSWER_LATE) return TO_HS;
    if (!pmic && clock_delay >= 0) return clock_delay;
    return $urandom_range(2, 12);
  endfunction

  task automatic request(input int target, output logic [5:0] status);
    int waited;
    @(posedge clk);
    dvfs_point_l <= 2'(target);
    dvfs_req_l   <= 1'b1;
    waited = 0;
    while (!dvfs_ack_l && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!dvfs_ack_l) fail($sformatf("no acknowledge for a change to %0d", target));
    status = dvfs_status_l;
    dvfs_req_l <= 1'b0;
    waited = 0;
    while (dvfs_ack_l && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    check(!dvfs_ack_l, "acknowledge not released");
  endtask

  task automatic follower_request(input int target, output logic [5:0] status);
    @(posedge clk);
    dvfs_point_f <= 2'(target);
    dvfs_req_f   <= 1'b1;
    repeat (20) @(posedge clk);
    status = dvfs_status_f;
    check(dvfs_ack_f, "follower request not answered");
    dvfs_req_f <= 1'b0;
    repeat (6) @(posedge clk);
    check(!dvfs_ack_f, "follower acknowledge not released");
  endtask

  task automatic wait_follower_idle();
    int waited;
    waited = 0;
    while ((seq_f.chg_busy || f_done || f_park) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(!seq_f.chg_busy && !f_done, "follower did not return to idle");
    cycles(4);
  endtask


  task automatic fw_mr_leader(input bit read, input logic [7:0] addr, input logic [7:0] data);
    @(posedge clk);
    seq_l.fw_mr_read <= read;
    seq_l.fw_mr_addr <= addr;
    seq_l.fw_mr_data <= data;
    seq_l.fw_mr_req  <= 1'b1;
    @(posedge clk);
    seq_l.fw_mr_req <= 1'b0;
  endtask

  task automatic wait_mr_idle();
    int waited;
    waited = 0;
    while ((seq_l.fw_mr_busy || seq_l.fw_mr_req) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(!seq_l.fw_mr_busy, "firmware MR command did not finish");
  endtask

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  function automatic lx_point_t random_table(int point);
    lx_point_t t;
    t               = '0;
    t.timing.t_fc   = TIM_W'($urandom_range(4, 60));
    t.timing.t_xp   = TIM_W'(400);
    t.timing.t_refi = 16'(3900 >> point);
    t.tck_ps        = 16'(625 << point);
    t.pmic_code     = 8'(8'h40 + 8'(point * 16) + 8'($urandom_range(0, 7)));
    t.clk_sel       = 8'(8'h10 + 8'(point) + 8'($urandom_range(0, 3) << 4));
    t.pre_count     = PRE_CNT_W'($urandom_range(0, PRE_MR_MAX));
    t.sw_count      = SW_CNT_W'($urandom_range(0, SW_MR_MAX));
    for (int i = 0; i < PRE_MR_MAX; i++) begin
      t.pre_mr[i].addr = ($urandom_range(0, 5) == 0) ? SP_ADDR : 8'($urandom_range(1, 40));
      t.pre_mr[i].data = 8'($urandom);
    end
    for (int i = 0; i < SW_MR_MAX; i++) begin
      t.sw_mr[i].addr = ($urandom_range(0, 3) == 0) ? SP_ADDR : 8'($urandom_range(1, 40));
      t.sw_mr[i].data = 8'($urandom);
    end
    for (int i = 0; i < NUM_DLY; i++) t.dly[i] = 8'($urandom);
    return t;
  endfunction

  task automatic program_envs();
    lx_gcfg_t g;
    g              = '0;
    g.sp_addr      = SP_ADDR;
    g.sp_wr_bit    = 3'(SP_WR_BIT);
    g.sp_op_bit    = 3'(SP_OP_BIT);
    g.init_t1      = 16'(INIT_T1);
    g.init_t3      = 16'(INIT_T3);
    g.init_t5      = 16'(INIT_T5);
    g.to_drain     = 20'(TO_DRAIN);
    g.to_handshake = 20'(TO_HS);
    g.to_peer      = 20'(TO_PEER);
    u_env_l.gcfg   = g;
    u_env_f.gcfg   = g;
    u_pmic.name    = "PMIC";
    u_clkc.name    = "CLK";
    u_env_l.name   = "leader";
    u_env_f.name   = "follower";
    for (int p = 0; p < NUM_POINTS; p++) begin
      u_env_l.tables[p]        = random_table(p);
      u_env_f.tables[p]        = random_table(p);
      u_env_f.tables[p].tck_ps = u_env_l.tables[p].tck_ps;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  task automatic do_reset(input logic [1:0] role);
    @(posedge clk);
    rst_n     <= 1'b0;
    role_lead <= role;
    repeat (3) @(posedge clk);
    check(
        !dvfs_ack_l && !pmic_req && !clkc_req && !l_req && !f_park && !f_done && !reset_n_l &&
          !reset_n_f && (l_cmd == PEER_NONE),
        "handshake output high in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    check(
        !dvfs_ack_l && !pmic_req && !clkc_req && !l_req && !f_park && !f_done && !reset_n_l &&
          !reset_n_f && !seq_l.cmd_req,
        "handshake output high after reset");
    model_l.desc  = '0;
    model_l.op    = 1'b0;
    model_l.point = 0;
    model_f       = model_l;
  endtask

  task automatic set_init_times(input int t3, input int t5);
    u_env_l.gcfg.init_t3 = 16'(t3);
    u_env_l.gcfg.init_t5 = 16'(t5);
    u_env_f.gcfg.init_t3 = 16'(t3);
    u_env_f.gcfg.init_t5 = 16'(t5);
  endtask

  task automatic check_init_order(input string what, input string fault);
    check(fault == "", {what, ": ", fault});
  endtask

  task automatic do_init(input int boot);
    string  expected_l[$];
    string  expected_f[$];
    int     waited;
    longint start;
    longint released;
    clear_stamps();
    expect_init(expected_l, model_l, u_env_l.tables[boot], boot);
    expect_init(expected_f, model_f, u_env_f.tables[boot], boot);
    @(posedge clk);
    seq_l.fw_boot_point <= 2'(boot);
    seq_f.fw_boot_point <= 2'(boot);
    seq_l.fw_init_req   <= 1'b1;
    seq_f.fw_init_req   <= 1'b1;
    start = cycle;
    @(posedge clk);
    seq_l.fw_init_req <= 1'b0;
    seq_f.fw_init_req <= 1'b0;
    released = -1;
    waited   = 0;
    while (!(seq_l.init_done && seq_f.init_done) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      if (reset_n_l && released < 0) released = cycle;
      waited++;
    end
    check(seq_l.init_done && seq_f.init_done, "initialization did not finish");
    check(released - start >= INIT_T1, $sformatf("DRAM reset held %0d cycles", released - start));
    cycles(3);
    compare("init leader", u_env_l.log, expected_l);
    compare("init follower", u_env_f.log, expected_f);
    check_init_order("init leader", u_env_l.init_order_fault());
    check_init_order("init follower", u_env_f.init_order_fault());
    check(events_l.init_done && events_f.init_done, "init done event missing");
    check(seq_l.traffic_en && seq_l.ref_enable && !seq_l.init_busy, "traffic not enabled");
    check(seq_l.cur_point == 2'(boot) && !seq_l.fsp_op && !seq_l.fsp_wr, "state after init");
  endtask

  // Firmware MR around a change: none, an MRW issued once admission stops, or
  // a long MRR issued just before the request
  localparam int MR_NONE = 0;
  localparam int MR_DURING = 1;
  localparam int MR_BEFORE = 2;

  task automatic run_change(input string what, input int target, input answer_e answers[4],
                            input end_e end_l, input end_e end_f, input lx_dvfs_result_e result,
                            input lx_cause_e cause, input int mr_mode = MR_NONE,
                            input lx_cause_e follower_cause = CAUSE_NONE,
                            input bit done_late = 1'b0);
    string           expected_l        [$];
    string           expected_f        [$];
    string           expected_pmic     [$];
    string           expected_clkc     [$];
    bit              dev_pmic          [$];
    answer_e         dev_answer        [$];
    logic      [5:0] status;
    logic      [7:0] pmic_before;
    logic      [7:0] clkc_before;
    bit              leader;
    int              from;
    lx_cause_e       expected_follower;
    $display("%0t: %s", $time, what);
    leader            = role_lead == ROLE_LEADER;
    expected_follower = follower_cause;
    if (expected_follower == CAUSE_NONE && end_f != END_DONE) begin
      expected_follower = (end_f == END_FATAL) ? CAUSE_FATAL : CAUSE_PEER_ABORT;
    end
    from = model_l.point;
    clear_stamps();
    if (cause != CAUSE_DRAIN_TIMEOUT && cause != CAUSE_PEER_TIMEOUT) begin
      plan_handshakes(expected_pmic, expected_clkc, dev_pmic, dev_answer, from, target, answers);
    end
    foreach (dev_pmic[i]) begin
      program_device(dev_pmic[i], dev_answer[i], answer_delay(dev_answer[i], dev_pmic[i]));
    end
    if (mr_mode == MR_BEFORE) expected_l.push_back("MRR 08");
    expect_change(expected_l, model_l, u_env_l.tables[target], target, end_l);
    if (leader) expect_change(expected_f, model_f, u_env_f.tables[target], target, end_f);
    if (mr_mode == MR_DURING) push_mrw(expected_l, model_l, 8'd30, 8'h11, model_l.op, model_l.op);
    pmic_before = u_pmic.value;
    clkc_before = u_clkc.value;

    case (mr_mode)
      MR_BEFORE: begin
        fw_mr_leader(1'b1, 8'd8, 8'h00);
        request(target, status);
      end
      MR_DURING: begin
        fork
          request(target, status);
          begin
            wait (seq_l.adm_stop);
            fw_mr_leader(1'b0, 8'd30, 8'h11);
          end
        join
        wait_mr_idle();
      end
      default: request(target, status);
    endcase
    if (leader && end_l != END_FATAL) wait_follower_idle();
    cycles(6);

    compare({what, " leader"}, u_env_l.log, expected_l);
    if (leader) compare({what, " follower"}, u_env_f.log, expected_f);
    compare({what, " PMIC"}, u_pmic.log, expected_pmic);
    compare({what, " clock"}, u_clkc.log, expected_clkc);
    check(status == {cause, result}, $sformatf(
          "%s: status %0d/%0d, expected %0d/%0d", what, status[1:0], status[5:2], result, cause));
    check(seq_l.cur_point == 2'(model_l.point) && seq_l.fsp_op == model_l.op, $sformatf(
          "%s: leader point %0d set point %0d", what, seq_l.cur_point, seq_l.fsp_op));
    check(seq_l.fsp_wr == model_l.op || end_l == END_FATAL, {what, ": write select not restored"});
    check(
        seq_l.last_result == result && seq_l.last_cause == cause && seq_l.last_target == 2'(target),
        {what, ": DVFS register"});

    if (leader) begin
      check(
          seq_f.last_result == ((end_f == END_DONE) ? DVFS_DONE : DVFS_ABORTED) &&
            seq_f.last_cause == expected_follower,
          {what, ": follower result"});
    end

    // Devices end where the change leaves the clock and voltage
    if (result == DVFS_DONE && from != target) begin
      check(
          u_pmic.value == u_env_l.tables[target].pmic_code &&
            u_clkc.value == u_env_l.tables[target].clk_sel,
          {what, ": device values"});
    end else if (result == DVFS_ABORTED && cause != CAUSE_FATAL) begin
      check(u_pmic.value == pmic_before && u_clkc.value == clkc_before, {
            what, ": abort did not restore the devices"});
    end

    // Events
    if (result == DVFS_DONE) begin
      check(events_l.chg_done && !events_l.chg_abort, {what, ": done event"});
    end else begin
      check(events_l.chg_abort && !events_l.chg_done, {what, ": abort event"});
      check(
          (cause != CAUSE_PMIC_NACK || events_l.pmic_nack) &&
            (cause != CAUSE_PMIC_TIMEOUT || events_l.pmic_timeout) &&
            (cause != CAUSE_CLK_NACK || events_l.clk_nack) &&
            (cause != CAUSE_CLK_TIMEOUT || events_l.clk_timeout) &&
            (cause != CAUSE_DRAIN_TIMEOUT || events_l.drain_timeout) &&
            (cause != CAUSE_PEER_TIMEOUT || events_l.peer_timeout) &&
            (cause != CAUSE_FATAL || events_l.fatal),
          {what, ": cause event"});
    end

    // Order across the peer port
    if (leader && end_l == END_DONE) begin
      check(follow_load_cycle > go_cycle && go_cycle >= park_cycle, {
            what, ": go before park or load before go"});
      check(first_hs_cycle < 0 || first_hs_cycle > park_cycle, {
            what, ": handshake before the follower parked"});
      if (done_late) begin
        check(follow_done_cycle < 0, {what, ": done raised after peer_req fell"});
      end else begin
        check(ack_cycle > follow_done_cycle, {what, ": acknowledged before the follower was done"});
      end
      check(events_l.done_late == done_late, {what, ": DONE_LATE"});
      check(seq_f.cur_point == 2'(model_f.point) && seq_f.fsp_op == model_f.op, {
            what, ": follower state"});
    end
    check_clock_waits(what, from, target, leader);
    check(u_env_l.errors == 0 && u_env_f.errors == 0 && u_pmic.errors == 0 && u_clkc.errors == 0, {
          what, ": model error"});
    u_env_l.errors = 0;
    u_env_f.errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Leader abort reaching the follower before it parks
  // ---------------------------------------------------------------------------
  localparam int AT_WAKE = 0;
  localparam int AT_DRAIN = 1;
  localparam int AT_QUEUE = 2;
  localparam int AT_PREA = 3;
  localparam int AT_CATCHUP = 4;
  localparam int AT_DESC = 5;
  localparam int AT_LIST = 6;
  localparam int AT_SRE = 7;
  localparam int AT_PDE = 8;

  // The follower is held at one step until the leader has timed out on the
  // park and sent abort. Only a follower that pre-staged writes the descriptor
  // back, and admission must resume in every case.
  task automatic follower_abort(input string what, input int where);
    string           expected_l   [$];
    string           expected_f   [$];
    logic      [5:0] status;
    lx_point_t       table_f;
    int              target;
    int              list_count;
    int              waited;
    bit              resumed_held;
    $display("%0t: %s", $time, what);
    clear_stamps();
    target = (model_l.point == 0) ? 1 : 0;
    if (u_env_f.tables[target].pre_count < 2) u_env_f.tables[target].pre_count = 2;
    table_f    = u_env_f.tables[target];
    list_count = (int'(table_f.pre_count) > PRE_MR_MAX) ? PRE_MR_MAX : int'(table_f.pre_count);
    expect_change(expected_l, model_l, u_env_l.tables[target], target, END_PARKED_ABORT);

    // Commands the follower issues before it leaves
    case (where)
      AT_WAKE, AT_DRAIN, AT_QUEUE:
      expect_change(expected_f, model_f, table_f, target, END_DRAIN_ABORT);
      AT_PREA, AT_CATCHUP: expect_change(expected_f, model_f, table_f, target, END_CATCHUP_ABORT);
      AT_DESC: begin
        expected_f.push_back("CMD_PREA");
        push_desc(expected_f, model_f, !model_f.op, model_f.op);
        push_desc(expected_f, model_f, model_f.op, model_f.op);
      end
      AT_LIST: begin
        expected_f.push_back("CMD_PREA");
        push_desc(expected_f, model_f, !model_f.op, model_f.op);
        for (int i = 0; i < 2; i++)
        push_mrw(expected_f, model_f, table_f.pre_mr[i].addr, table_f.pre_mr[i].data, !model_f.op,
                 model_f.op);
        push_desc(expected_f, model_f, model_f.op, model_f.op);
      end
      AT_SRE: expect_change(expected_f, model_f, table_f, target, END_STAGED_ABORT);
      default: expect_change(expected_f, model_f, table_f, target, END_PARKED_ABORT);
    endcase

    // Hold the follower at its step
    @(negedge clk);
    u_env_f.gcfg.to_drain = 20'(8 * TO_PEER);
    case (where)
      AT_WAKE: begin
        u_env_f.wake_cycles = 8 * TO_PEER;
        u_env_f.idle_enter(PWR_PD);
      end
      AT_DRAIN:   u_env_f.drain_stuck = 1'b1;
      AT_QUEUE:   u_env_f.queue_full = 1'b1;
      AT_CATCHUP: u_env_f.catchup_stuck = 1'b1;
      AT_PREA:    u_env_f.hold_at = 0;
      AT_DESC:    u_env_f.hold_at = 1;
      AT_LIST:    u_env_f.hold_at = 3;
      AT_SRE:     u_env_f.hold_at = 2 + list_count;
      default:    u_env_f.hold_at = 3 + list_count;
    endcase

    resumed_held = 1'b0;
    fork
      request(target, status);
      begin
        waited = 0;
        while (l_cmd != PEER_ABORT && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        check(f_park == 1'b0 && seq_f.chg_busy, {what, ": follower parked or idle at the abort"});
        cycles(2);

        // Knobs change away from the clock edge, so that no command sees a
        // different acknowledge than the checker samples
        @(negedge clk);
        u_env_f.hold_at       = -1;
        u_env_f.catchup_stuck = 1'b0;
        waited                = 0;
        while (seq_f.adm_stop && waited < WAIT_LIMIT) begin
          @(posedge clk);
          waited++;
        end
        resumed_held = !seq_f.adm_stop && (u_env_f.drain_stuck || u_env_f.queue_full ||
                                          seq_f.pwr_state != PWR_ACTIVE);
        @(negedge clk);
        u_env_f.drain_stuck = 1'b0;
        u_env_f.queue_full  = 1'b0;
      end
    join
    wait_follower_idle();
    cycles(6);

    compare({what, " leader"}, u_env_l.log, expected_l);
    compare({what, " follower"}, u_env_f.log, expected_f);
    check(status == {CAUSE_PEER_TIMEOUT, DVFS_ABORTED}, {what, ": leader status"});
    check(!seq_f.adm_stop && !seq_f.chg_busy && !seq_l.adm_stop, {what, ": admission not resumed"});
    if (where <= AT_QUEUE) check(resumed_held, {what, ": admission waited for the channel"});
    check(seq_f.last_result == DVFS_ABORTED && seq_f.last_cause == CAUSE_PEER_ABORT, {
          what, ": follower result"});
    check(
        seq_f.fsp_wr == seq_f.fsp_op && seq_f.fsp_op == model_f.op &&
            seq_f.cur_point == 2'(model_f.point),
        {what, ": follower set point"});
    check(u_env_l.errors == 0 && u_env_f.errors == 0, {what, ": model error"});
    u_env_l.errors        = 0;
    u_env_f.errors        = 0;

    // The pair changes normally afterwards
    u_env_f.gcfg.to_drain = 20'(TO_DRAIN);
    u_env_f.wake_cycles   = 3;
    waited                = 0;
    while (seq_f.pwr_state != PWR_ACTIVE && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    run_change({"change after ", what}, target, '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK},
               END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
  endtask

  // ---------------------------------------------------------------------------
  // Overhead of the sequencer's own steps, standalone and idle
  // ---------------------------------------------------------------------------
  task automatic measure_overhead(input int target);
    logic    [5:0] status;
    longint        start;
    longint        model_cycles;
    longint        device_cycles;
    int            overhead;
    int            from;
    answer_e       answers       [4];
    string         ignored_l     [$];
    string         ignored_p     [$];
    string         ignored_c     [$];
    bit            dev_pmic      [$];
    answer_e       dev_answer    [$];
    answers = '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK};
    clear_stamps();
    u_env_l.load_cycles = 10;
    plan_handshakes(ignored_p, ignored_c, dev_pmic, dev_answer, model_l.point, target, answers);
    foreach (dev_pmic[i]) program_device(dev_pmic[i], dev_answer[i], 4);
    device_cycles = u_pmic.intervals + u_clkc.intervals;

    // Mandated waits at the models are tFC and the handshakes. The load model
    // takes the ten cycles allowed for the timing set and delay codes.
    from          = model_l.point;
    expect_change(ignored_l, model_l, u_env_l.tables[target], target, END_DONE);
    model_cycles = ((longint'(u_env_l.tables[target].timing.t_fc) + 3) >> 2) + 1;
    start        = cycle;
    request(target, status);
    device_cycles = u_pmic.intervals + u_clkc.intervals - device_cycles;
    overhead      = int'(ack_cycle - start - model_cycles - device_cycles);
    $display("overhead %0d -> %0d: %0d cycles (%0d MR writes, %0d handshake cycles excluded)",
             from, target, overhead, ignored_l.size() - 6, device_cycles);
    check(status[1:0] == DVFS_DONE, "overhead change failed");
    check(overhead <= OVERHEAD_LIMIT, $sformatf("overhead %0d cycles", overhead));
  endtask

  // ---------------------------------------------------------------------------
  // Clock waits in the tables, and one instance at a time
  // ---------------------------------------------------------------------------
  // Taking the wrong table shortens the waits of the speed-up 3 to 1 and of
  // the undo in the slow-down 1 to 3. Point 0 has long waits for the leader
  // reset with the follower parked.
  localparam int CKELCK_CK[NUM_POINTS] = '{120, 40, 70, 130};
  localparam int CKCKEH_CK[NUM_POINTS] = '{100, 80, 30, 12};

  task automatic set_clock_waits(input bit enable);
    for (int p = 0; p < NUM_POINTS; p++) begin
      u_env_l.tables[p].t_ckelck = enable ? TIM_W'(CKELCK_CK[p]) : '0;
      u_env_l.tables[p].t_ckckeh = enable ? TIM_W'(CKCKEH_CK[p]) : '0;
      u_env_f.tables[p].t_ckelck = u_env_l.tables[p].t_ckelck;
      u_env_f.tables[p].t_ckckeh = u_env_l.tables[p].t_ckckeh;
    end
  endtask

  // The peer outputs of the reset instance are low once its reset is sampled
  task automatic reset_one(input bit follower);
    @(posedge clk);
    if (follower) reset_f_only <= 1'b1;
    else reset_l_only <= 1'b1;
    repeat (3) @(posedge clk);
    if (follower) check(!f_park && !f_done, "follower peer outputs high in its reset");
    else check(!l_req && l_cmd == PEER_NONE, "leader peer outputs high in its reset");
    reset_f_only <= 1'b0;
    reset_l_only <= 1'b0;
    @(posedge clk);
  endtask

  task automatic init_one(input bit follower, input int boot);
    string expected[$];
    int    waited;
    if (follower) begin
      expect_init(expected, model_f, u_env_f.tables[boot], boot);
      u_env_f.log.delete();
      @(posedge clk);
      seq_f.fw_boot_point <= 2'(boot);
      seq_f.fw_init_req   <= 1'b1;
      @(posedge clk);
      seq_f.fw_init_req <= 1'b0;
    end else begin
      expect_init(expected, model_l, u_env_l.tables[boot], boot);
      u_env_l.log.delete();
      @(posedge clk);
      seq_l.fw_boot_point <= 2'(boot);
      seq_l.fw_init_req   <= 1'b1;
      @(posedge clk);
      seq_l.fw_init_req <= 1'b0;
    end
    waited = 0;
    while (!(follower ? seq_f.init_done : seq_l.init_done) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    cycles(3);
    compare(follower ? "init of the follower alone" : "init of the leader alone",
            follower ? u_env_f.log : u_env_l.log, expected);
    check_init_order(follower ? "init of the follower alone" : "init of the leader alone",
                     follower ? u_env_f.init_order_fault() : u_env_l.init_order_fault());
  endtask

  function automatic int other_point(int point);
    return (point == 0) ? 1 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Done wait, against a follower played by the testbench
  // ---------------------------------------------------------------------------
  localparam int DONE_TO_PEER = 12;
  localparam int DONE_NEVER = -1;

  // The scripted follower parks six cycles after the leader's PDE and raises
  // done done_after cycles after go, or only once the leader has finished.
  // The leader's own steps after go outlast TO_PEER, so a done after the
  // expiry arrives while the leader is still busy.
  task automatic done_wait(input string what, input int done_after, input bit late);
    string         expected_l[$];
    string         expected_p[$];
    string         expected_c[$];
    bit            dev_pmic  [$];
    answer_e       dev_answer[$];
    answer_e       ok        [4];
    logic    [5:0] status;
    int            target;
    longint        go_at;
    longint        done_at;
    $display("%0t: %s", $time, what);
    ok = '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK};
    clear_stamps();
    target = other_point(model_l.point);
    plan_handshakes(expected_p, expected_c, dev_pmic, dev_answer, model_l.point, target, ok);
    foreach (dev_pmic[i]) program_device(dev_pmic[i], dev_answer[i], 3);
    expect_change(expected_l, model_l, u_env_l.tables[target], target, END_DONE);
    u_env_l.gcfg.to_peer = 20'(DONE_TO_PEER);
    u_env_l.load_cycles  = 3 * DONE_TO_PEER;
    script_park          = 1'b0;
    script_done          = 1'b0;
    script_req           = 1'b0;
    script_cmd           = PEER_NONE;
    scripted             = 1'b1;
    go_at                = -1;
    done_at              = -1;

    fork
      request(target, status);
      begin
        while (lead_pde.size() == 0) @(posedge clk);
        cycles(6);
        script_tag_f <= l_tag;
        script_park  <= 1'b1;
        do @(posedge clk); while (l_cmd != PEER_GO);
        go_at = cycle;
        script_park <= 1'b0;
        if (done_after != DONE_NEVER) begin
          repeat (done_after - 1) @(posedge clk);
          script_done <= 1'b1;
          done_at = cycle + 1;
        end
      end
    join

    // A real follower's done falls with peer_req. The leader must ignore a
    // stray done while idle.
    script_done <= 1'b0;
    cycles(4);
    script_done <= 1'b1;
    cycles(20);
    script_done <= 1'b0;
    scripted             = 1'b0;
    u_env_l.gcfg.to_peer = 20'(TO_PEER);
    u_env_l.load_cycles  = 10;
    cycles(4);

    compare({what, " leader"}, u_env_l.log, expected_l);
    compare({what, " PMIC"}, u_pmic.log, expected_p);
    compare({what, " clock"}, u_clkc.log, expected_c);
    check(status == {CAUSE_NONE, DVFS_DONE}, $sformatf(
          "%s: status %0d/%0d", what, status[1:0], status[5:2]));
    check(events_l.chg_done && done_events == 1 && !events_l.chg_abort, {
          what, ": one CHG_DONE expected"});
    check(events_l.done_late == late, {what, ": DONE_LATE"});
    check(go_at >= 0 && done_event_cycle > go_at + DONE_TO_PEER, $sformatf(
          "%s: completed in cycle %0d, go in %0d", what, done_event_cycle, go_at));
    if (done_at >= 0) begin
      check(done_event_cycle > done_at + 1, {what, ": done did not arrive before the leader resumed"
            });
    end
    check(!seq_l.chg_busy && !l_req && seq_l.cur_point == 2'(target), {what, ": leader state"});
    check_clock_waits(what, other_point(target), target, 1'b1);
    check(u_env_l.errors == 0, {what, ": model error"});
    u_env_l.errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset of one instance
  // ---------------------------------------------------------------------------
  // The follower is held in refresh catch-up and reset once the leader waits
  // for its park. When join_early is set, it is initialized again at once,
  // while peer_req is still high, and must stay out of that change.
  task automatic follower_reset_before_park(input string what, input bit join_early);
    string       expected_l[$];
    logic  [5:0] status;
    int          target;
    bit          joined;
    $display("%0t: %s", $time, what);
    clear_stamps();
    target                = other_point(model_l.point);
    u_env_f.catchup_stuck = 1'b1;
    expect_change(expected_l, model_l, u_env_l.tables[target], target, END_PARKED_ABORT);
    joined = 1'b0;

    fork
      request(target, status);
      begin
        while (lead_pde.size() == 0) @(posedge clk);
        cycles(4);
        reset_one(1'b1);
        u_env_f.catchup_stuck = 1'b0;
        if (join_early) begin
          init_one(1'b1, model_l.point);
          check(l_req, {what, ": peer_req fell before the follower was initialized"});
          while (l_req) begin
            @(posedge clk);
            if (seq_f.chg_busy) joined = 1'b1;
          end
        end
      end
    join
    cycles(6);

    compare({what, " leader"}, u_env_l.log, expected_l);
    check(u_pmic.log.size() == 0 && u_clkc.log.size() == 0, {what, ": handshake without a park"});
    check(status == {CAUSE_PEER_TIMEOUT, DVFS_ABORTED}, $sformatf(
          "%s: status %0d/%0d", what, status[1:0], status[5:2]));
    check(lead_pde.size() != 0 && timeout_event_cycle > lead_pde[0] + CMD_TO_PHY + TO_PEER,
          $sformatf(
          "%s: peer timeout in cycle %0d, PDE acknowledged in %0d",
          what,
          timeout_event_cycle - 1,
          lead_pde[0]
          ));
    check(peer_cmds.size() == 1 && abort_event_cycle > peer_cmds[0] + TO_PEER, $sformatf(
          "%s: finished before a further TO_PEER", what));
    if (join_early) begin
      check(!joined && !seq_f.chg_busy, {what, ": follower joined a change in progress"});
    end else begin
      check(!seq_f.init_done && !seq_f.chg_busy, {what, ": follower state after its reset"});
      init_one(1'b1, model_l.point);
    end
    check(u_env_l.errors == 0, {what, ": model error"});
    u_env_l.errors = 0;
    u_env_f.errors = 0;
  endtask

  // The follower is reset while it loads the target's timing set after go,
  // so no done comes
  task automatic follower_reset_after_go(input string what);
    string         expected_l[$];
    string         expected_p[$];
    string         expected_c[$];
    bit            dev_pmic  [$];
    answer_e       dev_answer[$];
    answer_e       ok        [4];
    logic    [5:0] status;
    int            target;
    $display("%0t: %s", $time, what);
    ok = '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK};
    clear_stamps();
    target = other_point(model_l.point);
    plan_handshakes(expected_p, expected_c, dev_pmic, dev_answer, model_l.point, target, ok);
    foreach (dev_pmic[i]) program_device(dev_pmic[i], dev_answer[i], 4);
    expect_change(expected_l, model_l, u_env_l.tables[target], target, END_DONE);
    u_env_f.load_cycles = 200;

    fork
      request(target, status);
      begin
        while (go_cycle < 0) @(posedge clk);
        cycles(5);
        reset_one(1'b1);
      end
    join
    u_env_f.load_cycles = 10;
    cycles(6);

    compare({what, " leader"}, u_env_l.log, expected_l);
    compare({what, " PMIC"}, u_pmic.log, expected_p);
    compare({what, " clock"}, u_clkc.log, expected_c);
    check(status == {CAUSE_NONE, DVFS_DONE}, $sformatf(
          "%s: status %0d/%0d", what, status[1:0], status[5:2]));
    check(events_l.chg_done && events_l.done_late && done_events == 1, {
          what, ": CHG_DONE and DONE_LATE expected"});
    check(done_event_cycle > go_cycle + TO_PEER, $sformatf(
          "%s: completed in cycle %0d, go in %0d", what, done_event_cycle, go_cycle));
    check(!seq_f.init_done && !seq_f.chg_busy && !f_done, {what, ": follower state after its reset"
          });
    init_one(1'b1, target);
    check(u_env_l.errors == 0, {what, ": model error"});
    u_env_l.errors = 0;
    u_env_f.errors = 0;
  endtask

  // The leader is reset once the follower has parked and before its first
  // handshake request, which T_CKELCK holds back on a slow-down. The follower
  // aborts and waits T_CKCKEH of its own point before its PDX.
  task automatic leader_reset_parked(input string what, input int target);
    string  expected_f[$];
    int     from;
    int     waited;
    longint earliest;
    $display("%0t: %s", $time, what);
    clear_stamps();
    from = model_f.point;
    expect_change(expected_f, model_f, u_env_f.tables[target], target, END_PARKED_ABORT);
    @(posedge clk);
    dvfs_point_l <= 2'(target);
    dvfs_req_l   <= 1'b1;
    waited = 0;
    while (!f_park && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    check(f_park && !pmic_req && !clkc_req && u_pmic.log.size() == 0 && u_clkc.log.size() == 0, {
          what, ": no park before the first handshake request"});
    reset_one(1'b0);
    dvfs_req_l <= 1'b0;
    wait_follower_idle();

    compare({what, " follower"}, u_env_f.log, expected_f);
    check(u_pmic.log.size() == 0 && u_clkc.log.size() == 0, {what, ": handshake after the reset"});
    check(
        seq_f.last_result == DVFS_ABORTED && seq_f.last_cause == CAUSE_PEER_ABORT &&
              seq_f.cur_point == 2'(from),
        {what, ": follower result"});
    if (follow_falls.size() == 0 || follow_pdx.size() == 0) begin
      fail({what, ": no fall of peer_req or no PDX seen"});
    end else begin
      earliest = follow_falls[0] + whole_cycles(u_env_f.tables[from].t_ckckeh);
      check(follow_pdx[0] + CMD_TO_PHY >= earliest, $sformatf(
            "%s: PDX in cycle %0d, T_CKCKEH until %0d", what, follow_pdx[0] + CMD_TO_PHY, earliest
            ));
    end

    // A wake time longer than the load
    set_init_times(INIT_T3, 40);
    init_one(1'b0, from);
    set_init_times(INIT_T3, INIT_T5);
    check(u_env_l.errors == 0 && u_env_f.errors == 0, {what, ": model error"});
    u_env_l.errors = 0;
    u_env_f.errors = 0;
  endtask

  // The leader completes change A once TO_PEER has run out after go, while
  // the follower still loads. A second request follows at once, and the
  // follower must join it once it has finished A, on the low sample of
  // peer_req that it saw while busy.
  task automatic busy_low_sample(input string what);
    string         expected_l[$];
    string         expected_f[$];
    string         expected_p[$];
    string         expected_c[$];
    bit            dev_pmic  [$];
    answer_e       dev_answer[$];
    answer_e       ok        [4];
    logic    [5:0] status_a;
    logic    [5:0] status_b;
    int            target_a;
    int            target_b;
    bit            late_a;
    bit            busy_a;
    longint        done_a;
    $display("%0t: %s", $time, what);
    ok = '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK};
    clear_stamps();
    target_a = other_point(model_l.point);
    target_b = (target_a == 2) ? 3 : 2;
    plan_handshakes(expected_p, expected_c, dev_pmic, dev_answer, model_l.point, target_a, ok);
    plan_handshakes(expected_p, expected_c, dev_pmic, dev_answer, target_a, target_b, ok);
    foreach (dev_pmic[i]) program_device(dev_pmic[i], dev_answer[i], 4);
    expect_change(expected_l, model_l, u_env_l.tables[target_a], target_a, END_DONE);
    expect_change(expected_f, model_f, u_env_f.tables[target_a], target_a, END_DONE);
    expect_change(expected_l, model_l, u_env_l.tables[target_b], target_b, END_DONE);
    expect_change(expected_f, model_f, u_env_f.tables[target_b], target_b, END_DONE);
    u_env_f.load_cycles = TO_PEER + 60;

    request(target_a, status_a);
    late_a              = events_l.done_late;
    busy_a              = seq_f.chg_busy;
    done_a              = follow_done_cycle;
    u_env_f.load_cycles = 10;
    events_l            = '0;
    ack_cycle           = -1;
    request(target_b, status_b);
    wait_follower_idle();
    cycles(6);

    check(status_a == {CAUSE_NONE, DVFS_DONE} && late_a, {what, ": first change not late"});
    check(busy_a && done_a < 0, {what, ": follower not busy with the first change or done raised"});
    check(status_b == {CAUSE_NONE, DVFS_DONE} && !events_l.done_late, {
          what, ": second change not done in time"});
    check(
        follow_starts.size() == 2 && follow_done_cycle > follow_starts[1] &&
              follow_done_cycle < ack_cycle,
        {what, ": done not of the second change"});
    compare({what, " leader"}, u_env_l.log, expected_l);
    compare({what, " follower"}, u_env_f.log, expected_f);
    compare({what, " PMIC"}, u_pmic.log, expected_p);
    compare({what, " clock"}, u_clkc.log, expected_c);
    check(seq_f.cur_point == 2'(target_b) && seq_f.last_result == DVFS_DONE, {
          what, ": follower state"});
    check(u_env_l.errors == 0 && u_env_f.errors == 0, {what, ": model error"});
    u_env_l.errors = 0;
    u_env_f.errors = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic      [5:0] status;
    answer_e         ok     [4];
    answer_e         answers[4];
    int              target;
    int              pick;
    end_e            end_l;
    end_e            end_f;
    lx_cause_e       cause;

    void'($urandom(SEED));
    ok = '{ANSWER_ACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK};
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    reset_l_only = 1'b0;
    reset_f_only = 1'b0;
    role_lead = ROLE_LEADER;
    dvfs_req_l = 1'b0;
    dvfs_point_l = '0;
    dvfs_req_f = 1'b0;
    dvfs_point_f = '0;
    {seq_l.fw_init_req, seq_l.fw_boot_point, seq_l.fw_mr_req} = '0;
    {seq_l.fw_mr_read, seq_l.fw_mr_addr, seq_l.fw_mr_data} = '0;
    {seq_f.fw_init_req, seq_f.fw_boot_point, seq_f.fw_mr_req} = '0;
    {seq_f.fw_mr_read, seq_f.fw_mr_addr, seq_f.fw_mr_data} = '0;
    program_envs();
    clear_stamps();
    do_reset(ROLE_LEADER);

    // Rejections before initialization and at the follower
    request(1, status);
    check(status == {CAUSE_UNINIT, DVFS_REJECTED}, "request before init not rejected");
    check(events_l.dvfs_reject, "reject event missing");
    follower_request(1, status);
    check(status == {CAUSE_FOLLOWER, DVFS_REJECTED}, "follower request not rejected");

    // Initialization at the slowest point
    u_pmic.value = u_env_l.tables[3].pmic_code;
    u_clkc.value = u_env_l.tables[3].clk_sel;
    do_init(3);

    // Firmware MR commands, one woken from power-down
    begin
      string expected[$];
      clear_stamps();
      u_env_l.idle_enter(PWR_PD);
      push_mrw(expected, model_l, 8'd22, 8'ha5, model_l.op, model_l.op);
      push_mrw(expected, model_l, SP_ADDR, 8'h3c, model_l.op, model_l.op);
      expected.push_back("MRR 05");
      fw_mr_leader(1'b0, 8'd22, 8'ha5);
      @(posedge clk);
      check(seq_l.fw_mr_busy, "MR busy not set");
      wait_mr_idle();
      fw_mr_leader(1'b0, SP_ADDR, 8'h3c);
      wait_mr_idle();
      fw_mr_leader(1'b1, 8'd5, 8'h00);
      wait_mr_idle();
      cycles(2);
      compare("firmware MR", u_env_l.log, expected);
      check(seq_l.fw_mrr_data == (8'd5 ^ 8'h5a), "MRR data not captured");
      check(events_l.mr_done, "MR done event missing");
    end

    // Speed-up, slow-down and a change to the current point
    run_change("speed-up 3 to 1", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    run_change("slow-down 1 to 2", 2, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    run_change("current point 2", 2, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);

    // A change requested in idle self-refresh
    u_env_l.idle_enter(PWR_SR);
    u_env_f.idle_enter(PWR_PD);
    run_change("speed-up from self-refresh", 0, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);

    // Aborts on a slow-down from 0 to 3: the clock goes first
    run_change("clock nack", 3, '{ANSWER_NACK, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_CLK_NACK);
    run_change("PMIC nack", 3, '{ANSWER_ACK, ANSWER_NACK, ANSWER_ACK, ANSWER_ACK}, END_PARKED_ABORT,
               END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_NACK);
    run_change("clock timeout", 3, '{ANSWER_NONE, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_CLK_TIMEOUT);
    run_change("PMIC timeout", 3, '{ANSWER_ACK, ANSWER_NONE, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_TIMEOUT);
    run_change("late clock ack", 3, '{ANSWER_LATE, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_CLK_TIMEOUT);
    run_change("late PMIC ack", 3, '{ANSWER_ACK, ANSWER_LATE, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_TIMEOUT);

    // Drain timeout at the leader, the follower already parked
    u_env_l.drain_stuck = 1'b1;
    run_change("drain timeout", 1, ok, END_DRAIN_ABORT, END_PARKED_ABORT, DVFS_ABORTED,
               CAUSE_DRAIN_TIMEOUT);
    u_env_l.drain_stuck   = 1'b0;

    // Peer timeout, the follower held in refresh catch-up
    u_env_f.catchup_stuck = 1'b1;
    run_change("peer timeout", 1, ok, END_PARKED_ABORT, END_CATCHUP_ABORT, DVFS_ABORTED,
               CAUSE_PEER_TIMEOUT);
    u_env_f.catchup_stuck = 1'b0;

    // Drain timeout at the follower, which resumes on its own and leaves the
    // leader to time out on the park
    u_env_f.drain_stuck   = 1'b1;
    run_change("follower drain timeout", 2, ok, END_PARKED_ABORT, END_DRAIN_ABORT, DVFS_ABORTED,
               CAUSE_PEER_TIMEOUT, MR_NONE, CAUSE_DRAIN_TIMEOUT);
    u_env_f.drain_stuck = 1'b0;

    // Leader abort in every follower step before the park
    follower_abort("abort in stop admission", AT_WAKE);
    follower_abort("abort in drain", AT_DRAIN);
    follower_abort("abort with the queue full", AT_QUEUE);
    follower_abort("abort in precharge", AT_PREA);
    follower_abort("abort in refresh catch-up", AT_CATCHUP);
    follower_abort("abort in pre-stage descriptor", AT_DESC);
    follower_abort("abort in pre-stage list", AT_LIST);
    follower_abort("abort with SRE pending", AT_SRE);
    follower_abort("abort in PDE", AT_PDE);

    // A leader abort followed at once by a new change. The follower is held at
    // SRE by its drain flags rising again, withdraws the SRE on the abort and
    // must then follow the new change once it can drain.
    begin
      string   expected_l[$];
      string   expected_f[$];
      string   expected_p[$];
      string   expected_c[$];
      bit      dev_pmic  [$];
      answer_e dev_answer[$];
      int      waited;
      clear_stamps();
      target = (model_l.point == 3) ? 2 : 3;
      expect_change(expected_l, model_l, u_env_l.tables[target], target, END_PARKED_ABORT);
      expect_change(expected_f, model_f, u_env_f.tables[target], target, END_STAGED_ABORT);
      fork
        request(target, status);
        begin
          wait (u_follow.u_cmd.cmd == CMD_SRE);
          u_env_f.drain_stuck = 1'b1;
        end
      join
      check(status == {CAUSE_PEER_TIMEOUT, DVFS_ABORTED}, "stale-park case: first change");
      target = (model_l.point == 0) ? 1 : 0;
      plan_handshakes(expected_p, expected_c, dev_pmic, dev_answer, model_l.point, target, ok);
      foreach (dev_pmic[i]) program_device(dev_pmic[i], dev_answer[i], 5);
      expect_change(expected_l, model_l, u_env_l.tables[target], target, END_DONE);
      expect_change(expected_f, model_f, u_env_f.tables[target], target, END_DONE);
      fork
        request(target, status);
        begin
          wait (l_req && seq_l.pwr_state == PWR_SRPD);
          cycles(5);
          u_env_f.drain_stuck = 1'b0;
        end
      join
      wait_follower_idle();
      cycles(4);
      check(status == {CAUSE_NONE, DVFS_DONE}, "stale-park case: second change");
      compare("stale park leader", u_env_l.log, expected_l);
      compare("stale park follower", u_env_f.log, expected_f);
      compare("stale park PMIC", u_pmic.log, expected_p);
      compare("stale park clock", u_clkc.log, expected_c);
      check(u_env_l.errors == 0 && u_env_f.errors == 0, "stale park: model error");
    end

    // The leader completes once TO_PEER has run out after go, and the follower
    // still completes the change and raises no done once peer_req has fallen
    u_env_f.load_cycles = TO_PEER + 40;
    run_change("late done", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE, .done_late(1'b1));
    u_env_f.load_cycles = 10;

    // A firmware command during a change runs after it, and a change waits
    // for a firmware command in progress
    run_change("change with firmware MR", 2, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE,
               MR_DURING);
    u_env_l.mrr_cycles = 40;
    run_change("change after MRR", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE, MR_BEFORE);
    u_env_l.mrr_cycles = 4;

    // Random changes with random answers and delays
    for (int n = 0; n < NUM_RANDOM; n++) begin
      target                 = $urandom_range(0, NUM_POINTS - 1);
      u_env_l.ack_max        = $urandom_range(0, 3);
      u_env_f.ack_max        = $urandom_range(0, 3);
      u_env_l.drain_cycles   = $urandom_range(0, 30);
      u_env_f.drain_cycles   = $urandom_range(0, 30);
      u_env_l.catchup_cycles = $urandom_range(0, 6);
      u_env_f.catchup_cycles = $urandom_range(0, 6);
      for (int i = 0; i < 2; i++) begin
        pick = $urandom_range(0, 9);
        answers[i] = (pick < 7) ? ANSWER_ACK : (pick == 7) ? ANSWER_NACK :
                     (pick == 8) ? ANSWER_NONE : ANSWER_LATE;
      end
      answers[2] = ANSWER_ACK;
      answers[3] = ANSWER_ACK;
      cause      = CAUSE_NONE;
      if (target != model_l.point) begin
        bit speed_up;
        speed_up = u_env_l.tables[target].tck_ps < u_env_l.tables[model_l.point].tck_ps;
        for (int i = 1; i >= 0; i--) begin
          if (answers[i] != ANSWER_ACK) begin
            bit pmic_step;
            pmic_step = (i == 0) ? speed_up : !speed_up;
            cause = (answers[i] == ANSWER_NACK) ?
                (pmic_step ? CAUSE_PMIC_NACK : CAUSE_CLK_NACK) :
                (pmic_step ? CAUSE_PMIC_TIMEOUT : CAUSE_CLK_TIMEOUT);
          end
        end
        if (answers[0] != ANSWER_ACK) answers[1] = ANSWER_ACK;
      end
      end_l = (cause == CAUSE_NONE) ? END_DONE : END_PARKED_ABORT;
      end_f = end_l;
      run_change($sformatf("random %0d", n), target, answers, end_l, end_f,
                 (cause == CAUSE_NONE) ? DVFS_DONE : DVFS_ABORTED, cause);
    end
    u_env_l.ack_max = 3;
    u_env_f.ack_max = 3;

    // Reset in the middle of a change, with the PMIC ramp still running
    begin
      int     waited;
      model_t saved;
      clear_stamps();
      target = (model_l.point == 0) ? 3 : 0;
      program_device(1'b1, ANSWER_ACK, 200);
      program_device(1'b0, ANSWER_ACK, 200);
      @(posedge clk);
      dvfs_point_l <= 2'(target);
      dvfs_req_l   <= 1'b1;
      waited = 0;
      while (!(pmic_req || clkc_req) && waited < WAIT_LIMIT) begin
        @(posedge clk);
        waited++;
      end
      check(pmic_req || clkc_req, "reset case did not reach a handshake");
      cycles(5);
      dvfs_req_l <= 1'b0;
      do_reset(ROLE_LEADER);
      check(!u_lead.u_chg.fatal && !seq_l.init_done && !seq_l.chg_busy, "state survived reset");
      cycles(250);
      u_pmic.answers.delete();
      u_pmic.delays.delete();
      u_clkc.answers.delete();
      u_clkc.delays.delete();
      u_pmic.value = u_env_l.tables[2].pmic_code;
      u_clkc.value = u_env_l.tables[2].clk_sel;
      set_init_times(0, 0);
      do_init(2);
      set_init_times(INIT_T3, INIT_T5);
      run_change("change after reset", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    end

    // Clock waits with a clock controller that answers at the first edge. The
    // follower drains longer, so the leader counts T_CKELCK from its park.
    set_clock_waits(1'b1);
    clock_delay            = 0;
    u_env_l.drain_cycles   = 0;
    u_env_f.drain_cycles   = 40;
    u_env_l.catchup_cycles = 2;
    u_env_f.catchup_cycles = 2;
    run_change("clock waits, to point 3", 3, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    run_change("fast clock speed-up 3 to 1", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    run_change("fast clock abort after the clock change 1 to 3", 3,
               '{ANSWER_ACK, ANSWER_NACK, ANSWER_ACK, ANSWER_ACK}, END_PARKED_ABORT,
               END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_NACK);
    run_change("late clock ack on the slow-down 1 to 2", 2,
               '{ANSWER_LATE, ANSWER_ACK, ANSWER_ACK, ANSWER_ACK}, END_PARKED_ABORT,
               END_PARKED_ABORT, DVFS_ABORTED, CAUSE_CLK_TIMEOUT);
    run_change("fast clock slow-down 1 to 3", 3, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    u_env_f.drain_cycles = 0;

    // Done wait against a scripted follower
    done_wait("done in the expiry cycle", DONE_TO_PEER, 1'b0);
    done_wait("done one cycle after the expiry", DONE_TO_PEER + 1, 1'b1);
    done_wait("no done until the leader has finished", DONE_NEVER, 1'b1);

    // Reset of one instance
    run_change("back to point 0", 0, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    leader_reset_parked("leader reset with the follower parked", 2);
    run_change("change after the leader reset", 1, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    follower_reset_before_park("follower reset before its park", 1'b0);
    run_change("change after the follower reset", 2, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    follower_reset_after_go("follower reset after go");
    run_change("change after the follower reset after go", 1, ok, END_DONE, END_DONE, DVFS_DONE,
               CAUSE_NONE);
    follower_reset_before_park("follower initialized while peer_req is high", 1'b1);
    run_change("change after the early initialization", 0, ok, END_DONE, END_DONE, DVFS_DONE,
               CAUSE_NONE);
    busy_low_sample("new change while the follower finishes the last");
    clock_delay = -1;
    set_clock_waits(1'b0);

    // Fatal: the clock is nacked on a speed-up and the PMIC undo is nacked
    run_change("fatal undo", 0, '{ANSWER_ACK, ANSWER_NACK, ANSWER_NACK, ANSWER_ACK}, END_FATAL,
               END_FATAL, DVFS_ABORTED, CAUSE_FATAL);
    cycles(10);
    check(seq_l.fatal && seq_f.fatal && seq_l.adm_stop && seq_f.adm_stop, "fatal not held");
    check(seq_l.pwr_state == PWR_SRPD && seq_f.pwr_state == PWR_SRPD, "fatal left self-refresh");
    check(l_cmd == PEER_FATAL && events_f.fatal, "fatal not passed to the follower");
    request(1, status);
    check(status == {CAUSE_FATAL, DVFS_REJECTED}, "request while fatal not rejected");
    fw_mr_leader(1'b0, 8'd3, 8'h01);
    cycles(40);
    check(seq_l.fw_mr_busy, "firmware MR ran while fatal");

    // Standalone with its own overhead
    do_reset(ROLE_STANDALONE);
    u_env_l.ack_max        = 0;
    u_env_l.drain_cycles   = 0;
    u_env_l.catchup_cycles = 0;
    u_pmic.value           = u_env_l.tables[1].pmic_code;
    u_clkc.value           = u_env_l.tables[1].clk_sel;
    set_init_times(INIT_T3, 0);
    do_init(1);
    set_init_times(INIT_T3, INIT_T5);
    check(!l_req && !l_park && !l_done, "standalone drives the peer port");
    measure_overhead(1);
    measure_overhead(0);
    measure_overhead(2);
    run_change("standalone speed-up", 0, ok, END_DONE, END_DONE, DVFS_DONE, CAUSE_NONE);
    run_change("standalone PMIC nack", 1, '{ANSWER_ACK, ANSWER_NACK, ANSWER_ACK, ANSWER_ACK},
               END_PARKED_ABORT, END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_NACK);

    // Standalone clock waits with a clock controller that answers at once
    set_clock_waits(1'b1);
    clock_delay = 0;
    run_change("standalone fast clock slow-down 0 to 3", 3, ok, END_DONE, END_DONE, DVFS_DONE,
               CAUSE_NONE);
    run_change("standalone fast clock speed-up 3 to 1", 1, ok, END_DONE, END_DONE, DVFS_DONE,
               CAUSE_NONE);
    run_change("standalone abort after the clock change 1 to 3", 3,
               '{ANSWER_ACK, ANSWER_NACK, ANSWER_ACK, ANSWER_ACK}, END_PARKED_ABORT,
               END_PARKED_ABORT, DVFS_ABORTED, CAUSE_PMIC_NACK);
    clock_delay = -1;

    cycles(10);
    report();
  end

  initial begin
    #50000000;
    fail("testbench timeout");
    report();
  end

endmodule
