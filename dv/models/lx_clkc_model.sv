// =============================================================================
// lx_clkc_model.sv : clock controller model and clock source
// =============================================================================

// Delays come from settings and can be zero
// verilator lint_off ZERODLY

module lx_clkc_model
  import lx_pkg::*;
  import lx_tb_points_pkg::*;
#(
    parameter string       NAME     = "clkc",
    parameter logic  [7:0] BOOT_SEL = CLK_SEL[0]
) (
    output logic              clk,
    input  logic              req,
    input  logic        [7:0] sel,
    output logic              ack,
    output logic              nack,
    output logic        [7:0] sel_code,
    output int unsigned       error_count
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Defaults sit in the declarations, so a testbench may change them at time zero
  lx_tb_plan_t default_plan = '{kind: ANSWER_ACK, delay_ns: 500.0, late: 1'b0};
  lx_tb_plan_t plans[$];
  real release_ns = 5.0;
  real late_hold_ns = 200.0;
  logic [7:0] sel_now = BOOT_SEL;
  real period_ps = real'(CLK_PERIOD_PS[point_of_sel(BOOT_SEL)<0?0 : point_of_sel(BOOT_SEL)]);
  lx_tb_served_t served[$];

  assign sel_code = sel_now;

  initial error_count = 0;

  function automatic real now_ps();
    return $realtime / 1ps;
  endfunction

  function automatic void report(string message);
    error_count++;
    $display("%%Error: %0t %s: %s", $realtime, NAME, message);
  endfunction

  function automatic real period_of_sel(logic [7:0] code);
    int point;
    point = point_of_sel(code);
    return (point < 0) ? 0.0 : real'(CLK_PERIOD_PS[point]);
  endfunction

  // Answer of every later request without a planned answer, delay_ns being the lock time
  function automatic void set_default(lx_tb_answer_e kind, real delay_ns);
    default_plan = '{kind: kind, delay_ns: delay_ns, late: 1'b0};
  endfunction

  // Answer of the next request without a planned answer, in order
  function automatic void push_answer(lx_tb_answer_e kind, real delay_ns, bit late = 1'b0);
    plans.push_back('{kind: kind, delay_ns: delay_ns, late: late});
  endfunction

  function automatic void set_late_hold(real hold_ns);
    late_hold_ns = hold_ns;
  endfunction

  // Time from the fall of the request to the release of the answer
  function automatic void set_release(real delay_ns);
    release_ns = delay_ns;
  endfunction

  // Clock the system restores before reset is released, effective next period
  function automatic void set_boot(logic [7:0] code);
    if (period_of_sel(code) == 0.0) report($sformatf("unknown boot select code 0x%02h", code));
    else begin
      sel_now   = code;
      period_ps = period_of_sel(code);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------
  function automatic int request_count();
    return served.size();
  endfunction

  function automatic int answer_count(lx_tb_answer_e kind);
    int count;
    count = 0;
    foreach (served[i]) if (served[i].answer_ps >= 0.0 && served[i].kind == kind) count++;
    return count;
  endfunction

  // Time from request to answer that falls inside a window, ns
  function automatic real busy_ns(real start_ns, real stop_ns);
    real total;
    real first;
    real last;
    total = 0.0;
    foreach (served[i]) begin
      if (served[i].answer_ps < 0.0) continue;
      first = (served[i].request_ps > start_ns * 1000.0) ? served[i].request_ps : start_ns * 1000.0;
      last = (served[i].answer_ps < stop_ns * 1000.0) ? served[i].answer_ps : stop_ns * 1000.0;
      if (last > first) total += (last - first) / 1000.0;
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Clock source
  // ---------------------------------------------------------------------------
  // The period is taken at each rising edge, so every period between two
  // rising edges belongs to exactly one select code.
  initial begin
    real half_ps;
    clk = 1'b0;
    #(period_ps / 2.0 * 1ps);
    forever begin
      half_ps = period_ps / 2.0;
      clk     = 1'b1;
      #(half_ps * 1ps);
      clk = 1'b0;
      #(half_ps * 1ps);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  task automatic serve();
    lx_tb_plan_t   plan;
    lx_tb_served_t entry;
    bit            withdrawn;

    plan  = (plans.size() > 0) ? plans.pop_front() : default_plan;
    entry = '{request_ps: now_ps(), answer_ps: -1.0, kind: plan.kind, code: sel};
    if (period_of_sel(sel) == 0.0) begin
      report($sformatf("unknown select code 0x%02h, answered with nack", sel));
      plan.kind  = ANSWER_NACK;
      entry.kind = ANSWER_NACK;
    end
    served.push_back(entry);

    if (plan.kind == ANSWER_NONE) begin
      wait (req !== 1'b1);
      return;
    end

    withdrawn = 1'b0;
    if (plan.late) begin
      #(plan.delay_ns * 1ns);
    end else begin
      fork
        #(plan.delay_ns * 1ns);
        begin
          wait (req !== 1'b1);
          withdrawn = 1'b1;
        end
      join_any
      disable fork;
    end
    if (withdrawn) return;

    // The new period starts at the next rising edge, and the acknowledge
    // rises with that edge, so the clock is stable when the requester first
    // samples it. The nonblocking assignment keeps the edge itself from
    // sampling it.
    if (plan.kind == ANSWER_ACK) begin
      sel_now   = entry.code;
      period_ps = period_of_sel(entry.code);
      @(posedge clk);
      ack <= 1'b1;
    end else begin
      nack = 1'b1;
    end
    served[served.size()-1].answer_ps = now_ps();

    // A late answer finds the request already low, so it is held long enough
    // for the requester's synchronizer and then released.
    if (req !== 1'b1) #(late_hold_ns * 1ns);
    else wait (req !== 1'b1);
    #(release_ns * 1ns);
    ack <= 1'b0;
    nack = 1'b0;
  endtask

  initial begin
    ack <= 1'b0;
    nack = 1'b0;
    forever begin
      wait (req === 1'b1);
      serve();
    end
  end

  // ---------------------------------------------------------------------------
  // Request stability
  // ---------------------------------------------------------------------------
  logic       req_sampled;
  logic [7:0] sel_sampled;

  always @(posedge clk) begin
    if (req_sampled === 1'b1 && req === 1'b1 && !ack && !nack && sel !== sel_sampled)
      report($sformatf("select changed from 0x%02h to 0x%02h while requested", sel_sampled, sel));
    req_sampled <= req;
    sel_sampled <= sel;
  end

endmodule

// verilator lint_on ZERODLY
