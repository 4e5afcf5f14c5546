// =============================================================================
// tb_chan_model.sv : directed self-test of the channel model
// =============================================================================

module tb_chan_model;

  import lx_pkg::*;
  import lx_tb_points_pkg::*;

  localparam int POINT = 0;
  localparam int MAX_CYCLES = 2000;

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
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int         act_cycle;
    int         rd_cycle;
    int         errors_before;
    logic [7:0] code;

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

    // Result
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
