// =============================================================================
// tb_trn_mux.sv : unit testbench of the engine's PHY switch
// =============================================================================

module tb_trn_mux;
  import lx_pkg::*;

  localparam int SEED = 23;
  localparam int EDGE_AT = 8;
  localparam int SCENARIO_MAX = 80;
  localparam int SCENARIO_MIN = EDGE_AT + 12;
  localparam int RANDOM_CYCLES = 200000;
  localparam int PENDING_LIMIT = 300;
  localparam int LATENCY_MAX = 4;
  localparam int RESET_IDLE = 3;
  localparam int NO_REQUEST = 99;
  localparam int RESET_SETTLE = 3;

  logic clk;
  logic rst_top_n;
  logic rst_in_n;
  logic grant;
  int   errors;
  int   passed;

  // ---------------------------------------------------------------------------
  // Sides and PHY
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_PHASES-1:0][3:0]              cmd;
    logic [NUM_PHASES-1:0][BANK_W-1:0]       bank;
    logic [NUM_PHASES-1:0][ROW_MAX_W-1:0]    addr;
    logic [NUM_PHASES-1:0]                   bl32;
    logic [NUM_PHASES-1:0]                   masked;
    logic [NUM_PHASES-1:0][MR_W-1:0]         mr_addr;
    logic [NUM_PHASES-1:0][MR_W-1:0]         mr_data;
    logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] wrdata;
    logic [NUM_PHASES-1:0]                   wrdata_en;
    logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] wrdata_mask;
  } side_t;

  typedef struct packed {
    logic                 req;
    logic                 we;
    logic [DLY_IDX_W-1:0] idx;
    logic [CODE_W-1:0]    wdata;
  } dly_t;

  side_t                                    ctl_now;
  side_t                                    eng_now;
  dly_t                                     ctl_dly;
  dly_t                                     eng_dly;
  logic  [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rd_now;
  logic  [NUM_PHASES-1:0]                   rd_valid_now;
  logic                                     dram_reset_now;
  logic                                     phy_ack_now;
  logic  [    CODE_W-1:0]                   phy_rdata_now;

  lx_trn_phy_if eng ();

  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_phy_rddata;
  logic [NUM_PHASES-1:0]                   ctl_phy_rddata_valid;
  logic                                    ctl_phy_dly_ack;
  logic [    CODE_W-1:0]                   ctl_phy_dly_rdata;
  logic [NUM_PHASES-1:0][             3:0] phy_cmd;
  logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank;
  logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr;
  logic [NUM_PHASES-1:0]                   phy_cmd_bl32;
  logic [NUM_PHASES-1:0]                   phy_cmd_masked;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata;
  logic [NUM_PHASES-1:0]                   phy_wrdata_en;
  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask;
  logic                                    phy_dram_reset_n;
  logic                                    phy_dly_req;
  logic                                    phy_dly_we;
  logic [ DLY_IDX_W-1:0]                   phy_dly_idx;
  logic [    CODE_W-1:0]                   phy_dly_wdata;

  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      eng.cmd[p]         = lx_cmd_e'(eng_now.cmd[p]);
      eng.cmd_bank[p]    = eng_now.bank[p];
      eng.cmd_addr[p]    = eng_now.addr[p];
      eng.cmd_bl32[p]    = eng_now.bl32[p];
      eng.cmd_masked[p]  = eng_now.masked[p];
      eng.cmd_mr_addr[p] = eng_now.mr_addr[p];
      eng.cmd_mr_data[p] = eng_now.mr_data[p];
      eng.wrdata[p]      = eng_now.wrdata[p];
      eng.wrdata_en[p]   = eng_now.wrdata_en[p];
      eng.wrdata_mask[p] = eng_now.wrdata_mask[p];
    end
  end

  assign eng.dly_req   = eng_dly.req;
  assign eng.dly_we    = eng_dly.we;
  assign eng.dly_idx   = eng_dly.idx;
  assign eng.dly_wdata = eng_dly.wdata;

  lx_trn_mux dut (
      .clk                 (clk),
      .rst_in_n            (rst_in_n),
      .grant_i             (grant),
      .eng                 (eng),
      .ctl_phy_cmd         (ctl_now.cmd),
      .ctl_phy_cmd_bank    (ctl_now.bank),
      .ctl_phy_cmd_addr    (ctl_now.addr),
      .ctl_phy_cmd_bl32    (ctl_now.bl32),
      .ctl_phy_cmd_masked  (ctl_now.masked),
      .ctl_phy_cmd_mr_addr (ctl_now.mr_addr),
      .ctl_phy_cmd_mr_data (ctl_now.mr_data),
      .ctl_phy_wrdata      (ctl_now.wrdata),
      .ctl_phy_wrdata_en   (ctl_now.wrdata_en),
      .ctl_phy_wrdata_mask (ctl_now.wrdata_mask),
      .ctl_phy_rddata      (ctl_phy_rddata),
      .ctl_phy_rddata_valid(ctl_phy_rddata_valid),
      .ctl_phy_dram_reset_n(dram_reset_now),
      .ctl_phy_dly_req     (ctl_dly.req),
      .ctl_phy_dly_we      (ctl_dly.we),
      .ctl_phy_dly_idx     (ctl_dly.idx),
      .ctl_phy_dly_wdata   (ctl_dly.wdata),
      .ctl_phy_dly_ack     (ctl_phy_dly_ack),
      .ctl_phy_dly_rdata   (ctl_phy_dly_rdata),
      .phy_cmd             (phy_cmd),
      .phy_cmd_bank        (phy_cmd_bank),
      .phy_cmd_addr        (phy_cmd_addr),
      .phy_cmd_bl32        (phy_cmd_bl32),
      .phy_cmd_masked      (phy_cmd_masked),
      .phy_cmd_mr_addr     (phy_cmd_mr_addr),
      .phy_cmd_mr_data     (phy_cmd_mr_data),
      .phy_wrdata          (phy_wrdata),
      .phy_wrdata_en       (phy_wrdata_en),
      .phy_wrdata_mask     (phy_wrdata_mask),
      .phy_rddata          (rd_now),
      .phy_rddata_valid    (rd_valid_now),
      .phy_dram_reset_n    (phy_dram_reset_n),
      .phy_dly_req         (phy_dly_req),
      .phy_dly_we          (phy_dly_we),
      .phy_dly_idx         (phy_dly_idx),
      .phy_dly_wdata       (phy_dly_wdata),
      .phy_dly_ack         (phy_ack_now),
      .phy_dly_rdata       (phy_rdata_now)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The engine's top registers its reset once before the switch
  always @(posedge clk) rst_in_n <= rst_top_n;

  function automatic void finish_test();
    $display("trn_mux: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "trn_mux failed");
    end
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) finish_test();
  endtask

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  // ---------------------------------------------------------------------------
  // Stimulus modes
  // ---------------------------------------------------------------------------
  typedef enum int {
    MODE_QUIET,
    MODE_SCRIPT,
    MODE_LEGAL,
    MODE_FREE
  } mode_e;

  mode_e mode;

  // Script of one switch-point case: the grant changes at cycle EDGE_AT, the
  // side that held the port raises a request at EDGE_AT + old_at and the other
  // side at EDGE_AT + new_at.
  bit    script_fall;
  int    script_old_at;
  int    script_new_at;
  int    script_latency;
  bit    script_again;
  int    script_reset_at;
  int    script_cycle;

  int    grant_left;
  int    reset_left;
  bit    reset_pulses;

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // Engine side idle from the cycle after an edge that samples the top reset
  // low up to and including cycle 2 after its release.
  int    idle_left;

  // Delay-code owner in the last cycle, with that cycle's grant and PHY ack
  bit    last_eng;
  bit    last_grant;
  bit    last_ack;

  // PHY delay-code responder
  typedef enum int {
    PHY_IDLE,
    PHY_WAIT,
    PHY_ACK
  } phy_state_e;

  phy_state_e              phy_state;
  bit                      phy_held_eng;
  int                      phy_count;
  dly_t                    phy_held;
  logic       [CODE_W-1:0] codes               [NUM_DLY];
  bit                      phy_ack_nxt;
  logic       [CODE_W-1:0] phy_rdata_nxt;

  // Requesters
  bit                      ctl_pending;
  bit                      eng_pending;
  int                      ctl_age;
  int                      eng_age;
  dly_t                    ctl_dly_nxt;
  dly_t                    eng_dly_nxt;

  // Counts
  int                      count_ctl_acks;
  int                      count_eng_acks;
  int                      count_phy_acks;
  int                      count_fall_open;
  int                      count_rise_open;
  int                      count_ctl_waits;
  int                      count_eng_blocked;
  int                      count_withdrawn;
  int                      count_cmd_granted;
  int                      count_cmd_ungranted;
  int                      count_cycles;
  int                      count_scenarios;

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic side_t random_side();
    side_t side;
    side = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      side.cmd[p]         = ($urandom_range(1) == 0) ? 4'(CMD_NOP) : 4'($urandom_range(15, 1));
      side.bank[p]        = BANK_W'($urandom);
      side.addr[p]        = ROW_MAX_W'($urandom);
      side.bl32[p]        = 1'($urandom);
      side.masked[p]      = 1'($urandom);
      side.mr_addr[p]     = MR_W'($urandom);
      side.mr_data[p]     = MR_W'($urandom);
      side.wrdata[p]      = $urandom;
      side.wrdata_en[p]   = 1'($urandom);
      side.wrdata_mask[p] = PHASE_MASK_W'($urandom);
    end
    return side;
  endfunction

  function automatic dly_t random_request();
    dly_t request;
    request.req   = 1'b1;
    request.we    = 1'($urandom);
    request.idx   = DLY_IDX_W'($urandom);
    request.wdata = CODE_W'($urandom);
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle checks, sampled mid-cycle
  // ---------------------------------------------------------------------------
  bit eng_idle;
  bit ctl_ack;
  bit eng_ack;

  task automatic check_paths();
    side_t want;
    bit    slots_bad;
    bit    data_bad;

    want = grant ? eng_now : ctl_now;
    if (grant && eng_idle) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        want.cmd[p]       = 4'(CMD_NOP);
        want.wrdata_en[p] = 1'b0;
      end
    end
    slots_bad = phy_cmd != want.cmd || phy_cmd_bank != want.bank || phy_cmd_addr != want.addr
        || phy_cmd_bl32 != want.bl32 || phy_cmd_masked != want.masked
        || phy_cmd_mr_addr != want.mr_addr || phy_cmd_mr_data != want.mr_data;
    data_bad = phy_wrdata != want.wrdata || phy_wrdata_en != want.wrdata_en
        || phy_wrdata_mask != want.wrdata_mask;
    `FAIL_IF(slots_bad, $sformatf("command slots not the %s's (grant %0d, engine idle %0d)",
                                  grant ? "engine" : "controller", grant, eng_idle))
    `FAIL_IF(data_bad, $sformatf("write data not the %s's", grant ? "engine" : "controller"))
    `FAIL_IF(phy_dram_reset_n != dram_reset_now, "DRAM reset not the controller's")

    `FAIL_IF(ctl_phy_rddata_valid != (grant ? '0 : rd_valid_now),
             $sformatf("controller read valid %b with grant %0d, PHY %b", ctl_phy_rddata_valid,
                       grant, rd_valid_now))
    `FAIL_IF(eng.rddata_valid != (grant ? rd_valid_now : '0),
             $sformatf("engine read valid %b with grant %0d, PHY %b", eng.rddata_valid, grant,
                       rd_valid_now))
    `FAIL_IF(ctl_phy_rddata != rd_now || eng.rddata != rd_now, "read data not passed")

    if (grant && ctl_now.cmd != '0 && want.cmd != ctl_now.cmd) count_cmd_granted++;
    if (!grant && eng_now.cmd != '0 && want.cmd != eng_now.cmd) count_cmd_ungranted++;
  endtask

  // Owner of the delay-code port: the engine's with the grant high and the
  // controller's with it low, except that the side that held it in the last
  // cycle keeps it while its request is high, up to and including the cycle
  // of its acknowledge. If the holder withdrew an open access, the PHY sees
  // one idle cycle and no acknowledge is delivered.
  bit last_open;
  bit unit_rst;

  task automatic check_dly();
    bit   eng_req;
    bit   owner_eng;
    bit   torn;
    bit   bad;
    dly_t want;

    eng_req = eng_dly.req && !eng_idle;
    if (grant) owner_eng = !(!last_eng && ctl_dly.req && (!last_grant || !last_ack));
    else owner_eng = last_eng && eng_req && (last_grant || !last_ack);
    torn = last_open && (owner_eng != last_eng);

    want = owner_eng ? eng_dly : ctl_dly;
    want.req = !torn && (owner_eng ? eng_req : ctl_dly.req);
    bad = phy_dly_req != want.req || (want.req && (phy_dly_we != want.we
        || phy_dly_idx != want.idx || phy_dly_wdata != want.wdata));
    `FAIL_IF(bad, $sformatf("PHY delay-code request %0d not the %s's (grant %0d, torn %0d)",
                            phy_dly_req, owner_eng ? "engine" : "controller", grant, torn))

    ctl_ack = ctl_phy_dly_ack;
    eng_ack = eng.dly_ack;
    `FAIL_IF(ctl_ack != (phy_ack_now && !torn && !owner_eng && ctl_dly.req),
             $sformatf("controller acknowledge %0d, owner %s, PHY ack %0d", ctl_ack,
                       owner_eng ? "engine" : "controller", phy_ack_now))
    `FAIL_IF(eng_ack != (phy_ack_now && !torn && owner_eng && eng_req),
             $sformatf("engine acknowledge %0d, owner %s, PHY ack %0d", eng_ack,
                       owner_eng ? "engine" : "controller", phy_ack_now))
    `FAIL_IF(ctl_ack && !ctl_pending, "controller acknowledged with no request")
    `FAIL_IF(eng_ack && !eng_pending, "engine acknowledged with no request")
    if (ctl_ack) `FAIL_IF(ctl_phy_dly_rdata != phy_rdata_now, "controller read code lost")
    if (eng_ack) `FAIL_IF(eng.dly_rdata != phy_rdata_now, "engine read code lost")
    if (ctl_ack) count_ctl_acks++;
    if (eng_ack) count_eng_acks++;

    if (!grant && last_grant && owner_eng && phy_dly_req && !phy_ack_now) count_fall_open++;
    if (grant && !last_grant && !owner_eng && phy_dly_req && !phy_ack_now) count_rise_open++;
    if (!grant && owner_eng && ctl_dly.req) count_ctl_waits++;
    if (!grant && !owner_eng && eng_req) count_eng_blocked++;
    if (torn) count_torn++;
    if (torn && (owner_eng ? eng_req : ctl_dly.req)) count_torn_waiting++;
    if (torn && phy_ack_now) count_torn_ack++;

    // The unit's reset leaves the controller holding the port
    if (!unit_rst) begin
      last_eng   = 1'b0;
      last_grant = 1'b0;
      last_ack   = 1'b0;
      last_open  = 1'b0;
    end else begin
      last_eng   = owner_eng;
      last_grant = grant;
      last_ack   = phy_ack_now;
      last_open  = phy_dly_req && !phy_ack_now;
    end
  endtask

  // The PHY answers a request one to several cycles after it samples it, and
  // skips the sample of the acknowledge cycle. A request must be held
  // unchanged until its acknowledge, unless the engine's reset withdraws it.
  task automatic answer();
    phy_ack_nxt   = 1'b1;
    phy_rdata_nxt = phy_held.we ? '0 : codes[phy_held.idx];
    if (phy_held.we) codes[phy_held.idx] = phy_held.wdata;
    phy_state = PHY_ACK;
  endtask

  task automatic step_phy(input int latency);
    bit start;
    bit torn;

    phy_ack_nxt = 1'b0;
    start       = 1'b0;
    case (phy_state)
      PHY_IDLE: start = phy_dly_req;
      PHY_WAIT, PHY_ACK: begin
        torn = !phy_dly_req || phy_dly_we != phy_held.we || phy_dly_idx != phy_held.idx
            || (phy_held.we && phy_dly_wdata != phy_held.wdata);
        if (torn) begin
          `FAIL_IF(!(phy_held_eng && eng_idle),
                   $sformatf("%s's delay-code request torn at the PHY (grant %0d)",
                             phy_held_eng ? "engine" : "controller", grant))
          count_withdrawn++;
          phy_state = PHY_IDLE;
        end else if (phy_state == PHY_ACK) begin
          `FAIL_IF(ctl_ack == eng_ack, $sformatf("PHY acknowledge delivered to %s",
                                                 ctl_ack ? "both sides" : "no side"))
          if (ctl_ack) `FAIL_IF(ctl_dly != phy_held, "controller took another side's answer")
          if (eng_ack) `FAIL_IF(eng_dly != phy_held, "engine took another side's answer")
          count_phy_acks++;
          phy_state = PHY_IDLE;
        end else begin
          phy_count--;
          if (phy_count == 0) answer();
        end
      end
      default:  ;
    endcase

    if (start) begin
      phy_held     = '{req: 1'b1, we: phy_dly_we, idx: phy_dly_idx, wdata: phy_dly_wdata};
      phy_held_eng = last_eng;
      phy_count    = latency;
      if (phy_count == 1) answer();
      else begin
        phy_count--;
        phy_state = PHY_WAIT;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Next cycle
  // ---------------------------------------------------------------------------
  side_t                                    ctl_nxt;
  side_t                                    eng_nxt;
  logic  [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rd_nxt;
  logic  [NUM_PHASES-1:0]                   rd_valid_nxt;
  bit                                       grant_nxt;
  bit                                       rst_top_nxt;
  bit                                       dram_reset_nxt;
  bit                                       quiet_grant;

  function automatic int pick_run();
    return ($urandom_range(3) == 0) ? $urandom_range(3, 1) : $urandom_range(40, 4);
  endfunction

  // Whether a side raises a request in the next cycle. It may raise one in
  // the cycle after its acknowledge. In legal traffic the controller raises
  // none while granted and the engine none once it has seen the grant low.
  function automatic bit raises(input bit is_eng, input bit acked, input int cycle);
    bit old_side;
    int offset;
    case (mode)
      MODE_SCRIPT: begin
        old_side = is_eng == script_fall;
        offset   = old_side ? script_old_at : script_new_at;
        if (offset != NO_REQUEST && cycle == EDGE_AT + offset) return 1'b1;
        return old_side && acked && script_again && (is_eng ? grant : !grant);
      end
      MODE_LEGAL: return (is_eng ? grant : !grant) && $urandom_range(5) == 0;
      MODE_FREE:  return $urandom_range(5) == 0;
      default:    return 1'b0;
    endcase
  endfunction

  task automatic plan();
    bit ctl_next;
    bit eng_next;
    bit idle_next;

    if (mode == MODE_SCRIPT) script_cycle++;

    // Requesters
    if (ctl_pending && !ctl_ack) begin
      ctl_dly_nxt = ctl_dly;
      ctl_age++;
      if (ctl_age == PENDING_LIMIT) begin
        fail("controller request never acknowledged");
        ctl_dly_nxt = '0;
      end
    end else begin
      ctl_next    = raises(1'b0, ctl_ack, script_cycle);
      ctl_dly_nxt = ctl_next ? random_request() : '0;
      ctl_age     = 0;
    end

    // An engine in reset shows anything, and starts with no request
    idle_next = !rst_top_n || idle_left > 1;
    if (idle_next) begin
      eng_dly_nxt     = random_request();
      eng_dly_nxt.req = 1'($urandom);
      eng_age         = 0;
    end else if (eng_idle) begin
      eng_dly_nxt = '0;
      eng_age     = 0;
    end else if (eng_pending && !eng_ack) begin
      eng_dly_nxt = eng_dly;
      eng_age++;
      if (eng_age == PENDING_LIMIT) begin
        fail("engine request never acknowledged");
        eng_dly_nxt = '0;
      end
    end else begin
      eng_next    = raises(1'b1, eng_ack, script_cycle);
      eng_dly_nxt = eng_next ? random_request() : '0;
      eng_age     = 0;
    end

    // Grant, whose rise in legal traffic waits for the controller's port
    case (mode)
      MODE_SCRIPT: grant_nxt = script_fall ? (script_cycle < EDGE_AT) : (script_cycle >= EDGE_AT);
      MODE_LEGAL, MODE_FREE: begin
        grant_nxt = grant;
        if (grant_left == 0) begin
          grant_nxt  = !grant;
          grant_left = pick_run();
        end else begin
          grant_left--;
        end
        if (mode == MODE_LEGAL && grant_nxt && !grant && ctl_dly_nxt.req) begin
          if (ctl_pending && !ctl_ack) begin
            grant_nxt  = 1'b0;
            grant_left = 0;
          end else begin
            ctl_dly_nxt = '0;
          end
        end
      end
      default:     grant_nxt = quiet_grant;
    endcase

    // Engine reset pulses
    rst_top_nxt = 1'b1;
    if (reset_left > 0) begin
      reset_left--;
      rst_top_nxt = 1'b0;
    end else if (mode == MODE_SCRIPT && script_cycle == EDGE_AT + script_reset_at) begin
      reset_left  = 1;
      rst_top_nxt = 1'b0;
    end else if (reset_pulses && $urandom_range(2999) == 0) begin
      reset_left  = $urandom_range(3, 1);
      rst_top_nxt = 1'b0;
    end

    // Traffic on both sides
    ctl_nxt        = random_side();
    eng_nxt        = random_side();
    rd_nxt         = {$urandom, $urandom, $urandom, $urandom};
    rd_valid_nxt   = NUM_PHASES'($urandom);
    dram_reset_nxt = $urandom_range(31) != 0;
  endtask

  // Checks start once the reset has reached every flop
  always @(negedge clk) begin
    count_cycles++;
    if (count_cycles <= RESET_SETTLE) begin
      ctl_ack = 1'b0;
      eng_ack = 1'b0;
    end else begin
      check_paths();
      check_dly();
      step_phy((mode == MODE_SCRIPT) ? script_latency : $urandom_range(LATENCY_MAX + 1, 1));
      plan();
    end
  end

  always @(posedge clk) begin
    // Engine side idle
    if (!rst_top_n) idle_left = RESET_IDLE;
    else if (idle_left > 0) idle_left--;
    eng_idle = idle_left > 0;
    unit_rst <= rst_in_n;

    ctl_pending = ctl_dly_nxt.req;
    eng_pending = eng_dly_nxt.req && !eng_idle;
    ctl_dly        <= ctl_dly_nxt;
    eng_dly        <= eng_dly_nxt;
    ctl_now        <= ctl_nxt;
    eng_now        <= eng_nxt;
    rd_now         <= rd_nxt;
    rd_valid_now   <= rd_valid_nxt;
    dram_reset_now <= dram_reset_nxt;
    grant          <= grant_nxt;
    rst_top_n      <= rst_top_nxt;
    phy_ack_now    <= phy_ack_nxt;
    phy_rdata_now  <= phy_rdata_nxt;
  end

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic bit all_idle();
    return !ctl_pending && !eng_pending && phy_state == PHY_IDLE && !phy_ack_now;
  endfunction

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic run_scenario(input bit fall, input int old_at, input int new_at, input int latency,
                              input bit again, input int reset_at);
    quiet_grant = fall;
    mode        = MODE_QUIET;
    wait_cycles(4);
    for (int cycle = 0; cycle < SCENARIO_MAX && !all_idle(); cycle++) @(negedge clk);
    `FAIL_IF(!all_idle(), "port not idle before a switch-point case")
    wait_cycles(2);

    script_fall     = fall;
    script_old_at   = old_at;
    script_new_at   = new_at;
    script_latency  = latency;
    script_again    = again;
    script_reset_at = reset_at;
    script_cycle    = 0;
    mode            = MODE_SCRIPT;
    do
      @(negedge clk);
    while (!(script_cycle >= SCENARIO_MIN && all_idle()) && script_cycle < SCENARIO_MAX);
    `FAIL_IF(!all_idle(),
             $sformatf("%s case old %0d new %0d latency %0d again %0d reset %0d did not finish",
                       fall ? "fall" : "rise", old_at, new_at, latency, again, reset_at))
    quiet_grant = !fall;
    mode        = MODE_QUIET;
    count_scenarios++;
  endtask

  task automatic require(input int count, input string what);
    `FAIL_IF(count == 0, $sformatf("no %s seen", what))
    $display("  %-44s %0d", what, count);
  endtask

  int count_torn;
  int count_torn_waiting;
  int count_torn_ack;

  initial begin
    void'($urandom(SEED));
    errors              = 0;
    passed              = 0;
    count_ctl_acks      = 0;
    count_eng_acks      = 0;
    count_phy_acks      = 0;
    count_fall_open     = 0;
    count_rise_open     = 0;
    count_ctl_waits     = 0;
    count_eng_blocked   = 0;
    count_withdrawn     = 0;
    count_torn          = 0;
    count_torn_waiting  = 0;
    count_torn_ack      = 0;
    script_reset_at     = NO_REQUEST;
    count_cmd_granted   = 0;
    count_cmd_ungranted = 0;
    count_cycles        = 0;
    count_scenarios     = 0;
    mode                = MODE_QUIET;
    quiet_grant         = 1'b0;
    reset_pulses        = 1'b0;
    reset_left          = 0;
    grant_left          = 0;
    idle_left           = RESET_IDLE;
    eng_idle            = 1'b1;
    phy_state           = PHY_IDLE;
    phy_ack_nxt         = 1'b0;
    phy_rdata_nxt       = '0;
    last_eng            = 1'b0;
    last_grant          = 1'b0;
    last_ack            = 1'b0;
    last_open           = 1'b0;
    ctl_pending         = 1'b0;
    eng_pending         = 1'b0;
    ctl_dly_nxt         = '0;
    eng_dly_nxt         = '0;
    ctl_nxt             = '0;
    eng_nxt             = '0;
    rd_nxt              = '0;
    rd_valid_nxt        = '0;
    grant_nxt           = 1'b0;
    dram_reset_nxt      = 1'b1;
    script_cycle        = 0;
    for (int i = 0; i < NUM_DLY; i++) codes[i] = CODE_W'(i);

    // Reset, held for four cycles
    rst_top_nxt = 1'b0;
    rst_top_n   = 1'b0;
    reset_left  = 3;
    wait_cycles(12);

    // Every switch point of the delay-code port
    for (int fall = 0; fall < 2; fall++) begin
      for (int old_at = -5; old_at <= 0; old_at++) begin
        for (int latency = 1; latency <= LATENCY_MAX; latency++) begin
          for (int new_at = -4; new_at <= 2; new_at++) begin
            for (int again = 0; again < 2; again++) begin
              if (old_at == -5 && again == 1) continue;
              run_scenario(fall == 1, (old_at == -5) ? NO_REQUEST : old_at,
                           (new_at == -4) ? NO_REQUEST : new_at, latency, again == 1, NO_REQUEST);
            end
          end
        end
      end
    end

    // Engine reset around the switch, with the engine's access open at the PHY
    // and the other side's request waiting
    for (int fall = 0; fall < 2; fall++) begin
      for (int old_at = -2; old_at <= 0; old_at++) begin
        for (int latency = 2; latency <= LATENCY_MAX; latency++) begin
          for (int reset_at = -2; reset_at <= 3; reset_at++) begin
            run_scenario(fall == 1, old_at, 0, latency, 1'b0, reset_at);
          end
        end
      end
    end
    $display("switch-point cases: %0d", count_scenarios);

    // Random traffic, legal and free, with engine resets
    reset_pulses = 1'b1;
    mode         = MODE_LEGAL;
    wait_cycles(RANDOM_CYCLES / 2);
    mode = MODE_FREE;
    wait_cycles(RANDOM_CYCLES / 2);
    reset_pulses = 1'b0;

    // Every request is answered once both sides have had the port
    quiet_grant  = 1'b0;
    mode         = MODE_QUIET;
    wait_cycles(PENDING_LIMIT / 4);
    quiet_grant = 1'b1;
    wait_cycles(PENDING_LIMIT / 4);
    quiet_grant = 1'b0;
    wait_cycles(PENDING_LIMIT / 4);
    `FAIL_IF(!all_idle(), "requests still open at the end")

    $display("cycles %0d", count_cycles);
    require(count_ctl_acks, "controller acknowledges");
    require(count_eng_acks, "engine acknowledges");
    `FAIL_IF(count_phy_acks != count_ctl_acks + count_eng_acks, $sformatf(
             "PHY acknowledges %0d, delivered %0d", count_phy_acks, count_ctl_acks + count_eng_acks
             ))
    require(count_fall_open, "falls with an engine access open");
    require(count_rise_open, "rises with a controller access open");
    require(count_ctl_waits, "controller requests waiting after a fall");
    require(count_eng_blocked, "engine requests blocked outside a window");
    require(count_withdrawn, "engine accesses withdrawn by reset");
    require(count_torn, "withdrawn accesses with a hand-over");
    require(count_torn_waiting, "hand-overs to a waiting request");
    require(count_torn_ack, "acknowledges of a withdrawn access");
    require(count_cmd_granted, "controller commands held off in a window");
    require(count_cmd_ungranted, "engine commands held off outside one");
    finish_test();
  end

endmodule
