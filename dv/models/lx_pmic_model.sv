// =============================================================================
// lx_pmic_model.sv : four-phase PMIC model
// =============================================================================

// Delays come from settings and can be zero
// verilator lint_off ZERODLY

module lx_pmic_model
  import lx_pkg::*;
  import lx_tb_points_pkg::*;
#(
    parameter string       NAME      = "pmic",
    parameter logic  [7:0] BOOT_CODE = PMIC_CODE[0]
) (
    input  logic              clk,
    input  logic              req,
    input  logic        [7:0] vsel,
    output logic              ack,
    output logic              nack,
    output logic        [7:0] vcode,
    output int unsigned       error_count
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Defaults sit in the declarations, so a testbench may change them at time zero
  lx_tb_plan_t         default_plan = '{kind: ANSWER_ACK, delay_ns: 2000.0, late: 1'b0};
  lx_tb_plan_t         plans                                                            [$];
  real                 release_ns = 5.0;
  real                 late_hold_ns = 200.0;
  bit                  clock_check = 1'b1;
  logic          [7:0] code_now = BOOT_CODE;
  lx_tb_served_t       served                                                           [$];

  assign vcode = code_now;

  initial error_count = 0;

  function automatic real now_ps();
    return $realtime / 1ps;
  endfunction

  function automatic void report(string message);
    error_count++;
    $display("%%Error: %0t %s: %s", $realtime, NAME, message);
  endfunction

  // Answer of every later request without a planned answer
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

  function automatic void set_clock_check(bit enable);
    clock_check = enable;
  endfunction

  // Voltage the system restores before reset is released
  function automatic void set_boot(logic [7:0] code);
    code_now = code;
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
  // Handshake
  // ---------------------------------------------------------------------------
  task automatic serve();
    lx_tb_plan_t   plan;
    lx_tb_served_t entry;
    bit            withdrawn;

    plan  = (plans.size() > 0) ? plans.pop_front() : default_plan;
    entry = '{request_ps: now_ps(), answer_ps: -1.0, kind: plan.kind, code: vsel};
    served.push_back(entry);
    if (point_of_code(vsel) < 0) report($sformatf("unknown voltage code 0x%02h", vsel));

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

    if (plan.kind == ANSWER_ACK) begin
      code_now = entry.code;
      ack      = 1'b1;
    end else begin
      nack = 1'b1;
    end
    served[served.size()-1].answer_ps = now_ps();

    // A late answer finds the request already low, so it is held long enough
    // for the requester's synchronizer and then released.
    if (req !== 1'b1) #(late_hold_ns * 1ns);
    else wait (req !== 1'b1);
    #(release_ns * 1ns);
    ack  = 1'b0;
    nack = 1'b0;
  endtask

  initial begin
    ack  = 1'b0;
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
  logic [7:0] vsel_sampled;

  always @(posedge clk) begin
    if (req_sampled === 1'b1 && req === 1'b1 && !ack && !nack && vsel !== vsel_sampled)
      report($sformatf("code changed from 0x%02h to 0x%02h while requested", vsel_sampled, vsel));
    req_sampled  <= req;
    vsel_sampled <= vsel;
  end

  // ---------------------------------------------------------------------------
  // Clock against voltage
  // ---------------------------------------------------------------------------
  real last_edge_ps;
  bit  over_speed;

  initial begin
    last_edge_ps = -1.0;
    over_speed   = 1'b0;
  end

  always @(posedge clk) begin
    real period_ps;
    int  limit_mhz;
    if (last_edge_ps >= 0.0 && clock_check) begin
      period_ps = now_ps() - last_edge_ps;
      limit_mhz = max_mhz_of_code(code_now);
      if (limit_mhz == 0 || period_ps < 1.0e6 / limit_mhz * (1.0 - PERIOD_TOLERANCE)) begin
        if (!over_speed)
          report($sformatf(
                 "clock period %0.0f ps too fast for voltage code 0x%02h (limit %0d MHz)",
                 period_ps,
                 code_now,
                 limit_mhz
                 ));
        over_speed = 1'b1;
      end else begin
        over_speed = 1'b0;
      end
    end
    last_edge_ps = now_ps();
  end

endmodule

// verilator lint_on ZERODLY
