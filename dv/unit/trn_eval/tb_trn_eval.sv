// =============================================================================
// tb_trn_eval.sv : unit testbench of the engine's evaluator
// =============================================================================

module tb_trn_eval;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  localparam int SEED = 31;
  localparam int RESET_SETTLE = 3;
  localparam int JUDGE_DELAY = 3;
  localparam int STEP_DELAY = 4;
  localparam int WIDTH_MAX = 255;
  localparam int CODE_MAX = 255;
  localparam int COUNT_MAX = 15;
  localparam int RANDOM_SWEEPS = 300;
  localparam int RANDOM_STEPS = 20000;
  localparam int DRAIN_LIMIT = 40;

  logic clk;
  logic rst_in_n;
  int   errors;
  int   passed;

  lx_trn_cfg_if cfg ();
  lx_trn_cmp_if cmp ();
  lx_trn_eval_if eval ();

  lx_trn_eval dut (
      .clk     (clk),
      .rst_in_n(rst_in_n),
      .cfg     (cfg),
      .cmp     (cmp),
      .eval    (eval)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void finish_test();
    $display("trn_eval: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "trn_eval failed");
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
  // Reference model
  // ---------------------------------------------------------------------------
  // The model watches the compare bus and judges every burst itself. A code's
  // verdict is due JUDGE_DELAY cycles after its last burst. A clear drops the
  // bursts of the two cycles before it, and the unit's reset those of its own
  // cycle as well. The best run is worked out again from the list of tested
  // codes since the last clear.
  typedef struct {
    int                 at;
    bit [NUM_LANES-1:0] tested;
    bit [NUM_LANES-1:0] verdict;
    int                 code[NUM_LANES];
  } verdict_t;

  typedef struct {
    int at;
    int step[NUM_LANES];
  } step_t;

  typedef struct {
    int first;
    int last;
    int centre;
    int width;
  } run_t;

  verdict_t verdicts         [        $];
  step_t    steps            [        $];
  int       burst_count      [NUM_LANES];
  int       history_code     [NUM_LANES] [$];
  bit       history_pass     [NUM_LANES] [$];
  int       now;
  bit       rst_last;

  // Statistics
  int       count_codes;
  int       count_sweeps;
  int       count_steps;
  int       count_dropped;
  int       count_ties;
  int       count_clamp_high;
  int       count_clamp_low;
  int       count_empty;

  function automatic int needed_passes();
    int repeats;
    int passes;
    repeats = (cfg.trn.repeats == 0) ? 1 : int'(cfg.trn.repeats);
    passes  = (cfg.trn.passes == 0) ? 1 : int'(cfg.trn.passes);
    return (passes > repeats) ? repeats : passes;
  endfunction

  run_t model_run[NUM_LANES];

  function automatic run_t best_run(input int lane);
    run_t best;
    int   start;
    int   length;
    best   = '{0, 0, 0, 0};
    start  = 0;
    length = 0;
    for (int i = 0; i < history_code[lane].size(); i++) begin
      if (!history_pass[lane][i]) begin
        length = 0;
        continue;
      end
      if (length == 0) start = history_code[lane][i];
      length++;
      if (length > best.width) begin
        best.first = start;
        best.last  = history_code[lane][i];
        best.width = length;
      end
    end
    best.centre = (best.first + best.last) / 2;
    if (best.width > WIDTH_MAX) best.width = WIDTH_MAX;
    return best;
  endfunction

  // Arithmetic shift as a floor division
  function automatic int model_step(input int count, input int baseline, input int gain,
                                    input int shift, input int clamp);
    longint product;
    longint divisor;
    longint quotient;
    product = longint'(count - baseline) * longint'(gain);
    divisor = longint'(1) << shift;
    if (product >= 0) quotient = product / divisor;
    else quotient = -((-product + divisor - 1) / divisor);
    if (quotient > clamp) return clamp;
    if (quotient < -clamp) return -clamp;
    return int'(quotient);
  endfunction

  function automatic void forget_sweep();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      history_code[lane].delete();
      history_pass[lane].delete();
      burst_count[lane] = 0;
      model_run[lane]   = '{0, 0, 0, 0};
    end
  endfunction

  // A passing code whose open run comes level with the best run keeps the
  // best run
  function automatic void add_code(input int lane, input int code, input bit pass);
    int length;
    history_code[lane].push_back(code);
    history_pass[lane].push_back(pass);
    length = 0;
    for (int i = history_pass[lane].size() - 1; i >= 0 && history_pass[lane][i]; i--) length++;
    if (pass && length == model_run[lane].width && length != history_pass[lane].size())
      count_ties++;
    model_run[lane] = best_run(lane);
  endfunction

  task automatic check_outputs();
    verdict_t item;
    step_t    step_item;
    run_t     want;

    if (eval.code_valid) begin
      if (verdicts.size() == 0 || verdicts[0].at != now - JUDGE_DELAY) begin
        fail("code verdict with no code judged");
      end else begin
        item = verdicts.pop_front();
        `FAIL_IF(eval.code_pass != item.verdict, $sformatf(
                 "code %0d/%0d verdict %b, expected %b",
                 item.code[0],
                 item.code[1],
                 eval.code_pass,
                 item.verdict
                 ))
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (item.tested[lane]) add_code(lane, item.code[lane], item.verdict[lane]);
        end
        count_codes++;
      end
    end else if (verdicts.size() != 0 && verdicts[0].at == now - JUDGE_DELAY) begin
      fail($sformatf("no verdict for code %0d/%0d", verdicts[0].code[0], verdicts[0].code[1]));
      void'(verdicts.pop_front());
    end
    `FAIL_IF(eval.code_pass != '0 && !eval.code_valid, "code pass without a verdict")

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      want = model_run[lane];
      `FAIL_IF(
          eval.run[lane].first != want.first || eval.run[lane].last != want.last
               || eval.run[lane].centre != want.centre || eval.run[lane].width != want.width,
          $sformatf(
          "lane %0d run %0d..%0d centre %0d width %0d, expected %0d..%0d %0d %0d",
          lane,
          eval.run[lane].first,
          eval.run[lane].last,
          eval.run[lane].centre,
          eval.run[lane].width,
          want.first,
          want.last,
          want.centre,
          want.width
          ))
    end

    if (eval.step_valid) begin
      if (steps.size() == 0 || steps[0].at != now - STEP_DELAY) begin
        fail("tracking step with no request");
      end else begin
        step_item = steps.pop_front();
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          `FAIL_IF($signed(eval.step[lane]) != step_item.step[lane], $sformatf(
                   "lane %0d step %0d, expected %0d",
                   lane,
                   $signed(
                       eval.step[lane]
                   ),
                   step_item.step[lane]
                   ))
        end
        count_steps++;
      end
    end else if (steps.size() != 0 && steps[0].at == now - STEP_DELAY) begin
      fail("no tracking step for a request");
      void'(steps.pop_front());
    end
  endtask

  task automatic drop_in_flight(input int oldest);
    while (verdicts.size() != 0 && verdicts[verdicts.size()-1].at >= oldest) begin
      void'(verdicts.pop_back());
      count_dropped++;
    end
  endtask

  task automatic take_inputs(input bit unit_low);
    verdict_t item;
    step_t    step_item;
    bit       ok;

    if (eval.clear || unit_low) begin
      forget_sweep();
      drop_in_flight(now - 2);
    end
    if (unit_low) begin
      while (steps.size() != 0 && steps[steps.size()-1].at >= now - 3) void'(steps.pop_back());
    end

    if (cmp.valid && !unit_low) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        ok = cmp.timely && (((cmp.data[lane] ^ cmp.expected[lane]) & cmp.care[lane]) == '0);
        if (cmp.first) burst_count[lane] = 0;
        if (ok && burst_count[lane] < COUNT_MAX) burst_count[lane]++;
      end
      if (cmp.last) begin
        item.at = now;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          item.tested[lane]  = cmp.lane_mask[lane];
          item.verdict[lane] = cmp.lane_mask[lane] && burst_count[lane] >= needed_passes();
          item.code[lane]    = int'(cmp.code[lane]);
        end
        verdicts.push_back(item);
      end
    end

    if (eval.step_req && !unit_low) begin
      step_item.at = now;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        step_item.step[lane] = model_step(
            int'(eval.count[lane]),
            int'(eval.baseline[lane]),
            int'(cfg.trn.gain),
            int'(cfg.trn.shift),
            int'(cfg.trn.clamp)
        );
        if (step_item.step[lane] != 0 && step_item.step[lane] == int'(cfg.trn.clamp))
          count_clamp_high++;
        if (step_item.step[lane] != 0 && step_item.step[lane] == -int'(cfg.trn.clamp))
          count_clamp_low++;
      end
      steps.push_back(step_item);
    end
  endtask

  // The unit registers its reset once, so it is low in the cycle after a low
  // rst_in_n
  always @(negedge clk) begin
    bit unit_low;
    now++;
    unit_low = !rst_last;
    rst_last = rst_in_n;
    if (now > RESET_SETTLE) begin
      check_outputs();
      take_inputs(unit_low);
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  typedef enum int {
    CARE_ALL,
    CARE_ECHO,
    CARE_RANDOM
  } care_e;

  care_e care_kind;
  int    gap_max;

  function automatic logic [BURST_W-1:0] random_burst();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [BURST_W-1:0] pick_care();
    logic [BURST_W-1:0] care;
    case (care_kind)
      CARE_ALL:  care = '1;
      CARE_ECHO: care = BURST_W'(6'h3f);
      default: begin
        care                            = random_burst();
        care[$urandom_range(BURST_W-1)] = 1'b1;
      end
    endcase
    return care;
  endfunction

  // One burst. A lane's data differs from the expected data outside its care
  // bits always, and inside them when it is not to match.
  task automatic send_burst(input bit first, input bit last, input bit timely,
                            input logic [NUM_LANES-1:0] lane_mask, input int code[NUM_LANES],
                            input bit [NUM_LANES-1:0] match);
    logic [BURST_W-1:0] care;
    logic [BURST_W-1:0] expected;
    logic [BURST_W-1:0] noise;
    int                 bit_index;

    repeat ($urandom_range(
        gap_max
    )) begin
      @(posedge clk);
      cmp.valid <= 1'b0;
    end
    @(posedge clk);
    cmp.valid     <= 1'b1;
    cmp.first     <= first;
    cmp.last      <= last;
    cmp.timely    <= timely;
    cmp.lane_mask <= lane_mask;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      care     = pick_care();
      expected = random_burst();
      noise    = random_burst() & ~care;
      if (!match[lane]) begin
        do bit_index = $urandom_range(BURST_W - 1); while (!care[bit_index]);
        noise[bit_index] = 1'b1;
      end
      cmp.code[lane]     <= CODE_W'(code[lane]);
      cmp.expected[lane] <= expected;
      cmp.care[lane]     <= care;
      cmp.data[lane]     <= expected ^ noise;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      cmp.valid     <= 1'b0;
      eval.clear    <= 1'b0;
      eval.step_req <= 1'b0;
    end
  endtask

  task automatic clear_sweep();
    @(posedge clk);
    cmp.valid     <= 1'b0;
    eval.clear    <= 1'b1;
    eval.step_req <= 1'b0;
    @(posedge clk);
    eval.clear <= 1'b0;
  endtask

  // One code: REPEATS bursts, of which the given number pass on each lane.
  // Failing bursts fail on data or, now and then, on time for both lanes.
  task automatic send_code(input int code[NUM_LANES], input logic [NUM_LANES-1:0] lane_mask,
                           input int good[NUM_LANES]);
    int                 repeats;
    bit                 late;
    bit [NUM_LANES-1:0] match;
    int                 left    [NUM_LANES];

    repeats = (cfg.trn.repeats == 0) ? 1 : int'(cfg.trn.repeats);
    for (int lane = 0; lane < NUM_LANES; lane++) left[lane] = good[lane];
    for (int r = 0; r < repeats; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        // Passing bursts go where they must to reach their count
        if (left[lane] >= repeats - r) match[lane] = 1'b1;
        else if (left[lane] == 0) match[lane] = 1'b0;
        else match[lane] = $urandom_range(1) == 1;
        if (match[lane]) left[lane]--;
      end
      late = (match == '0) && $urandom_range(3) == 0;
      if (late) match = ~match;
      send_burst(r == 0, r == repeats - 1, !late, lane_mask, code, match);
    end
  endtask

  // Passing bursts that make a code pass or fail on a lane, near the edge
  function automatic int good_bursts(input bit pass);
    int repeats;
    int need;
    repeats = (cfg.trn.repeats == 0) ? 1 : int'(cfg.trn.repeats);
    need    = needed_passes();
    if (pass) return $urandom_range(repeats, need);
    return (need == 0) ? 0 : $urandom_range(need - 1, (need > 2) ? need - 2 : 0);
  endfunction

  // Waits until every verdict is out
  task automatic drain();
    int cycles;
    cycles = 0;
    idle(1);
    while (verdicts.size() != 0 && cycles < DRAIN_LIMIT) begin
      idle(1);
      cycles++;
    end
    idle(2);
    `FAIL_IF(verdicts.size() != 0, "verdicts still due after the sweep")
  endtask

  task automatic set_repeats(input int repeats, input int passes);
    @(posedge clk);
    cfg.trn.repeats <= REPEAT_W'(repeats);
    cfg.trn.passes  <= REPEAT_W'(passes);
    @(posedge clk);
  endtask

  task automatic expect_run(input int lane, input int first, input int last, input int centre,
                            input int width, input string what);
    bit bad;
    bad = eval.run[lane].first != first || eval.run[lane].last != last
        || eval.run[lane].centre != centre || eval.run[lane].width != width;
    `FAIL_IF(bad, $sformatf(
                      "%s lane %0d: run %0d..%0d centre %0d width %0d, expected %0d..%0d %0d %0d",
                      what, lane, eval.run[lane].first, eval.run[lane].last, eval.run[lane].centre,
                      eval.run[lane].width, first, last, centre, width))
  endtask

  // A sweep with the same codes on both lanes, each lane passing where its
  // pattern holds a 1 (pattern index i is code first + i * step)
  task automatic sweep_pattern(input int first, input int step, input string pattern[NUM_LANES]);
    int code[NUM_LANES];
    int good[NUM_LANES];
    clear_sweep();
    for (int i = 0; i < pattern[0].len(); i++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        code[lane] = first + i * step;
        good[lane] = good_bursts(pattern[lane][i] == "1");
      end
      send_code(code, '1, good);
    end
    drain();
    count_sweeps++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed sweeps
  // ---------------------------------------------------------------------------
  task automatic directed_sweeps();
    string pattern[NUM_LANES];
    int    code   [NUM_LANES];
    int    good   [NUM_LANES];

    set_repeats(4, 3);

    // Several runs, the longest in the middle, and two equal runs on lane 1
    pattern[0] = "1101110100111101";
    pattern[1] = "0111110011111000";
    sweep_pattern(0, 1, pattern);
    expect_run(0, 10, 13, 11, 4, "several runs");
    expect_run(1, 1, 5, 3, 5, "equal runs");

    // Step of three, a run touching the sweep's end, and equal runs at both
    // ends on lane 1
    pattern[0] = "110111110000000111111";
    pattern[1] = "111100000000000001111";
    sweep_pattern(20, 3, pattern);
    expect_run(0, 65, 80, 72, 6, "run at the end");
    expect_run(1, 20, 29, 24, 4, "equal runs at both ends");

    // No passing code, and a single one
    pattern[0] = "000000000";
    pattern[1] = "000010000";
    sweep_pattern(100, 2, pattern);
    expect_run(0, 0, 0, 0, 0, "no passing code");
    expect_run(1, 108, 108, 108, 1, "single code");
    count_empty++;

    // Every code of the range, and a break at 128
    pattern[0] = {256{"1"}};
    pattern[1] = {{128{"1"}}, "0", {127{"1"}}};
    sweep_pattern(0, 1, pattern);
    expect_run(0, 0, 255, 127, 255, "full range");
    expect_run(1, 0, 127, 63, 128, "break at 128");

    // Step of 15 up to the top code
    pattern[0] = "00111111111111111";
    pattern[1] = "01111111100000000";
    sweep_pattern(15, 15, pattern);
    expect_run(0, 45, 255, 150, 15, "step of 15");
    expect_run(1, 30, 135, 82, 8, "step of 15 from the start");

    // Passes needed: exactly PASSES of REPEATS, zero taken as one, and more
    // than REPEATS taken as REPEATS
    set_repeats(4, 3);
    clear_sweep();
    code = '{50, 50};
    good = '{3, 2};
    send_code(code, '1, good);
    drain();
    expect_run(0, 50, 50, 50, 1, "three of four");
    expect_run(1, 0, 0, 0, 0, "two of four");

    set_repeats(4, 0);
    clear_sweep();
    good = '{1, 0};
    send_code(code, '1, good);
    drain();
    expect_run(0, 50, 50, 50, 1, "passes zero, one burst");
    expect_run(1, 0, 0, 0, 0, "passes zero, no burst");

    set_repeats(4, 9);
    clear_sweep();
    good = '{4, 3};
    send_code(code, '1, good);
    drain();
    expect_run(0, 50, 50, 50, 1, "passes above repeats, all");
    expect_run(1, 0, 0, 0, 0, "passes above repeats, one short");

    set_repeats(0, 0);
    clear_sweep();
    good = '{1, 0};
    send_code(code, '1, good);
    drain();
    expect_run(0, 50, 50, 50, 1, "repeats zero, passing");
    expect_run(1, 0, 0, 0, 0, "repeats zero, failing");

    // A late burst fails both lanes even with its data right
    set_repeats(1, 1);
    clear_sweep();
    send_burst(1'b1, 1'b1, 1'b0, '1, code, '1);
    drain();
    expect_run(0, 0, 0, 0, 0, "late burst");
    expect_run(1, 0, 0, 0, 0, "late burst");

    // Echo compare on six care bits, noise elsewhere
    care_kind = CARE_ECHO;
    set_repeats(2, 2);
    pattern[0] = "0111";
    pattern[1] = "1101";
    sweep_pattern(7, 1, pattern);
    expect_run(0, 8, 10, 9, 3, "echo bits");
    expect_run(1, 7, 8, 7, 2, "echo bits");
    care_kind = CARE_ALL;
  endtask

  // Tracking sweeps: lane l takes code s + i, and a position outside the
  // kind's range is not tested on that lane
  task automatic track_sweep(input int centre[NUM_LANES], input int span, input int low,
                             input int high, input string pattern[NUM_LANES]);
    int                   code      [NUM_LANES];
    int                   good      [NUM_LANES];
    logic [NUM_LANES-1:0] lane_mask;
    clear_sweep();
    for (int i = -span; i <= span; i++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        code[lane]      = centre[lane] + i;
        lane_mask[lane] = code[lane] >= low && code[lane] <= high;
        good[lane]      = good_bursts(pattern[lane][i+span] == "1");
        if (!lane_mask[lane]) code[lane] = 0;
      end
      send_code(code, lane_mask, good);
    end
    drain();
    count_sweeps++;
  endtask

  task automatic directed_tracking();
    int    centre [NUM_LANES];
    string pattern[NUM_LANES];

    set_repeats(3, 2);

    // Lane 0 near code 0: positions -4 and -3 are not tested, and a failure
    // there must not break the run that reaches the range's end
    centre     = '{2, 100};
    pattern[0] = "001111000";
    pattern[1] = "011100111";
    track_sweep(centre, 4, 0, CODE_MAX, pattern);
    expect_run(0, 0, 3, 1, 4, "tracking at code 0");
    expect_run(1, 97, 99, 98, 3, "tracking, first of two runs");

    // Lane 1 near the range's top
    centre     = '{60, 253};
    pattern[0] = "000011111";
    pattern[1] = "000001111";
    track_sweep(centre, 4, 10, CODE_MAX, pattern);
    expect_run(0, 60, 64, 62, 5, "tracking up to the end");
    expect_run(1, 254, 255, 254, 2, "tracking at code 255");

    // Lane 0 passes only where it is not tested
    centre     = '{12, 40};
    pattern[0] = "111000000";
    pattern[1] = "111111111";
    track_sweep(centre, 4, 11, 50, pattern);
    expect_run(0, 0, 0, 0, 0, "tracking with no tested passing code");
    expect_run(1, 36, 44, 40, 9, "tracking, all passing");
    count_empty++;

    // A code not tested in the middle of a sweep neither ends nor extends a
    // run: lane 0 skips code 83 inside a run, lane 1 skips code 85 after a
    // failing code
    clear_sweep();
    for (int code_at = 80; code_at <= 88; code_at++) begin
      int                   code      [NUM_LANES];
      int                   good      [NUM_LANES];
      logic [NUM_LANES-1:0] lane_mask;
      code      = '{code_at, code_at};
      lane_mask = {code_at != 85, code_at != 83};
      good[0]   = good_bursts(code_at >= 81 && code_at <= 86);
      good[1]   = good_bursts(code_at != 84);
      send_code(code, lane_mask, good);
    end
    drain();
    expect_run(0, 81, 86, 83, 5, "run across an untested code");
    expect_run(1, 80, 83, 81, 4, "untested code after a failure");
  endtask

  // ---------------------------------------------------------------------------
  // Clear and reset in mid-operation
  // ---------------------------------------------------------------------------
  task automatic directed_flush();
    string pattern[NUM_LANES];
    int    code   [NUM_LANES];
    int    good   [NUM_LANES];

    set_repeats(2, 2);
    gap_max = 0;

    // A clear one or two cycles after a code's last burst drops that code,
    // and one three cycles after comes once its verdict is out
    for (int delay = 0; delay < 3; delay++) begin
      clear_sweep();
      code = '{30, 31};
      good = '{2, 2};
      send_code(code, '1, good);
      repeat (delay) idle(1);
      clear_sweep();
      code = '{40, 41};
      good = '{2, 0};
      send_code(code, '1, good);
      drain();
      expect_run(0, 40, 40, 40, 1, $sformatf("clear %0d cycles after a code", delay));
      expect_run(1, 0, 0, 0, 0, $sformatf("clear %0d cycles after a code", delay));
    end

    // Reset in the middle of a sweep, then a new sweep
    pattern[0] = "1111111111";
    pattern[1] = "1111111111";
    clear_sweep();
    for (int i = 0; i < 5; i++) begin
      code = '{i, i};
      good = '{2, 2};
      send_code(code, '1, good);
    end
    @(posedge clk);
    cmp.valid <= 1'b0;
    rst_in_n  <= 1'b0;
    repeat (2) @(posedge clk);
    rst_in_n <= 1'b1;
    idle(4);
    expect_run(0, 0, 0, 0, 0, "after reset");
    expect_run(1, 0, 0, 0, 0, "after reset");
    pattern[0] = "0110";
    pattern[1] = "1100";
    sweep_pattern(70, 1, pattern);
    expect_run(0, 71, 72, 71, 2, "sweep after reset");
    expect_run(1, 70, 71, 70, 2, "sweep after reset");
    gap_max = 2;
  endtask

  // ---------------------------------------------------------------------------
  // Random sweeps
  // ---------------------------------------------------------------------------
  task automatic random_sweeps();
    int                   first;
    int                   last;
    int                   step;
    int                   code      [NUM_LANES];
    int                   good      [NUM_LANES];
    bit                   pass      [NUM_LANES];
    int                   left      [NUM_LANES];
    logic [NUM_LANES-1:0] lane_mask;
    bit                   tracking;
    int                   centre    [NUM_LANES];
    int                   span;

    for (int sweep = 0; sweep < RANDOM_SWEEPS; sweep++) begin
      set_repeats($urandom_range(6), $urandom_range(7));
      care_kind = care_e'($urandom_range(2));
      gap_max   = $urandom_range(3);
      tracking  = $urandom_range(3) == 0;
      first     = $urandom_range(CODE_MAX);
      last      = $urandom_range(CODE_MAX, first);
      step      = ($urandom_range(1) == 0) ? 1 : $urandom_range(15, 1);
      span      = $urandom_range(8, 1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        centre[lane] = $urandom_range(last, first);
        pass[lane]   = 1'b0;
        left[lane]   = 0;
      end

      clear_sweep();
      for (int i = 0; tracking ? (i <= 2 * span) : (first + i * step <= last); i++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          // Runs of random length, passing or failing
          if (left[lane] == 0) begin
            pass[lane] = !pass[lane];
            left[lane] = ($urandom_range(3) == 0) ? $urandom_range(40, 1) : $urandom_range(6, 1);
          end
          left[lane]--;
          good[lane] = good_bursts(pass[lane]);
          if (tracking) begin
            code[lane]      = centre[lane] - span + i;
            lane_mask[lane] = code[lane] >= first && code[lane] <= last;
            if (!lane_mask[lane]) code[lane] = $urandom_range(CODE_MAX);
          end else begin
            code[lane]      = first + i * step;
            lane_mask[lane] = 1'b1;
          end
        end
        send_code(code, lane_mask, good);

        // Now and then a clear in the middle of a sweep
        if ($urandom_range(199) == 0) clear_sweep();
      end
      drain();
      count_sweeps++;
    end
    care_kind = CARE_ALL;
  endtask

  // ---------------------------------------------------------------------------
  // Tracking step
  // ---------------------------------------------------------------------------
  task automatic request_step(input int count[NUM_LANES], input int baseline[NUM_LANES],
                              input int gain, input int shift, input int clamp);
    @(posedge clk);
    cmp.valid     <= 1'b0;
    eval.clear    <= 1'b0;
    eval.step_req <= 1'b1;
    cfg.trn.gain  <= GAIN_W'(gain);
    cfg.trn.shift <= SHIFT_W'(shift);
    cfg.trn.clamp <= CLAMP_W'(clamp);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      eval.count[lane]    <= OSC_W'(count[lane]);
      eval.baseline[lane] <= OSC_W'(baseline[lane]);
    end
  endtask

  // Directed steps, each with its value worked by hand: count, baseline,
  // gain, shift, clamp and the step
  typedef struct {
    int count;
    int baseline;
    int gain;
    int shift;
    int clamp;
    int step;
  } step_case_t;

  localparam int NUM_STEP_CASES = 26;

  step_case_t step_cases[NUM_STEP_CASES];

  task automatic directed_steps();
    int count   [NUM_LANES];
    int baseline[NUM_LANES];
    step_cases = '{
        '{1000, 1000, 5, 0, 10, 0},
        '{1010, 1000, 1, 0, 20, 10},
        '{1010, 1000, 1, 0, 10, 10},
        '{1011, 1000, 1, 0, 10, 10},
        '{1009, 1000, 1, 0, 10, 9},
        '{990, 1000, 1, 0, 10, -10},
        '{989, 1000, 1, 0, 10, -10},
        '{991, 1000, 1, 0, 10, -9},
        '{1000, 1003, 1, 1, 50, -2},
        '{1003, 1000, 1, 1, 50, 1},
        '{65535, 0, 32767, 0, 127, 127},
        '{0, 65535, 32767, 0, 127, -127},
        '{0, 65535, -32768, 0, 127, 127},
        '{65535, 0, -32768, 31, 127, -1},
        '{65535, 0, 32767, 31, 127, 0},
        '{1100, 1000, 3, 2, 127, 75},
        '{1100, 1000, -3, 2, 127, -75},
        '{1100, 1000, 3, 2, 0, 0},
        '{1043, 1000, 3, 0, 127, 127},
        '{1042, 1000, 3, 0, 127, 126},
        '{1040, 1000, 5, 2, 50, 50},
        '{1040, 1000, 5, 2, 49, 49},
        '{960, 1000, 5, 2, 50, -50},
        '{960, 1000, 5, 2, 49, -49},
        '{960, 1000, 5, 2, 51, -50},
        '{1, 0, 1, 1, 127, 0}
    };
    for (int i = 0; i < NUM_STEP_CASES; i++) begin
      // Lane 1 takes the same case with count and baseline swapped, which
      // negates the step before the shift
      count    = '{step_cases[i].count, step_cases[i].baseline};
      baseline = '{step_cases[i].baseline, step_cases[i].count};
      request_step(count, baseline, step_cases[i].gain, step_cases[i].shift, step_cases[i].clamp);
      idle(1);
      repeat (STEP_DELAY) @(negedge clk);
      `FAIL_IF(!eval.step_valid || $signed(eval.step[0]) != step_cases[i].step, $sformatf(
               "step case %0d: %0d valid %0d, worked %0d",
               i,
               $signed(
                   eval.step[0]
               ),
               eval.step_valid,
               step_cases[i].step
               ))
    end
  endtask

  task automatic random_steps();
    int count   [NUM_LANES];
    int baseline[NUM_LANES];
    int gain;
    for (int i = 0; i < RANDOM_STEPS; i++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        baseline[lane] = $urandom_range(65535);
        // Mostly near the baseline, now and then anywhere
        if ($urandom_range(3) == 0) count[lane] = $urandom_range(65535);
        else begin
          count[lane] = baseline[lane] + $urandom_range(512) - 256;
          if (count[lane] < 0) count[lane] = 0;
          if (count[lane] > 65535) count[lane] = 65535;
        end
      end
      gain = ($urandom_range(3) == 0) ? int'($signed(16'($urandom))) : $urandom_range(512) - 256;
      request_step(count, baseline, gain, $urandom_range(31), $urandom_range(127));
      if ($urandom_range(1) == 0) idle($urandom_range(5));
    end
    idle(STEP_DELAY + 2);
    `FAIL_IF(steps.size() != 0, "tracking steps still due")
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  task automatic require(input int count, input string what);
    `FAIL_IF(count == 0, $sformatf("no %s seen", what))
    $display("  %-40s %0d", what, count);
  endtask

  initial begin
    void'($urandom(SEED));
    errors           = 0;
    passed           = 0;
    now              = 0;
    rst_last         = 1'b0;
    count_codes      = 0;
    count_sweeps     = 0;
    count_steps      = 0;
    count_dropped    = 0;
    count_ties       = 0;
    count_clamp_high = 0;
    count_clamp_low  = 0;
    count_empty      = 0;
    care_kind        = CARE_ALL;
    gap_max          = 2;
    forget_sweep();

    cfg.trn         = '0;
    cfg.trn.repeats = REPEAT_RESET;
    cfg.trn.passes  = PASSES_RESET;
    cmp.valid       = 1'b0;
    cmp.first       = 1'b0;
    cmp.last        = 1'b0;
    cmp.timely      = 1'b0;
    cmp.lane_mask   = '0;
    cmp.code        = '0;
    cmp.data        = '0;
    cmp.expected    = '0;
    cmp.care        = '0;
    eval.clear      = 1'b0;
    eval.step_req   = 1'b0;
    eval.count      = '0;
    eval.baseline   = '0;
    rst_in_n        = 1'b0;
    repeat (4) @(posedge clk);
    rst_in_n <= 1'b1;
    idle(4);

    directed_sweeps();
    directed_tracking();
    directed_flush();
    directed_steps();
    random_sweeps();
    random_steps();
    idle(8);

    require(count_sweeps, "sweeps");
    require(count_codes, "code verdicts");
    require(count_ties, "equal runs met");
    require(count_empty, "sweeps with no passing code");
    require(count_dropped, "codes dropped by a clear or reset");
    require(count_steps, "tracking steps");
    require(count_clamp_high, "steps at the upper clamp");
    require(count_clamp_low, "steps at the lower clamp");
    finish_test();
  end

endmodule
