// =============================================================================
// lx_change_refresh_mon.sv : refresh allowed during a frequency change
// =============================================================================

module lx_change_refresh_mon
  import lx_pkg::*;
  import lx_tb_pkg::*;
  import lx_tb_points_pkg::*;
#(
    parameter int INST = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input bit                                enable,
    input logic [           1:0]             role,
    input logic                              dvfs_req,
    input logic                              dvfs_ack,
    input logic [           5:0]             dvfs_status,
    input logic                              peer_req,
    input logic                              peer_done,
    input logic [ NUM_PORTS-1:0]             aw_ready,
    input logic [ NUM_PORTS-1:0]             ar_ready,
    input logic [NUM_PHASES-1:0][       3:0] phy_cmd,
    input logic [NUM_PHASES-1:0][BANK_W-1:0] phy_cmd_bank,
    input logic                              phy_dram_reset_n,
    input int                                refresh_debt,
    input int                                running_point
);

  // The channel model's interval timer may lag the controller's by one unit
  localparam int DEBT_SLACK = 1;

  // First cycle in which admission can have stopped, counted from the first
  // edge that samples the request high (interface specification, section
  // 9.2, step 1). A window opened earlier, by backpressure that happens to
  // hold every ready low, would take a refresh taken just before the start
  // for one issued in the change.
  localparam int REQ_DELAY = 4;
  localparam int PEER_DELAY = 1;

  // A refresh taken before the change started reaches the pins up to one
  // cycle into it (interface specification, section 6)
  localparam int TAKEN_CYCLES = 1;

  typedef enum int {
    WINDOW_IDLE,
    WINDOW_ARMED,
    WINDOW_OPEN
  } window_e;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int postpone = 64;
  int pullin = 64;
  int rate = int'(RATE_ONE);
  bit all_bank = 1'b0;

  function automatic void configure(int postpone_units, int pullin_units, int rate_code,
                                    bit all_bank_mode);
    postpone = postpone_units;
    pullin   = pullin_units;
    rate     = rate_code;
    all_bank = all_bank_mode;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  window_e                 state = WINDOW_IDLE;
  longint                  cycle = 0;
  longint                  request_cycle;
  longint                  open_cycle;
  longint                  earliest_cycle;
  bit                      committed;
  bit                      prestaged;
  bit                      entered_sr;
  string                   suspects               [$];

  // Refresh since the last SRX, for the rule of section 4.2
  bit                      sr_exited = 1'b0;
  bit                      refab_since_srx;
  logic    [NUM_BANKS-1:0] refpb_since_srx;

  // Debt and clock point before the commands of the cycle
  int                      debt_before = 0;
  int                      point_before = -1;

  // Figures
  int                      windows = 0;
  int                      allowed_urgent = 0;
  int                      allowed_catch_up = 0;
  int                      allowed_before_sre = 0;
  int                      allowed_taken = 0;
  int                      violations = 0;
  longint                  open_delay_min = -1;
  longint                  open_delay_max = -1;

  // Taken at the falling edge, because the channel model updates the debt at
  // the rising edge in no fixed order with this module
  always @(negedge clk) begin
    debt_before  = refresh_debt;
    point_before = running_point;
  end

  // ---------------------------------------------------------------------------
  // Refresh rule before SRE
  // ---------------------------------------------------------------------------
  // Owed whatever the debt, so the REFAB it needs is allowed at the pull-in
  // limit too
  function automatic bit refresh_required();
    return sr_exited && !refab_since_srx && refpb_since_srx != '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  function automatic void report_suspects();
    foreach (suspects[i]) begin
      violations++;
      lx_error(suspects[i]);
    end
    suspects.delete();
  endfunction

  function automatic void close_window(bit keep);
    if (keep) report_suspects();
    else suspects.delete();
    state = WINDOW_IDLE;
  endfunction

  function automatic void open_window();
    longint delay;
    state      = WINDOW_OPEN;
    committed  = 1'b0;
    prestaged  = 1'b0;
    entered_sr = 1'b0;
    suspects.delete();
    windows++;
    open_cycle = cycle;
    delay = cycle - request_cycle;
    if (open_delay_min < 0 || delay < open_delay_min) open_delay_min = delay;
    if (delay > open_delay_max) open_delay_max = delay;
  endfunction

  // A refresh in the window is urgent, the catch-up after the change's PREA,
  // the refresh that SRE needs after an earlier SRX, or one taken before the
  // change started, which reaches the pins no later than the window's second
  // cycle. Anything else is a violation, reported once the window is known to
  // lie inside the change.
  function automatic void check_refresh(lx_cmd_e cmd, int bank, int phase, int debt);
    int    level;
    string name;
    string place;
    string since;
    name  = (cmd == CMD_REFAB) ? "REFAB" : $sformatf("REFPB bank %0d", bank);
    level = urgent_level(point_before, rate, postpone, pullin, all_bank ? NUM_BANKS : 1);
    if (cycle - open_cycle <= TAKEN_CYCLES) begin
      allowed_taken++;
      return;
    end
    if (debt + DEBT_SLACK >= level) begin
      allowed_urgent++;
      return;
    end
    if (cmd == CMD_REFAB && committed && !prestaged && debt + DEBT_SLACK > postpone - 8) begin
      allowed_catch_up++;
      return;
    end
    if (cmd == CMD_REFAB && !entered_sr && refresh_required()) begin
      allowed_before_sre++;
      return;
    end
    // Strings of different lengths are kept out of one conditional, because
    // the simulator pads its result to the longest
    if (committed) place = "after";
    else place = "before";
    if (!sr_exited) since = "no SRX since the DRAM reset";
    else if (refresh_required()) since = "refresh owed since the last SRX";
    else since = "refresh since the last SRX complete";
    suspects.push_back($sformatf(
                       "i%0d %s in a change at %0t slot %0d, %0d cycles after the request, %s PREA, debt %0d, urgent level %0d, %s",
                       INST,
                       name,
                       $time,
                       phase,
                       cycle - request_cycle,
                       place,
                       debt,
                       level,
                       since
                       ));
  endfunction

  function automatic void take_commands();
    int      debt;
    lx_cmd_e cmd;
    debt = debt_before;
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      cmd = lx_cmd_e'(phy_cmd[phase]);
      if ((cmd == CMD_REFPB || cmd == CMD_REFAB) && state == WINDOW_OPEN && point_before >= 0)
        check_refresh(cmd, int'(phy_cmd_bank[phase]), phase, debt);
      case (cmd)
        CMD_PREA: if (state == WINDOW_OPEN) committed = 1'b1;
        CMD_MRW:  if (state == WINDOW_OPEN && committed) prestaged = 1'b1;
        CMD_SRE:  if (state == WINDOW_OPEN) entered_sr = 1'b1;
        CMD_REFPB: begin
          refpb_since_srx[phy_cmd_bank[phase]] = 1'b1;
          debt = debt_after_refresh(debt, 1, pullin);
        end
        CMD_REFAB: begin
          refab_since_srx = 1'b1;
          debt = debt_after_refresh(debt, NUM_BANKS, pullin);
        end
        CMD_SRX: begin
          sr_exited       = 1'b1;
          refab_since_srx = 1'b0;
          refpb_since_srx = '0;
        end
        default:  ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step
  // ---------------------------------------------------------------------------
  logic request_last = 1'b0;
  logic answer_last = 1'b0;

  always @(posedge clk) begin
    logic request;
    logic answer;
    bit   admission;
    bit   rejected;
    cycle++;

    // Reset
    if (phy_dram_reset_n !== 1'b1) sr_exited = 1'b0;
    if (rst_n !== 1'b1 || !enable) begin
      if (state == WINDOW_OPEN) close_window(committed);
      state        = WINDOW_IDLE;
      request_last = 1'b0;
      answer_last  = 1'b0;
    end else begin

      // Request and its end
      request = (role == ROLE_FOLLOWER) ? peer_req : dvfs_req;
      answer  = (role == ROLE_FOLLOWER) ? peer_done : dvfs_ack;
      if (request === 1'b1 && request_last !== 1'b1 && state != WINDOW_OPEN) begin
        state          = WINDOW_ARMED;
        request_cycle  = cycle;
        earliest_cycle = cycle + ((role == ROLE_FOLLOWER) ? PEER_DELAY : REQ_DELAY);
      end

      // A ready output means admission, so no change is in progress. Before
      // the change's PREA it shows the change had not started yet, and after
      // it that the change has ended.
      admission = (aw_ready !== '0) || (ar_ready !== '0);
      if (admission && state == WINDOW_OPEN) begin
        if (committed) close_window(1'b1);
        else begin
          suspects.delete();
          state = WINDOW_ARMED;
        end
      end
      if (!admission && state == WINDOW_ARMED && cycle >= earliest_cycle) open_window();

      take_commands();

      // The acknowledge or the follower's done ends the change
      if (answer === 1'b1 && answer_last !== 1'b1 && state != WINDOW_IDLE) begin
        rejected = (role != ROLE_FOLLOWER) && dvfs_status[1:0] == DVFS_REJECTED;
        close_window(state == WINDOW_OPEN && !rejected);
      end
      request_last = request;
      answer_last  = answer;
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function automatic void finish();
    if (state == WINDOW_OPEN && committed) close_window(1'b1);
    $display(
        "i%0d change refresh: %0d windows opened %0d to %0d cycles after the request, %0d taken before the start, %0d urgent, %0d catch-up, %0d before SRE, %0d not allowed",
        INST, windows, open_delay_min, open_delay_max, allowed_taken, allowed_urgent,
        allowed_catch_up, allowed_before_sre, violations);
  endfunction

endmodule
