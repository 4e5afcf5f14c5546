// =============================================================================
// tb_chan_model.sv : directed self-test of the channel model
// =============================================================================

module tb_chan_model;

  import lx_pkg::*;
  import lx_tb_points_pkg::*;

  localparam int POINT = 0;
  localparam int MAX_CYCLES = 6000;

  int                                             rl = tim_reg(POINT, TIX_RL);
  int                                             wl = tim_reg(POINT, TIX_WL);
  int                                             phy_rl = tim_reg(POINT, TIX_PHY_RL);

  logic                                           clk;
  logic                                           rst_n;
  logic        [NUM_PHASES-1:0][             3:0] phy_cmd;
  logic        [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank;
  logic        [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr;
  logic        [NUM_PHASES-1:0]                   phy_cmd_bl32;
  logic        [NUM_PHASES-1:0]                   phy_cmd_masked;
  logic        [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr;
  logic        [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data;
  logic        [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata;
  logic        [NUM_PHASES-1:0]                   phy_wrdata_en;
  logic        [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask;
  logic        [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata;
  logic        [NUM_PHASES-1:0]                   phy_rddata_valid;
  logic                                           phy_dram_reset_n;
  logic                                           phy_dly_req;
  logic                                           phy_dly_we;
  logic        [ DLY_IDX_W-1:0]                   phy_dly_idx;
  logic        [    CODE_W-1:0]                   phy_dly_wdata;
  logic                                           phy_dly_ack;
  logic        [    CODE_W-1:0]                   phy_dly_rdata;
  int unsigned                                    model_errors;
  int unsigned                                    clkc_errors;
  logic                                           clkc_req;
  logic        [           7:0]                   clkc_sel;
  logic                                           clkc_ack;
  logic                                           extra_ack = 1'b0;
  logic                                           grant = 1'b0;

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  lx_clkc_model #(
      .BOOT_SEL(CLK_SEL[POINT])
  ) u_clkc (
      .clk        (clk),
      .req        (clkc_req),
      .sel        (clkc_sel),
      .ack        (clkc_ack),
      .nack       (),
      .sel_code   (),
      .error_count(clkc_errors)
  );

  lx_chan_model u_chan (
      .clk             (clk),
      .rst_n           (rst_n),
      .phy_cmd         (phy_cmd),
      .phy_cmd_bank    (phy_cmd_bank),
      .phy_cmd_addr    (phy_cmd_addr),
      .phy_cmd_bl32    (phy_cmd_bl32),
      .phy_cmd_masked  (phy_cmd_masked),
      .phy_cmd_mr_addr (phy_cmd_mr_addr),
      .phy_cmd_mr_data (phy_cmd_mr_data),
      .phy_wrdata      (phy_wrdata),
      .phy_wrdata_en   (phy_wrdata_en),
      .phy_wrdata_mask (phy_wrdata_mask),
      .phy_rddata      (phy_rddata),
      .phy_rddata_valid(phy_rddata_valid),
      .phy_dram_reset_n(phy_dram_reset_n),
      .clock_ack       (clkc_ack || extra_ack),
      .trn_grant       (grant),
      .phy_dly_req     (phy_dly_req),
      .phy_dly_we      (phy_dly_we),
      .phy_dly_idx     (phy_dly_idx),
      .phy_dly_wdata   (phy_dly_wdata),
      .phy_dly_ack     (phy_dly_ack),
      .phy_dly_rdata   (phy_dly_rdata),
      .error_count     (model_errors),
      .refresh_debt    (),
      .running_point   (),
      .power_state     (),
      .fsp_op          (),
      .fsp_wr          ()
  );

  // ---------------------------------------------------------------------------
  // Command and data driver
  // ---------------------------------------------------------------------------
  int                         tb_cycle = 0;
  lx_cmd_e                    slot_cmd     [NUM_PHASES];
  int                         slot_bank    [NUM_PHASES];
  int                         slot_addr    [NUM_PHASES];
  bit                         slot_bl32    [NUM_PHASES];
  logic    [             7:0] slot_mr_addr [NUM_PHASES];
  logic    [             7:0] slot_mr_data [NUM_PHASES];
  logic    [PHASE_DATA_W-1:0] write_plan   [int];
  logic    [PHASE_DATA_W-1:0] read_seen    [int];
  int                         passed = 0;
  int                         failures = 0;

  function automatic void finish_test();
    $display("chan_model: %0d passed, %0d failed", passed, failures);
    if (failures == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "chan_model failed");
    end
  endfunction

  function automatic void fail(string message);
    failures++;
    $display("%%Error: %0t tb: %s", $realtime, message);
  endfunction

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  function automatic void clear_slots();
    for (int p = 0; p < NUM_PHASES; p++) begin
      slot_cmd[p]     = CMD_NOP;
      slot_bank[p]    = 0;
      slot_addr[p]    = 0;
      slot_bl32[p]    = 1'b0;
      slot_mr_addr[p] = '0;
      slot_mr_data[p] = '0;
    end
  endfunction

  function automatic void put(int p, lx_cmd_e cmd, int bank = 0, int addr = 0);
    slot_cmd[p]  = cmd;
    slot_bank[p] = bank;
    slot_addr[p] = addr;
  endfunction

  function automatic void put_mrw(int p, logic [7:0] addr, logic [7:0] value);
    slot_cmd[p]     = CMD_MRW;
    slot_mr_addr[p] = addr;
    slot_mr_data[p] = value;
  endfunction

  // BL16 write of words base + k, data phases placed by the WL rule
  function automatic void put_write(int p, int bank, int col, logic [15:0] base);
    int first;
    put(p, CMD_WR, bank, col);
    first = (tb_cycle + PHY_CMD_LEAD) * NUM_PHASES + p + wl;
    for (int k = 0; k < 8; k++) write_plan[first+k] = {base + 16'(2 * k + 1), base + 16'(2 * k)};
  endfunction

  // Present the slots for one cycle, then sample read data at its closing edge
  task automatic step();
    for (int p = 0; p < NUM_PHASES; p++) begin
      phy_cmd[p]         <= 4'(slot_cmd[p]);
      phy_cmd_bank[p]    <= BANK_W'(slot_bank[p]);
      phy_cmd_addr[p]    <= ROW_MAX_W'(slot_addr[p]);
      phy_cmd_bl32[p]    <= slot_bl32[p];
      phy_cmd_masked[p]  <= 1'b0;
      phy_cmd_mr_addr[p] <= slot_mr_addr[p];
      phy_cmd_mr_data[p] <= slot_mr_data[p];
      phy_wrdata_mask[p] <= '0;
      if (write_plan.exists(tb_cycle * NUM_PHASES + p)) begin
        phy_wrdata[p]    <= write_plan[tb_cycle*NUM_PHASES+p];
        phy_wrdata_en[p] <= 1'b1;
      end else begin
        phy_wrdata[p]    <= '0;
        phy_wrdata_en[p] <= 1'b0;
      end
    end
    clear_slots();
    @(posedge clk);
    for (int p = 0; p < NUM_PHASES; p++)
      if (phy_rddata_valid[p]) read_seen[tb_cycle*NUM_PHASES+p] = phy_rddata[p];
    tb_cycle++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic dly_access(bit write, int index, logic [7:0] value, output logic [7:0] read);
    phy_dly_req   <= 1'b1;
    phy_dly_we    <= write;
    phy_dly_idx   <= DLY_IDX_W'(index);
    phy_dly_wdata <= value;
    do step(); while (phy_dly_ack !== 1'b1 && tb_cycle < MAX_CYCLES);
    read = phy_dly_rdata;
    phy_dly_req <= 1'b0;
    step();
  endtask

  // Raises a request, then drops it before its acknowledge, with or without a
  // one-cycle controller reset in the cycle before the drop
  task automatic dly_withdraw(bit with_reset);
    phy_dly_req   <= 1'b1;
    phy_dly_we    <= 1'b0;
    phy_dly_idx   <= DLY_IDX_W'(1);
    phy_dly_wdata <= '0;
    step();
    if (with_reset) rst_n <= 1'b0;
    step();
    rst_n       <= 1'b1;
    phy_dly_req <= 1'b0;
    idle(6);
  endtask

  // Expects the BL16 burst of a RD issued in slot p of cycle issued
  function automatic void expect_burst(int issued, int p, logic [15:0] base, bit inverted);
    int                      first;
    logic [PHASE_DATA_W-1:0] want;
    first = (issued + phy_rl) * NUM_PHASES + p + rl;
    for (int k = 0; k < 8; k++) begin
      want = {base + 16'(2 * k + 1), base + 16'(2 * k)};
      if (inverted) want = ~want;
      `FAIL_IF(!read_seen.exists(first + k), $sformatf(
               "read phase %0d of cycle %0d missing", k, issued))
      if (read_seen.exists(first + k))
        `FAIL_IF(read_seen[first+k] !== want, $sformatf(
                 "read phase %0d: 0x%08h, expected 0x%08h", k, read_seen[first+k], want))
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Clock changes
  // ---------------------------------------------------------------------------
  // PDE in pde_slot of cycle t, a clock request in cycle t + 1 answered at
  // once, so the new period starts with cycle t + 2, and PDX in pdx_slot of
  // that cycle. Without cke_low neither PDE nor PDX is issued.
  task automatic clock_case(string what, int target, bit cke_low, int pde_slot, int pdx_slot,
                            int expected);
    int errors_before;
    errors_before = model_errors;
    if (cke_low) put(pde_slot, CMD_PDE);
    step();
    clkc_req <= 1'b1;
    clkc_sel <= CLK_SEL[target];
    step();
    clkc_req <= 1'b0;
    if (cke_low) put(pdx_slot, CMD_PDX);
    step();
    idle(8);
    `FAIL_IF(model_errors - errors_before != expected,
             $sformatf("%s gave %0d model errors, expected %0d", what,
                       model_errors - errors_before, expected))
    `FAIL_IF(u_clkc.sel_code !== CLK_SEL[target], $sformatf("%s left clock select 0x%02h", what,
                                                            u_clkc.sel_code))
  endtask

  // PDE in slot 0 of cycle t and a clock request in cycle t + 1, as above.
  // The channel model also sees an acknowledge of the testbench's own in
  // cycle t + ack_cycle, and PDX comes in pdx_slot of cycle t + pdx_cycle.
  task automatic ack_case(string what, int target, int ack_cycle, int pdx_cycle, int pdx_slot,
                          int expected);
    int errors_before;
    errors_before = model_errors;
    put(0, CMD_PDE);
    step();
    clkc_req <= 1'b1;
    clkc_sel <= CLK_SEL[target];
    for (int c = 1; c <= pdx_cycle; c++) begin
      extra_ack <= (c == ack_cycle);
      if (c == pdx_cycle) put(pdx_slot, CMD_PDX);
      step();
      clkc_req <= 1'b0;
    end
    extra_ack <= 1'b0;
    idle(8);
    `FAIL_IF(model_errors - errors_before != expected,
             $sformatf("%s gave %0d model errors, expected %0d", what,
                       model_errors - errors_before, expected))
  endtask

  // ---------------------------------------------------------------------------
  // Training commands
  // ---------------------------------------------------------------------------
  // Eyes of the training cases at point 0, by delay-code index
  localparam int TEST_CENTRE[NUM_DLY] = '{48, 72, 96, 120, 144, 168, 192, 216};
  localparam int TEST_HALF[NUM_DLY] = '{7, 5, 5, 4, 7, 5, 5, 4};

  localparam logic [15:0] RDC_LEVELS = 16'h3c96;
  localparam logic [7:0] RDC_INV0 = 8'h00;
  localparam logic [7:0] RDC_INV1 = 8'ha5;
  localparam logic [7:0] FREE_MR = 8'd4;

  // CA cases: lane 0 at its upper edge and one above, lane 1 one below its
  // lower edge and at it
  localparam int CA_CASE_INDEX[4] = '{0, 0, 4, 4};
  localparam int CA_CASE_OFFSET[4] = '{7, 8, -8, -7};

  typedef logic [PHASE_DATA_W-1:0] burst_t[8];

  localparam burst_t ZERO_BURST = '{default: '0};

  function automatic void put_mpc(int p, logic [7:0] operand);
    slot_cmd[p]     = CMD_MPC;
    slot_mr_data[p] = operand;
  endfunction

  function automatic void put_cbt(int p, logic [5:0] pattern);
    slot_cmd[p]  = CMD_CBT;
    slot_addr[p] = int'(pattern);
  endfunction

  function automatic void put_mrr(int p, logic [7:0] addr);
    slot_cmd[p]     = CMD_MRR;
    slot_mr_addr[p] = addr;
  endfunction

  // Data phases of a BL16 write or write FIFO in slot p of this cycle
  function automatic void plan_write(int p, burst_t data);
    int first;
    first = (tb_cycle + PHY_CMD_LEAD) * NUM_PHASES + p + wl;
    for (int k = 0; k < 8; k++) write_plan[first+k] = data[k];
  endfunction

  function automatic int read_first(int issued, int p);
    return (issued + phy_rl) * NUM_PHASES + p + rl;
  endfunction

  function automatic logic [PHASE_DATA_W-1:0] lanes32(logic [1:0] lanes);
    return {{8{lanes[1]}}, {8{lanes[0]}}, {8{lanes[1]}}, {8{lanes[0]}}};
  endfunction

  function automatic burst_t counting_burst(logic [15:0] base);
    burst_t data;
    for (int k = 0; k < 8; k++) data[k] = {base + 16'(2 * k + 1), base + 16'(2 * k)};
    return data;
  endfunction

  function automatic burst_t random_burst();
    burst_t data;
    for (int k = 0; k < 8; k++) data[k] = $urandom;
    return data;
  endfunction

  function automatic burst_t flip_lanes(burst_t data, logic [1:0] lanes);
    for (int k = 0; k < 8; k++) data[k] ^= lanes32(lanes);
    return data;
  endfunction

  // Beat b of lane l is all ones or all zeros by level bit b, XOR the lane's mask
  function automatic burst_t rdc_burst(logic [15:0] levels, logic [7:0] inv0, logic [7:0] inv1);
    burst_t data;
    for (int k = 0; k < 8; k++)
    for (int half = 0; half < 2; half++)
    data[k][16*half+:16] = {{8{levels[2*k+half]}} ^ inv1, {8{levels[2*k+half]}} ^ inv0};
    return data;
  endfunction

  // Phases from first on against data, each lane from its own first phase.
  // Lanes not listed in present read zero.
  function automatic void expect_data(string what, int first, burst_t data, int lane_first[2],
                                      logic [1:0] present = 2'b11);
    logic [PHASE_DATA_W-1:0] want;
    int                      last;
    int                      from;
    from = first;
    last = first + 7;
    for (int lane = 0; lane < 2; lane++) begin
      if (!present[lane]) continue;
      if (lane_first[lane] < from) from = lane_first[lane];
      if (lane_first[lane] + 7 > last) last = lane_first[lane] + 7;
    end
    for (int index = from; index <= last; index++) begin
      want = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (!present[lane]) continue;
        if (index >= lane_first[lane] && index < lane_first[lane] + 8)
          want |= data[index-lane_first[lane]] & lanes32(2'b01 << lane);
      end
      `FAIL_IF(!read_seen.exists(index), $sformatf("%s: phase %0d missing", what, index))
      if (read_seen.exists(index))
        `FAIL_IF(read_seen[index] !== want, $sformatf(
                 "%s: phase %0d is 0x%08h, expected 0x%08h", what, index, read_seen[index], want))
    end
    `FAIL_IF(read_seen.exists(from - 1) || read_seen.exists(last + 1), $sformatf(
             "%s: valid phase next to the burst", what))
  endfunction

  function automatic void expect_burst_at(string what, int first, burst_t data);
    int lane_first[2];
    lane_first = '{first, first};
    expect_data(what, first, data, lane_first);
  endfunction

  function automatic void expect_none(string what, int first, int count);
    bit seen;
    seen = 1'b0;
    for (int index = first; index < first + count; index++) seen |= read_seen.exists(index);
    `FAIL_IF(seen, $sformatf("%s: valid phase where none was due", what))
  endfunction

  function automatic void expect_errors(string what, int unsigned earlier, int expected);
    `FAIL_IF(model_errors - earlier != expected, $sformatf(
             "%s gave %0d model errors, expected %0d", what, model_errors - earlier, expected))
  endfunction

  function automatic void expect_eye_errors(string what, int kind, int unsigned earlier,
                                            int expected);
    `FAIL_IF(u_chan.u_train.eye_error_count(kind) - earlier != expected, $sformatf(
             "%s counted %0d eye errors of kind %0d, expected %0d",
             what,
             u_chan.u_train.eye_error_count(
                 kind
             ) - earlier,
             kind,
             expected
             ))
  endfunction

  // Pattern in bits [5:0] of each lane's byte of the first beat, every other
  // bit high
  function automatic burst_t echo_burst(logic [5:0] lane0, logic [5:0] lane1);
    burst_t data;
    for (int k = 0; k < 8; k++) data[k] = '1;
    data[0][5:0]  = lane0;
    data[0][13:8] = lane1;
    return data;
  endfunction

  // Oscillator start, MRR of both count registers after T_OSC
  task automatic read_counts(output logic [15:0] count[2]);
    int first_lsb;
    int first_msb;
    put_mpc(0, MPC_OP_OSC);
    step();
    idle(trn_tim_reg(POINT, TRN_TIX_OSC) / NUM_PHASES - 1);
    first_lsb = read_first(tb_cycle, 0);
    put_mrr(0, OSC_LSB_ADDR);
    step();
    idle(1);
    first_msb = read_first(tb_cycle, 0);
    put_mrr(0, OSC_MSB_ADDR);
    step();
    idle(14);
    for (int lane = 0; lane < 2; lane++)
      count[lane] = {read_seen[first_msb][8*lane+:8], read_seen[first_lsb][8*lane+:8]};
  endtask

  task automatic set_code(int index, int code);
    logic [7:0] unused;
    dly_access(1'b1, index, 8'(code), unused);
  endtask

  task automatic centre_codes();
    for (int i = 0; i < NUM_DLY; i++) set_code(i, TEST_CENTRE[i]);
  endtask

  // Controller write of a counting burst to bank 2, then its read, with the
  // burst returned from read_seen
  task automatic controller_write(int col, logic [15:0] base);
    put_write(0, 2, col, base);
    step();
    idle(12);
  endtask

  task automatic controller_read(int col, output int first);
    first = read_first(tb_cycle, 0);
    put(0, CMD_RD, 2, col);
    step();
    idle(14);
  endtask

  // Two commands gap CK apart, the first in slot 0. Write data is planned for
  // a write FIFO.
  // Fields: MPC operand, CBT pattern, MRR address, MRW value and address.
  task automatic gap_case(string what, lx_cmd_e first_cmd, logic [15:0] first_field, int gap,
                          lx_cmd_e second_cmd, logic [15:0] second_field, int expected);
    int unsigned earlier;
    earlier = model_errors;
    for (int n = 0; n < 2; n++) begin
      automatic lx_cmd_e        cmd = (n == 0) ? first_cmd : second_cmd;
      automatic logic    [15:0] field = (n == 0) ? first_field : second_field;
      automatic int             slot = (n == 0) ? 0 : gap % NUM_PHASES;
      if (n == 1) idle(gap / NUM_PHASES - 1);
      case (cmd)
        CMD_MPC: begin
          put_mpc(slot, field[7:0]);
          if (field[7:0] == MPC_OP_WFF) plan_write(slot, random_burst());
        end
        CMD_CBT: put_cbt(slot, field[5:0]);
        CMD_MRR: put_mrr(slot, field[7:0]);
        CMD_MRW: put_mrw(slot, field[7:0], field[15:8]);
        default: put(slot, cmd);
      endcase
      step();
    end
    idle(24);
    expect_errors(what, earlier, expected);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int                 act_cycle;
    int                 rd_cycle;
    int unsigned        errors_before;
    int unsigned        eye_before;
    logic        [ 7:0] code;
    int                 first;
    int                 lane_first    [2];
    burst_t             burst;
    logic        [15:0] count         [2];
    real                profile_start;
    int                 offsets       [4] = '{-6, -5, 5, 6};
    real                osc_drift     [3] = '{3.0, -2.5, 0.3};
    real                profile_us    [8] = '{1.0, 2.0, 4.0, 5.5, 6.0, 9.0, 7.0, 14.0};
    real                profile_codes [8] = '{3.0, 5.0, 5.0, 3.5, 2.0, 2.0, 4.0, 7.0};
    real                largest_us    [5] = '{800.0, 1600.0, 4000.0, 6400.0, 8000.0};
    real                largest_codes [5] = '{4.0, 8.0, -4.0, 0.0, 8.0};

    clear_slots();
    clkc_req         = 1'b0;
    clkc_sel         = CLK_SEL[POINT];
    rst_n            = 1'b0;
    phy_dram_reset_n = 1'b0;
    phy_dly_req      = 1'b0;
    phy_dly_we       = 1'b0;
    phy_dly_idx      = '0;
    phy_dly_wdata    = '0;
    phy_cmd          = '0;
    phy_wrdata_en    = '0;
    @(posedge clk);

    // Reset, PDX and set point 0
    idle(8);
    rst_n            <= 1'b1;
    phy_dram_reset_n <= 1'b1;
    idle(4);
    put(0, CMD_PDX);
    step();
    idle(4);
    put_mrw(0, SP_ADDR, 8'h00);
    step();
    idle(3);
    for (int i = 0; i < PRE_COUNT + SW_COUNT; i++) begin
      if (i < PRE_COUNT) put_mrw(0, PRE_ADDR[i], PRE_VALUE[POINT][i]);
      else put_mrw(0, SW_ADDR[i-PRE_COUNT], SW_VALUE[POINT][i-PRE_COUNT]);
      step();
      idle(3);
    end
    put_mrw(0, SP_ADDR, 8'h00);
    step();
    idle(3);

    // Delay codes
    for (int i = 0; i < NUM_DLY; i++) dly_access(1'b1, i, DLY_CODE[POINT][i], code);
    dly_access(1'b0, 5, 8'h00, code);
    `FAIL_IF(code !== DLY_CODE[POINT][5], $sformatf("delay code 5 read 0x%02h", code))

    // Legal gaps, tRCD met exactly
    idle(2);
    act_cycle = tb_cycle;
    put(0, CMD_ACT, 0, 16'h0123);
    step();
    idle(6);
    put_write(1, 0, 16'h040, 16'ha500);
    step();
    idle(9);
    rd_cycle = tb_cycle;
    put(0, CMD_RD, 0, 16'h040);
    step();
    idle(20);
    expect_burst(rd_cycle, 0, 16'ha500, 1'b0);
    `FAIL_IF(model_errors != 0, $sformatf("legal sequence gave %0d model errors", model_errors))
    `FAIL_IF(act_cycle + 7 != rd_cycle - 10, "sequence cycles shifted")

    // Wrong delay code corrupts read data
    dly_access(1'b1, 2, 8'h00, code);
    rd_cycle = tb_cycle;
    put(0, CMD_RD, 0, 16'h040);
    step();
    idle(20);
    expect_burst(rd_cycle, 0, 16'ha500, 1'b1);
    dly_access(1'b1, 2, DLY_CODE[POINT][2], code);

    // Illegal gap, tRCD short by one CK
    errors_before = model_errors;
    put(0, CMD_ACT, 1, 16'h0042);
    step();
    idle(6);
    put(0, CMD_RD, 1, 16'h000);
    step();
    idle(20);
    `FAIL_IF(model_errors != errors_before + 1, $sformatf(
             "short tRCD gave %0d model errors, expected 1", model_errors - errors_before))

    // Delay-code request withdrawn
    u_chan.set_dly_delay(4, 4);
    errors_before = model_errors;
    dly_withdraw(1'b0);
    `FAIL_IF(model_errors != errors_before + 1, $sformatf(
             "request dropped without reset gave %0d model errors, expected 1",
             model_errors - errors_before))
    errors_before = model_errors;
    dly_withdraw(1'b1);
    `FAIL_IF(model_errors != errors_before, $sformatf(
             "request withdrawn by reset gave %0d model errors, expected 0",
             model_errors - errors_before))
    `FAIL_IF(u_chan.dly_withdrawn != 1, $sformatf(
             "%0d requests counted as withdrawn by reset, expected 1", u_chan.dly_withdrawn))
    u_chan.set_dly_delay(1, 3);
    dly_access(1'b0, 5, 8'h00, code);
    `FAIL_IF(code !== DLY_CODE[POINT][5], $sformatf("delay code 5 read 0x%02h after reset", code))

    // Clock changes inside and just outside tCKELCK and tCKCKEH. At point 0
    // tCKELCK is 8 CK, at point 1 it is 5, and tCKCKEH is 3 at both.
    u_clkc.set_default(ANSWER_ACK, 0.0);
    idle(4);
    clock_case("clock change 7 CK after PDE at point 0", 1, 1'b1, 1, 3, 1);
    clock_case("PDX 2 CK after the clock change to point 0", 0, 1'b1, 0, 2, 1);
    clock_case("clock change 8 CK after PDE, PDX 3 CK after it", 1, 1'b1, 0, 3, 0);
    clock_case("clock change 5 CK after PDE at point 1, PDX 3 CK after it", 0, 1'b1, 3, 3, 0);
    clock_case("clock change with CKE high", 1, 1'b0, 0, 0, 1);
    clock_case("clock change back to point 0", 0, 1'b1, 3, 3, 0);

    // The acknowledge must not come before the new clock, and tCKCKEH counts
    // from the first cycle that samples it
    ack_case("acknowledge sampled a cycle before the new clock", 1, 1, 2, 3, 1);
    ack_case("PDX 2 CK after a later acknowledge", 0, 5, 5, 2, 1);
    ack_case("PDX 3 CK after a later acknowledge", 1, 5, 5, 3, 0);
    ack_case("clock change back to point 0 with a later acknowledge", 0, 5, 6, 0, 0);

    // -------------------------------------------------------------------------
    // Training features
    // -------------------------------------------------------------------------
    // Default eyes: wider at lower rates, inside 8 to 247, and holding the
    // initial CA and read DQ codes
    for (int point = 0; point < NUM_POINTS; point++) begin
      for (int i = 0; i < NUM_DLY; i++) begin
        automatic int centre = u_chan.u_train.eye_centre[point][i];
        automatic int half = u_chan.u_train.eye_half[point][i];
        automatic int initial_code = int'(DLY_CODE[point][i]);
        `FAIL_IF(centre - half < 8 || centre + half > 247, $sformatf(
                 "default eye %0d of point %0d leaves 8 to 247", i, point))
        if (point > 0)
          `FAIL_IF(
              half <= u_chan.u_train.eye_half[point-1][i], $sformatf(
              "default eye %0d of point %0d is not wider than at point %0d", i, point, point - 1))
        if (i % 4 == DLY_CA || i % 4 == DLY_RDQ)
          `FAIL_IF(initial_code < centre - half || initial_code > centre + half, $sformatf(
                   "initial code %0d of point %0d outside its default eye", i, point))
      end
    end

    // Banks closed, test eyes at point 0, no drift, codes at the centres
    put(0, CMD_PREA);
    step();
    idle(12);
    for (int i = 0; i < NUM_DLY; i++)
    u_chan.u_train.set_eye(POINT, i, TEST_CENTRE[i], TEST_HALF[i]);
    u_chan.u_train.drift_clear(0.0);
    u_chan.u_train.set_eyes(1'b1);
    centre_codes();

    // Controller write and read at the centres
    errors_before = model_errors;
    put(0, CMD_ACT, 2, 16'h0007);
    step();
    idle(8);
    controller_write(16'h100, 16'h1100);
    controller_read(16'h100, first);
    expect_burst_at("read at the centres", first, counting_burst(16'h1100));
    expect_errors("write and read at the centres", errors_before, 0);

    // Read DQ edges: lane 0 from below and above, lane 1 above
    errors_before = model_errors;
    eye_before    = u_chan.u_train.eye_error_count(DLY_RDQ);
    foreach (offsets[n]) begin
      automatic int offset = offsets[n];
      automatic bit outside = (offset > TEST_HALF[2]) || (offset < -TEST_HALF[2]);
      set_code(2, TEST_CENTRE[2] + offset);
      controller_read(16'h100, first);
      expect_burst_at($sformatf("read DQ of lane 0 at centre offset %0d", offset), first,
                      flip_lanes(counting_burst(16'h1100), {1'b0, outside}));
    end
    set_code(2, TEST_CENTRE[2]);
    set_code(6, TEST_CENTRE[6] + TEST_HALF[6] + 1);
    controller_read(16'h100, first);
    expect_burst_at("read DQ of lane 1 one above its eye", first, flip_lanes(
                    counting_burst(16'h1100), 2'b10));
    set_code(6, TEST_CENTRE[6]);
    expect_eye_errors("read DQ edges", DLY_RDQ, eye_before, 3);
    expect_errors("read DQ edges", errors_before, 3);

    // Write DQ edges of lane 1, read back at the centres
    errors_before = model_errors;
    eye_before    = u_chan.u_train.eye_error_count(DLY_WDQ);
    foreach (offsets[n]) begin
      automatic int          offset = offsets[n];
      automatic bit          outside = (offset > TEST_HALF[5]) || (offset < -TEST_HALF[5]);
      automatic logic [15:0] base = 16'h2000 + 16'(n * 16'h100);
      set_code(5, TEST_CENTRE[5] + offset);
      controller_write(16'h200 + 16 * n, base);
      set_code(5, TEST_CENTRE[5]);
      controller_read(16'h200 + 16 * n, first);
      expect_burst_at($sformatf("write DQ of lane 1 at centre offset %0d", offset), first,
                      flip_lanes(counting_burst(base), {outside, 1'b0}));
    end
    expect_eye_errors("write DQ edges", DLY_WDQ, eye_before, 2);
    expect_errors("write DQ edges", errors_before, 2);

    // Read gate: at the edge, lane 0 lost below, one and three phases late
    // above, and the whole burst lost with both lanes below
    errors_before = model_errors;
    eye_before    = u_chan.u_train.eye_error_count(DLY_RGATE);
    set_code(3, TEST_CENTRE[3] + TEST_HALF[3]);
    controller_read(16'h100, first);
    expect_burst_at("read gate at the upper edge", first, counting_burst(16'h1100));
    set_code(3, TEST_CENTRE[3] - TEST_HALF[3] - 1);
    controller_read(16'h100, first);
    lane_first = '{first, first};
    expect_data("read gate of lane 0 below its eye", first, counting_burst(16'h1100), lane_first,
                2'b10);
    set_code(3, TEST_CENTRE[3] + TEST_HALF[3] + 1);
    controller_read(16'h100, first);
    lane_first = '{first + 1, first};
    expect_data("read gate of lane 0 one above its eye", first, counting_burst(16'h1100),
                lane_first);
    set_code(3, TEST_CENTRE[3] + TEST_HALF[3] + 9);
    controller_read(16'h100, first);
    lane_first = '{first + 3, first};
    expect_data("read gate of lane 0 nine above its eye", first, counting_burst(16'h1100),
                lane_first);
    set_code(3, TEST_CENTRE[3] - TEST_HALF[3] - 1);
    set_code(7, TEST_CENTRE[7] - TEST_HALF[7] - 1);
    controller_read(16'h100, first);
    expect_none("read gate of both lanes below their eyes", first - 8, 64);
    set_code(3, TEST_CENTRE[3]);
    set_code(7, TEST_CENTRE[7]);
    expect_eye_errors("read gate edges", DLY_RGATE, eye_before, 5);
    expect_errors("read gate edges", errors_before, 5);

    // CA edges: an MRW outside is lost, and a write outside loses its data
    put(0, CMD_PRE, 2);
    step();
    idle(8);
    errors_before = model_errors;
    eye_before    = u_chan.u_train.eye_error_count(DLY_CA);
    foreach (CA_CASE_INDEX[n]) begin
      automatic int         index = CA_CASE_INDEX[n];
      automatic int         offset = CA_CASE_OFFSET[n];
      automatic bit         in_eye = offset <= TEST_HALF[index] && offset >= -TEST_HALF[index];
      automatic logic [7:0] value = 8'h11 * 8'(n + 1);
      automatic logic [7:0] held = u_chan.peek_mr(0, FREE_MR);
      set_code(index, TEST_CENTRE[index] + offset);
      put_mrw(0, FREE_MR, value);
      step();
      idle(4);
      code = u_chan.peek_mr(0, FREE_MR);
      `FAIL_IF(code !== (in_eye ? value : held), $sformatf(
               "MRW with CA code %0d at centre offset %0d left 0x%02h", index, offset, code))
      set_code(index, TEST_CENTRE[index]);
    end
    put(0, CMD_ACT, 2, 16'h0007);
    step();
    idle(8);
    set_code(0, TEST_CENTRE[0] + TEST_HALF[0] + 1);
    controller_write(16'h300, 16'h3300);
    set_code(0, TEST_CENTRE[0]);
    controller_read(16'h300, first);
    expect_burst_at("write lost to a CA code outside its eye", first, ZERO_BURST);
    expect_eye_errors("CA edges", DLY_CA, eye_before, 3);
    expect_errors("CA edges", errors_before, 3);

    // A drift of +3 moves every point's write DQ, read DQ and gate eyes,
    // never CA
    u_chan.u_train.drift_clear(3.0);
    for (int point = 0; point < NUM_POINTS; point++)
    for (int i = 0; i < NUM_DLY; i++)
      `FAIL_IF(u_chan.u_train.centre_now(point, i
               ) != real'(u_chan.u_train.eye_centre[point][i]) + ((i % 4 == DLY_CA) ? 0.0 : 3.0),
               $sformatf(
               "eye %0d of point %0d centred at %0.2f with a drift of 3",
               i,
               point,
               u_chan.u_train.centre_now(
                   point, i
               )
               ))
    errors_before = model_errors;
    set_code(2, TEST_CENTRE[2] + TEST_HALF[2] + 3);
    controller_read(16'h100, first);
    expect_burst_at("read DQ at the drifted upper edge", first, counting_burst(16'h1100));
    set_code(2, TEST_CENTRE[2] - TEST_HALF[2] + 2);
    controller_read(16'h100, first);
    expect_burst_at("read DQ below the drifted eye", first, flip_lanes(
                    counting_burst(16'h1100), 2'b01));
    set_code(2, TEST_CENTRE[2]);
    put(0, CMD_PRE, 2);
    step();
    idle(8);
    set_code(0, TEST_CENTRE[0] + TEST_HALF[0]);
    put_mrw(0, FREE_MR, 8'h5e);
    step();
    idle(4);
    `FAIL_IF(u_chan.peek_mr(0, FREE_MR) !== 8'h5e, "CA eye moved with the drift")
    set_code(0, TEST_CENTRE[0]);
    put(0, CMD_ACT, 2, 16'h0007);
    step();
    idle(8);
    expect_errors("drift of 3", errors_before, 1);

    // Profile: rise, hold, fall, then repeated
    u_chan.u_train.drift_clear(1.0);
    u_chan.u_train.drift_segment(2000.0, 2.0);
    u_chan.u_train.drift_segment(3000.0, 0.0);
    u_chan.u_train.drift_segment(1000.0, -3.0);
    profile_start = u_chan.u_train.profile_start_ps;
    foreach (profile_us[n]) begin
      if (n == 6) u_chan.u_train.drift_repeat(1'b1);
      `FAIL_IF(u_chan.u_train.drift_at(profile_start + profile_us[n] * 1.0e6
               ) - profile_codes[n] > 1.0e-6 || profile_codes[n] - u_chan.u_train.drift_at(
               profile_start + profile_us[n] * 1.0e6) > 1.0e-6, $sformatf(
               "drift %0.3f at %0.1f us, expected %0.3f",
               u_chan.u_train.drift_at(
                   profile_start + profile_us[n] * 1.0e6
               ),
               profile_us[n],
               profile_codes[n]
               ))
    end

    // Largest drift: up to +8 in 1.6 ms, down to -8, back to 0 in 6.4 ms
    u_chan.u_train.drift_largest();
    profile_start = u_chan.u_train.profile_start_ps;
    foreach (largest_us[n])
      `FAIL_IF(u_chan.u_train.drift_at(profile_start + largest_us[n] * 1.0e6
               ) - largest_codes[n] > 1.0e-6 || largest_codes[n] - u_chan.u_train.drift_at(
               profile_start + largest_us[n] * 1.0e6) > 1.0e-6, $sformatf(
               "largest drift %0.3f at %0.1f us, expected %0.3f",
               u_chan.u_train.drift_at(
                   profile_start + largest_us[n] * 1.0e6
               ),
               largest_us[n],
               largest_codes[n]
               ))

    // The profile runs on simulated time: one code per 100 ns takes a code
    // one inside the lower edge out of the eye within 300 ns
    errors_before = model_errors;
    set_code(2, TEST_CENTRE[2] - TEST_HALF[2] + 1);
    u_chan.u_train.drift_clear(0.0);
    u_chan.u_train.drift_segment(1000.0, 10.0);
    controller_read(16'h100, first);
    expect_burst_at("read DQ before the drift", first, counting_burst(16'h1100));
    idle(120);
    `FAIL_IF(u_chan.u_train.drift_now() < 3.0 || u_chan.u_train.drift_now() > 6.0, $sformatf(
             "drift %0.2f after 337 ns at 10 codes per us", u_chan.u_train.drift_now()))
    controller_read(16'h100, first);
    expect_burst_at("read DQ after the drift", first, flip_lanes(counting_burst(16'h1100), 2'b01));
    expect_errors("read DQ with drift over time", errors_before, 1);
    u_chan.u_train.drift_clear(0.0);
    set_code(2, TEST_CENTRE[2]);
    put(0, CMD_PREA);
    step();
    idle(12);

    // Grant: an engine command while low, a controller command while high
    errors_before = model_errors;
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(24);
    grant <= 1'b1;
    put(0, CMD_PREA);
    step();
    idle(12);
    expect_errors("MPC with the grant low and PREA with it high", errors_before, 2);

    // Oscillator: counts move with the write DQ drift by the linear law
    errors_before = model_errors;
    u_chan.u_train.set_drift_scale(DLY_RDQ, 0.0);
    u_chan.u_train.set_drift_scale(DLY_RGATE, 0.0);
    u_chan.u_train.set_drift_scale(DLY_WDQ, 0.5);
    u_chan.u_train.set_drift_scale(DLY_CA, 1.0);
    u_chan.u_train.set_osc(POINT, 0, 1200, -16.0);
    u_chan.u_train.set_osc(POINT, 1, 1232, -16.0);
    foreach (osc_drift[n]) begin
      u_chan.u_train.drift_clear(osc_drift[n]);
      read_counts(count);
      for (int lane = 0; lane < 2; lane++) begin
        automatic int want = ((lane == 0) ? 1200 : 1232) + int'(-16.0 * 0.5 * osc_drift[n]);
        `FAIL_IF(count[lane] !== 16'(want), $sformatf(
                 "lane %0d count 0x%04h at drift %0.2f, expected 0x%04h",
                 lane,
                 count[lane],
                 osc_drift[n],
                 want
                 ))
      end
    end
    `FAIL_IF(u_chan.u_train.centre_now(POINT, 0) != real'(TEST_CENTRE[0]), "CA took a drift scale")
    expect_errors("oscillator counts", errors_before, 0);

    // A count read before T_OSC, and one T_OSC after a first start that was
    // restarted
    u_chan.u_train.drift_clear(0.0);
    errors_before = model_errors;
    put_mpc(0, MPC_OP_OSC);
    step();
    idle(trn_tim_reg(POINT, TRN_TIX_OSC) / NUM_PHASES - 2);
    put_mrr(0, OSC_LSB_ADDR);
    step();
    idle(14);
    expect_errors("count read 4 CK before T_OSC", errors_before, 1);
    errors_before = model_errors;
    put_mpc(0, MPC_OP_OSC);
    step();
    idle(39);
    put_mpc(0, MPC_OP_OSC);
    step();
    idle(trn_tim_reg(POINT, TRN_TIX_OSC) / NUM_PHASES - 41);
    put_mrr(0, OSC_LSB_ADDR);
    step();
    idle(14);
    expect_errors("count read T_OSC after a restarted start", errors_before, 1);
    idle(trn_tim_reg(POINT, TRN_TIX_OSC) / NUM_PHASES);

    // Read DQ calibration from the pattern registers
    errors_before = model_errors;
    eye_before    = u_chan.u_train.eye_error_count();
    put_mrw(0, RDC_PAT_ADDR[0], RDC_LEVELS[7:0]);
    step();
    idle(4);
    put_mrw(0, RDC_PAT_ADDR[1], RDC_LEVELS[15:8]);
    step();
    idle(4);
    put_mrw(0, RDC_INV_ADDR[0], RDC_INV0);
    step();
    idle(4);
    put_mrw(0, RDC_INV_ADDR[1], RDC_INV1);
    step();
    idle(4);
    first = read_first(tb_cycle, 0);
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(14);
    expect_burst_at("read DQ calibration", first, rdc_burst(RDC_LEVELS, RDC_INV0, RDC_INV1));

    // Engine bursts outside their eyes are corrupted without an error
    set_code(6, TEST_CENTRE[6] - TEST_HALF[6] - 1);
    first = read_first(tb_cycle, 0);
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(14);
    expect_burst_at("read DQ calibration with lane 1 read DQ outside", first, flip_lanes(
                    rdc_burst(RDC_LEVELS, RDC_INV0, RDC_INV1), 2'b10));
    set_code(6, TEST_CENTRE[6]);
    set_code(3, TEST_CENTRE[3] + TEST_HALF[3] + 1);
    first = read_first(tb_cycle, 0);
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(14);
    lane_first = '{first + 1, first};
    expect_data("read DQ calibration with lane 0 gate late", first, rdc_burst(
                RDC_LEVELS, RDC_INV0, RDC_INV1), lane_first);
    set_code(3, TEST_CENTRE[3]);
    expect_errors("engine bursts outside their eyes", errors_before, 0);
    expect_eye_errors("engine bursts outside their eyes", -1, eye_before, 0);

    // Write FIFO and read FIFO, then with lane 0 write DQ outside its eye
    errors_before = model_errors;
    for (int n = 0; n < 2; n++) begin
      burst = random_burst();
      if (n == 1) set_code(1, TEST_CENTRE[1] + TEST_HALF[1] + 1);
      put_mpc(0, MPC_OP_WFF);
      plan_write(0, burst);
      step();
      idle(10);
      first = read_first(tb_cycle, 0);
      put_mpc(0, MPC_OP_RFF);
      step();
      idle(14);
      expect_burst_at(n == 0 ? "read FIFO" : "read FIFO after a write outside the eye", first,
                      flip_lanes(burst, {1'b0, n == 1}));
    end
    set_code(1, TEST_CENTRE[1]);
    expect_errors("write and read FIFO", errors_before, 0);

    // The engine's MRR is checked like the controller's
    errors_before = model_errors;
    set_code(2, TEST_CENTRE[2] + TEST_HALF[2] + 1);
    put_mrr(0, FREE_MR);
    step();
    idle(14);
    set_code(2, TEST_CENTRE[2]);
    expect_errors("engine MRR with read DQ outside its eye", errors_before, 1);

    // An MPC whose CA code is outside its eye is lost without an error
    errors_before = model_errors;
    set_code(4, TEST_CENTRE[4] + TEST_HALF[4] + 1);
    first = read_first(tb_cycle, 0);
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(14);
    expect_none("read DQ calibration with CA outside", first - 8, 32);
    set_code(4, TEST_CENTRE[4]);
    expect_errors("read DQ calibration with CA outside", errors_before, 0);

    // MPC with a field set and with an unknown operand
    errors_before = model_errors;
    put_mpc(0, MPC_OP_RDC);
    slot_bank[0] = 3;
    step();
    idle(8);
    put_mpc(0, 8'h99);
    step();
    idle(8);
    expect_errors("MPC with a bank and MPC with no function", errors_before, 2);

    // Command-bus training: entry, echo of both lanes, lane 1 CA outside its
    // eye, a command that is not allowed, exit
    errors_before = model_errors;
    put_mrw(0, SP_ADDR, CBT_SET_BITS);
    step();
    idle(4);
    `FAIL_IF(!u_chan.cbt_mode, "MRW of the training bits with the grant high left training off")
    first = read_first(tb_cycle, 0);
    put_cbt(0, 6'h2d);
    step();
    idle(14);
    expect_burst_at("CBT echo", first, echo_burst(6'h2d, 6'h2d));
    set_code(4, TEST_CENTRE[4] + TEST_HALF[4] + 1);
    first = read_first(tb_cycle, 0);
    put_cbt(0, 6'h2d);
    step();
    idle(14);
    expect_burst_at("CBT echo with lane 1 CA outside", first, echo_burst(6'h2d, 6'h12));
    set_code(4, TEST_CENTRE[4]);
    expect_errors("CBT echoes", errors_before, 0);
    errors_before = model_errors;
    put_mrr(0, FREE_MR);
    step();
    idle(14);
    expect_errors("MRR in command-bus training", errors_before, 1);
    put_mrw(0, SP_ADDR, 8'h00);
    step();
    idle(4);
    `FAIL_IF(u_chan.cbt_mode, "MRW without the training bits left training on")
    errors_before = model_errors;
    put_cbt(0, 6'h2d);
    step();
    idle(14);
    expect_errors("CBT outside command-bus training", errors_before, 1);

    // Firmware's descriptor values never enter training
    grant <= 1'b0;
    put_mrw(0, SP_ADDR, CBT_SET_BITS);
    step();
    idle(4);
    `FAIL_IF(u_chan.cbt_mode, "MRW of the training bits with the grant low entered training")
    put_mrw(0, SP_ADDR, 8'h00);
    step();
    idle(4);
    grant <= 1'b1;

    // Gaps from and to the engine's commands, short by a few CK and met
    gap_case("MRW to MPC 12 CK", CMD_MRW, {8'h00, FREE_MR}, 12, CMD_MPC, MPC_OP_RDC, 1);
    gap_case("MRW to MPC 16 CK", CMD_MRW, {8'h00, FREE_MR}, 16, CMD_MPC, MPC_OP_RDC, 0);
    gap_case("MPC to MRW 12 CK", CMD_MPC, MPC_OP_RDC, 12, CMD_MRW, {8'h00, FREE_MR}, 1);
    gap_case("MPC to MRW 16 CK", CMD_MPC, MPC_OP_RDC, 16, CMD_MRW, {8'h00, FREE_MR}, 0);
    gap_case("RDC to RDC 4 CK", CMD_MPC, MPC_OP_RDC, 4, CMD_MPC, MPC_OP_RDC, 1);
    gap_case("RDC to RDC 8 CK", CMD_MPC, MPC_OP_RDC, 8, CMD_MPC, MPC_OP_RDC, 0);
    gap_case("RDC to write FIFO 23 CK", CMD_MPC, MPC_OP_RDC, 23, CMD_MPC, MPC_OP_WFF, 1);
    gap_case("RDC to write FIFO 24 CK", CMD_MPC, MPC_OP_RDC, 24, CMD_MPC, MPC_OP_WFF, 0);
    gap_case("write FIFO to read FIFO 37 CK", CMD_MPC, MPC_OP_WFF, 37, CMD_MPC, MPC_OP_RFF, 1);
    gap_case("write FIFO to read FIFO 38 CK", CMD_MPC, MPC_OP_WFF, 38, CMD_MPC, MPC_OP_RFF, 0);
    gap_case("MRR to write FIFO 23 CK", CMD_MRR, FREE_MR, 23, CMD_MPC, MPC_OP_WFF, 1);
    gap_case("write FIFO to MRR 37 CK", CMD_MPC, MPC_OP_WFF, 37, CMD_MRR, FREE_MR, 1);
    gap_case("RDC to oscillator start 12 CK", CMD_MPC, MPC_OP_RDC, 12, CMD_MPC, MPC_OP_OSC, 1);
    gap_case("oscillator start to RDC 12 CK", CMD_MPC, MPC_OP_OSC, 12, CMD_MPC, MPC_OP_RDC, 1);
    gap_case("oscillator start to RDC 16 CK", CMD_MPC, MPC_OP_OSC, 16, CMD_MPC, MPC_OP_RDC, 0);
    idle(trn_tim_reg(POINT, TRN_TIX_OSC) / NUM_PHASES);
    gap_case("MRR to CBT entry 4 CK", CMD_MRR, FREE_MR, 4, CMD_MRW, {CBT_SET_BITS, SP_ADDR}, 1);
    gap_case("CBT to CBT 6 CK", CMD_CBT, 6'h15, 6, CMD_CBT, 6'h2a, 2);
    gap_case("CBT to CBT 8 CK", CMD_CBT, 6'h15, 8, CMD_CBT, 6'h2a, 0);
    gap_case("MRW to CBT 12 CK", CMD_MRW, {CBT_SET_BITS, SP_ADDR}, 12, CMD_CBT, 6'h15, 1);
    gap_case("CBT to exit MRW 6 CK", CMD_CBT, 6'h15, 6, CMD_MRW, {8'h00, SP_ADDR}, 1);
    `FAIL_IF(u_chan.cbt_mode, "training still on after the exit MRW")
    grant <= 1'b0;
    idle(4);

    // With the eyes off, engine bursts follow the table rule: codes that are
    // not the running point's invert the data
    errors_before = model_errors;
    u_chan.u_train.set_eyes(1'b0);
    grant <= 1'b1;
    first = read_first(tb_cycle, 0);
    put_mpc(0, MPC_OP_RDC);
    step();
    idle(14);
    grant <= 1'b0;
    expect_burst_at("read DQ calibration with the eyes off", first, flip_lanes(
                    rdc_burst(RDC_LEVELS, RDC_INV0, RDC_INV1), 2'b11));
    expect_errors("read DQ calibration with the eyes off", errors_before, 0);

    // Result
    `FAIL_IF(u_chan.u_train.eye_error_count() != 16, $sformatf(
             "%0d eye errors counted in all, expected 16", u_chan.u_train.eye_error_count()))
    `FAIL_IF(clkc_errors != 0, $sformatf("clock model reported %0d errors", clkc_errors))
    finish_test();
  end

  // Watchdog
  initial begin
    #(real'(MAX_CYCLES) * real'(CLK_PERIOD_PS[POINT]) * 1ps);
    fail("watchdog");
    finish_test();
  end

endmodule
