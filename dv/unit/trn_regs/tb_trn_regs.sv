// =============================================================================
// tb_trn_regs.sv : unit testbench of the engine registers
// =============================================================================

module tb_trn_regs;
  import lx_pkg::*;
  import lx_trn_pkg::*;

  localparam int SEED = 23;
  localparam int FIELD_ROUNDS = 6;
  localparam int ADDR_SPACE = 4096;

  logic clk;
  logic rst_n;
  logic top_rst_n;
  int   errors;
  int   passed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void finish_test();
    $display("trn_regs: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "trn_regs failed");
    end
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 40) finish_test();
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
    else passed++;
  endfunction

  initial begin
    repeat (400_000) @(posedge clk);
    fail("watchdog");
    finish_test();
  end

  // ---------------------------------------------------------------------------
  // Registers, with the engine top's reset register in front
  // ---------------------------------------------------------------------------
  logic [APB_ADDR_W-1:0] paddr;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  lx_trn_cfg_if cfg ();
  lx_trn_stat_if stat ();

  lx_trn_stat_t                 state;
  lx_trn_evt_t                  evt;
  logic                         result_we;
  logic         [DLY_IDX_W-1:0] result_idx;
  lx_trn_run_t                  result;
  logic                         base_we;
  logic         [  POINT_W-1:0] base_point;
  logic         [   LANE_W-1:0] base_lane;
  lx_trn_base_t                 base;

  // The engine top holds pready low with its own reset register
  logic                         port_pready;

  always @(posedge clk) top_rst_n <= rst_n;

  assign port_pready     = top_rst_n && pready;

  assign stat.state      = state;
  assign stat.evt        = evt;
  assign stat.result_we  = result_we;
  assign stat.result_idx = result_idx;
  assign stat.result     = result;
  assign stat.base_we    = base_we;
  assign stat.base_point = base_point;
  assign stat.base_lane  = base_lane;
  assign stat.base       = base;

  lx_trn_regs dut (
      .clk     (clk),
      .rst_in_n(top_rst_n),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .paddr   (paddr),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .irq_o   (irq),
      .cfg     (cfg),
      .stat    (stat)
  );

  // Firmware pulses seen at the sequencer side
  int starts;
  int stops;

  always @(posedge clk) begin
    if (stat.run_start) starts++;
    if (stat.run_stop) stops++;
  end

  // ---------------------------------------------------------------------------
  // Register map of the specification
  // ---------------------------------------------------------------------------
  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_W1C
  } access_e;

  typedef struct {
    string           name;
    access_e access;
    int unsigned     mask;
    int unsigned     reset;
  } reg_t;

  reg_t reg_map[int unsigned];

  function automatic void add(input int unsigned addr, input string name, input access_e access,
                              input int unsigned mask, input int unsigned reset);
    reg_map[addr] = '{name: name, access : access, mask: mask, reset: reset};
  endfunction

  // Offsets, types, fields and reset values as the register table gives them
  function automatic void build_map();
    add(12'h000, "ID", ACC_RO, 32'hffff_ffff, 32'h4c54_0100);
    add(12'h004, "CTRL", ACC_RW, (32'h1f << 8) | (1 << 4), 32'h1f << 8);
    add(12'h008, "STATUS", ACC_RO, 32'h0, 32'h0);
    add(12'h00c, "FAIL", ACC_RO, 32'h0, 32'h0);
    for (int k = 0; k < 4; k++) begin
      add(12'h010 + 4 * k, $sformatf("SWEEP%0d", k), ACC_RW, 32'h000f_ffff,
          (1 << 16) | (255 << 8) | 0);
    end
    add(12'h020, "REPEAT", ACC_RW, 32'h0000_0f0f, (4 << 8) | 4);
    add(12'h024, "INTERVAL", ACC_RW, 32'h00ff_ffff, 65536);
    add(12'h028, "SPAN", ACC_RW, 32'h0000_00ff, 4);
    add(12'h02c, "OSC", ACC_RW, 32'h0000_ffff | (32'h1f << 16) | (32'h7f << 24), 0);
    add(12'h030, "MPC", ACC_RW, 32'hffff_ffff, 0);
    add(12'h034, "MODE", ACC_RW, 32'h00ff_ffff, 0);
    add(12'h038, "MR_COUNT", ACC_RW, 32'h0000_000f, 0);
    add(12'h03c, "SEED", ACC_RW, 32'hffff_ffff, 1);
    for (int i = 0; i < 8; i++) add(12'h040 + 4 * i, $sformatf("MR%0d", i), ACC_RW, 32'hffff, 0);
    add(12'h060, "CBT_PAT", ACC_RW, 32'h3f3f_3f3f, 0);
    add(12'h064, "RDC_PAT", ACC_RW, 32'h0000_ffff, 0);
    add(12'h068, "RDC_INV", ACC_RW, 32'h0000_ffff, 0);
    add(12'h070, "IRQ_STATUS", ACC_W1C, 32'h0000_3f03, 0);
    add(12'h074, "IRQ_MASK", ACC_RW, 32'h0000_3f03, 0);
    add(12'h080, "CNT_WINDOW", ACC_RO, 32'h0, 0);
    add(12'h084, "CNT_TRACK", ACC_RO, 32'h0, 0);
    add(12'h088, "CNT_TAKEN", ACC_RO, 32'h0, 0);
    add(12'h08c, "CNT_RDMISS", ACC_RO, 32'h0, 0);
    add(12'h090, "RUN_CYCLES", ACC_RO, 32'h0, 0);
    for (int l = 0; l < 2; l++) add(12'h0a0 + 4 * l, $sformatf("SUM%0d", l), ACC_RO, 32'h0, 0);
    for (int n = 0; n < 8; n++) add(12'h100 + 4 * n, $sformatf("RESULT%0d", n), ACC_RO, 32'h0, 0);
    for (int p = 0; p < 4; p++) begin
      for (int l = 0; l < 2; l++) begin
        add(12'h120 + 8 * p + 4 * l, $sformatf("BASE%0d_%0d", p, l), ACC_RW, 32'h80ff_ffff, 0);
      end
    end
    for (int l = 0; l < 2; l++) add(12'h140 + 4 * l, $sformatf("OSC_LAST%0d", l), ACC_RO, 32'h0, 0);
    for (int p = 0; p < 4; p++) begin
      string fields[11] = '{
          "RL",
          "WL",
          "PHY_RL",
          "T_CCD",
          "T_WTR",
          "T_RTW",
          "T_MRW",
          "T_MRR",
          "T_MPC",
          "T_CBT",
          "T_OSC"
      };
      int widths[11] = '{12, 12, 4, 12, 12, 12, 12, 12, 12, 12, 16};
      for (int w = 0; w < 11; w++) begin
        add(12'h400 + 12'h040 * p + 4 * w, $sformatf("TAB%0d.%s", p, fields[w]), ACC_RW,
            (1 << widths[w]) - 1, 0);
      end
    end
  endfunction

  // Model value of every writable register
  int unsigned model[int unsigned];

  function automatic void model_reset();
    foreach (reg_map[a]) model[a] = reg_map[a].reset;
  endfunction

  function automatic int unsigned strobe_mask(input logic [3:0] strobe);
    int unsigned m;
    m = 0;
    for (int b = 0; b < 4; b++) if (strobe[b]) m |= 32'hff << (8 * b);
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb(input bit write, input int unsigned addr, input int unsigned wdata,
                     input logic [3:0] strobe, output int unsigned rdata, output bit error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_W'(addr);
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(!pready, $sformatf("no wait state at %03h", addr));
    @(negedge clk);
    @(posedge clk);
    check(pready, $sformatf("no ready after one wait state at %03h", addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(input int unsigned addr, input int unsigned data,
                           input logic [3:0] strobe = 4'hf);
    int unsigned rdata;
    bit          error;
    apb(1'b1, addr, data, strobe, rdata, error);
    check(!error, $sformatf("write of %03h got PSLVERR", addr));
    if (reg_map[addr].access == ACC_RW) begin
      model[addr] = (model[addr] & ~(strobe_mask(strobe) & reg_map[addr].mask)) |
          (data & strobe_mask(strobe) & reg_map[addr].mask);
    end
  endtask

  task automatic read_reg(input int unsigned addr, output int unsigned data);
    bit error;
    apb(1'b0, addr, 0, 4'h0, data, error);
    check(!error, $sformatf("read of %03h got PSLVERR", addr));
  endtask

  task automatic expect_reg(input int unsigned addr, input int unsigned want, input string what);
    int unsigned data;
    read_reg(addr, data);
    check(data == want, $sformatf(
          "%s: %s reads %08h, expected %08h", what, reg_map[addr].name, data, want));
  endtask

  function automatic bit mapped(input int unsigned addr);
    return reg_map.exists(addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencer stand-in
  // ---------------------------------------------------------------------------
  task automatic pulse_evt(input lx_trn_evt_t value);
    @(negedge clk);
    evt = value;
    @(negedge clk);
    evt = '0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Expected read value of a status register from the state inputs
  function automatic int unsigned status_value(input int unsigned addr);
    int unsigned v;
    v = 0;
    case (addr)
      12'h008: begin
        v = int'(state.run_busy) | (int'(state.window) << 1) | (int'(state.granted) << 2)
            | (int'(state.cbt_active) << 3) | (int'(state.proc) << 4) | (int'(state.point) << 8)
            | (int'(state.result) << 12) | (int'(state.code) << 16);
      end
      12'h00c: v = int'(state.run_fail) | (int'(state.track_fail) << 8);
      12'h0a0, 12'h0a4: begin
        int                                  l;
        logic [NUM_LANES*NUM_SUMS*SUM_W-1:0] flat;
        l = (addr - 12'h0a0) / 4;
        flat = state.sum;
        v    = int'(flat[(l*NUM_SUMS+SUM_RDQ)*SUM_W+:SUM_W])
            | (int'(flat[(l*NUM_SUMS+SUM_RGATE)*SUM_W+:SUM_W]) << 16);
      end
      12'h140, 12'h144: begin
        int l;
        l = (addr - 12'h140) / 4;
        v = int'(state.osc_count[l]) | (int'(state.osc_step[l]) << 24);
      end
      default: v = 0;
    endcase
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  int unsigned results   [8];
  int unsigned irq_model;

  // A setup phase in cycle 1 of the engine is never answered, and one in
  // cycle 2 is served
  task automatic first_transfer();
    int unsigned data;
    bit          error;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h000;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) begin
      @(negedge clk);
      check(!port_pready, "setup phase in cycle 1 not answered");
    end
    psel    = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!port_pready, "pready low in reset");

    // rst_n is sampled high at the edge ending this cycle, edge 0
    rst_n = 1'b1;
    @(negedge clk);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'h000;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr && (prdata == 32'h4c54_0100), "setup phase in cycle 2 served");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    model_reset();
  endtask

  task automatic reset_values();
    foreach (reg_map[a]) begin
      int unsigned want;
      want = reg_map[a].reset;
      if (reg_map[a].access == ACC_RO && a != 12'h000) want = status_value(a);
      expect_reg(a, want, "reset value");
    end
  endtask

  // Every register with random data and strobes, read back against the model
  task automatic access_types();
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      foreach (reg_map[a]) begin
        int unsigned       data;
        logic        [3:0] strobe;
        data   = $urandom;
        strobe = (round == 0) ? 4'hf : 4'($urandom);
        if (a == 12'h004) data &= ~32'h3;
        if (a == 12'h070) continue;
        write_reg(a, data, strobe);
      end
      foreach (reg_map[a]) begin
        int unsigned want;
        case (reg_map[a].access)
          ACC_RW:  want = model[a];
          ACC_W1C: want = irq_model;
          default: want = (a == 12'h000) ? reg_map[a].reset : status_value(a);
        endcase
        if ((a >= 12'h100) && (a < 12'h120)) want = results[(a-12'h100)/4];
        if ((a >= 12'h080) && (a <= 12'h090)) continue;
        expect_reg(a, want, $sformatf("round %0d", round));
      end
    end
  endtask

  // Configuration seen by the sequencer, with the values taken in place of
  // zero or of a value above its maximum
  task automatic config_fields();
    int unsigned word;
    for (int round = 0; round < FIELD_ROUNDS; round++) begin
      for (int k = 0; k < 4; k++) write_reg(12'h010 + 4 * k, (round == 1) ? 0 : $urandom);
      write_reg(12'h020, (round == 1) ? 0 : (round == 2) ? 32'h0000_0903 : $urandom);
      write_reg(12'h038, (round == 2) ? 15 : $urandom);
      write_reg(12'h03c, (round == 1) ? 0 : $urandom);
      write_reg(12'h004, $urandom & ~32'h3);
      foreach (reg_map[a]) begin
        if ((reg_map[a].access == ACC_RW) && ((a >= 12'h024 && a <= 12'h034) || (a >= 12'h040 &&
            a < 12'h06c) || (a >= 12'h120 && a < 12'h140) || (a >= 12'h400)))
          write_reg(a, $urandom);
      end
      @(negedge clk);
      check(cfg.trn.proc_en == model[12'h004][12:8], "PROC_EN");
      check(cfg.trn.track_en == model[12'h004][4], "TRACK_EN");
      for (int k = 0; k < 4; k++) begin
        word = model[12'h010+4*k];
        check(cfg.trn.sweep[k].first == word[7:0] && cfg.trn.sweep[k].last == word[15:8], $sformatf(
              "SWEEP%0d range", k));
        check(cfg.trn.sweep[k].step == ((word[19:16] == 0) ? 1 : word[19:16]), $sformatf(
              "SWEEP%0d step", k));
      end
      begin
        int repeats;
        int passes;
        word    = model[12'h020];
        repeats = (word[3:0] == 0) ? 1 : word[3:0];
        passes  = (word[11:8] == 0) ? 1 : word[11:8];
        if (passes > repeats) passes = repeats;
        check(cfg.trn.repeats == repeats && cfg.trn.passes == passes, $sformatf(
              "REPEAT %03h gives %0d and %0d", word, cfg.trn.repeats, cfg.trn.passes));
      end
      check(cfg.trn.interval == model[12'h024][23:0], "INTERVAL");
      check(cfg.trn.span == model[12'h028][7:0], "SPAN");
      word = model[12'h02c];
      check(
          cfg.trn.gain == word[15:0] && cfg.trn.shift == word[20:16]
            && cfg.trn.clamp == word[30:24],
          "OSC fields");
      word = model[12'h030];
      check(
          cfg.trn.mpc[MPC_RDC] == word[7:0] && cfg.trn.mpc[MPC_WFF] == word[15:8]
            && cfg.trn.mpc[MPC_RFF] == word[23:16] && cfg.trn.mpc[MPC_OSC] == word[31:24],
          "MPC operands");
      word = model[12'h034];
      check(
          cfg.trn.cbt_set == word[7:0] && cfg.trn.osc_lsb == word[15:8]
            && cfg.trn.osc_msb == word[23:16],
          "MODE fields");
      check(cfg.trn.mr_count == ((model[12'h038] > 8) ? 8 : model[12'h038]), "MR_COUNT");
      for (int i = 0; i < 8; i++) begin
        word = model[12'h040+4*i];
        check(cfg.trn.mr[i].addr == word[7:0] && cfg.trn.mr[i].data == word[15:8], "MR pair");
      end
      word = model[12'h060];
      for (int j = 0; j < 4; j++) check(cfg.trn.cbt_pat[j] == word[8*j+:6], "CBT pattern");
      check(cfg.trn.rdc_pat == model[12'h064][15:0], "RDC_PAT");
      check(cfg.trn.rdc_inv[0] == model[12'h068][7:0] && cfg.trn.rdc_inv[1] == model[12'h068][15:8],
            "RDC_INV");
      check(cfg.trn.seed == ((model[12'h03c] == 0) ? 1 : model[12'h03c]), "SEED");
      for (int p = 0; p < 4; p++) begin
        int unsigned t;
        t = 12'h400 + 12'h040 * p;
        check(
            cfg.trn.point[p].rl == model[t] && cfg.trn.point[p].wl == model[t+4]
              && cfg.trn.point[p].phy_rl == model[t+8] && cfg.trn.point[p].t_ccd == model[t+12]
              && cfg.trn.point[p].t_wtr == model[t+16] && cfg.trn.point[p].t_rtw == model[t+20]
              && cfg.trn.point[p].t_mrw == model[t+24] && cfg.trn.point[p].t_mrr == model[t+28]
              && cfg.trn.point[p].t_mpc == model[t+32] && cfg.trn.point[p].t_cbt == model[t+36]
              && cfg.trn.point[p].t_osc == model[t+40],
            $sformatf("table %0d fields", p));
        for (int l = 0; l < 2; l++) begin
          word = model[12'h120+8*p+4*l];
          check(
              cfg.trn.base[p][l].count == word[15:0] && cfg.trn.base[p][l].code == word[23:16]
                && cfg.trn.base[p][l].valid == word[31],
              $sformatf("BASE %0d lane %0d", p, l));
        end
      end
    end
  endtask

  // Every unmapped word, some misaligned addresses, and nothing changes
  task automatic unmapped();
    int unsigned data;
    bit          error;
    int          count;
    count = 0;
    for (int unsigned a = 0; a < ADDR_SPACE; a += 4) begin
      if (mapped(a)) continue;
      apb(1'b1, a, 32'hffff_ffff, 4'hf, data, error);
      check(error, $sformatf("write of unmapped %03h got no PSLVERR", a));
      if ((a % 64) == 0) begin
        apb(1'b0, a, 0, 4'h0, data, error);
        check(error && (data == 0), $sformatf("read of unmapped %03h", a));
      end
      count++;
    end
    for (int i = 0; i < 16; i++) begin
      int unsigned a;
      a = ($urandom_range(12'h4ff) & ~32'h3) | $urandom_range(3, 1);
      apb(1'b1, a, $urandom, 4'hf, data, error);
      check(error, $sformatf("misaligned write to %03h got no PSLVERR", a));
      apb(1'b0, a, 0, 4'h0, data, error);
      check(error, $sformatf("misaligned read of %03h got no PSLVERR", a));
    end
    check(count > 600, $sformatf("%0d unmapped words tried", count));
    irq_model |= 1 << TIRQ_APB_ERR;
    foreach (reg_map[a]) begin
      if (reg_map[a].access == ACC_RW) expect_reg(a, model[a], "after unmapped writes");
    end
    expect_reg(12'h070, irq_model, "APB_ERR after PSLVERR");
  endtask

  // Sticky bits, masks, write one to clear, and a set that meets a clear
  task automatic interrupts();
    int          bits  [8] = '{0, 1, 8, 9, 10, 11, 12, 13};
    lx_trn_evt_t e;
    int unsigned data;
    bit          error;
    write_reg(12'h070, 32'hffff_ffff);
    irq_model = 0;
    write_reg(12'h074, 0);
    expect_reg(12'h070, 0, "status cleared");
    foreach (bits[i]) begin
      e = '0;
      case (bits[i])
        TIRQ_RUN_DONE:   e.run_done = 1'b1;
        TIRQ_TRACK_DONE: e.track_done = 1'b1;
        TIRQ_RUN_FAIL:   e.run_fail = 1'b1;
        TIRQ_TRACK_FAIL: e.track_fail = 1'b1;
        TIRQ_TAKEN:      e.taken = 1'b1;
        TIRQ_TAKEN_CBT:  e.taken_cbt = 1'b1;
        TIRQ_CHANGED:    e.changed = 1'b1;
        default:         e = '0;
      endcase
      if (bits[i] == TIRQ_APB_ERR) apb(1'b0, 12'h7fc, 0, 4'h0, data, error);
      else pulse_evt(e);
      irq_model |= 1 << bits[i];
      expect_reg(12'h070, irq_model, $sformatf("status bit %0d set", bits[i]));
      check(!irq, "irq low while masked");
      write_reg(12'h074, 1 << bits[i]);
      @(negedge clk);
      check(irq, $sformatf("irq from bit %0d", bits[i]));
      write_reg(12'h070, 1 << bits[i]);
      irq_model &= ~(1 << bits[i]);
      @(negedge clk);
      check(!irq, $sformatf("irq cleared with bit %0d", bits[i]));
      expect_reg(12'h070, irq_model, $sformatf("status bit %0d cleared", bits[i]));
      write_reg(12'h074, 0);
    end

    // A write of one in the cycle of a new event leaves the bit set. The
    // event is raised with PENABLE, in the access cycle that applies the write.
    write_reg(12'h074, 32'hffff_ffff);
    pulse_evt('{run_done: 1'b1, default: 1'b0});
    fork
      write_reg(12'h070, 1 << TIRQ_RUN_DONE);
      begin
        repeat (2) @(negedge clk);
        evt.run_done = 1'b1;
        @(posedge clk);
        check(psel && penable && !pready, "event in the access cycle of the clear");
        @(negedge clk);
        evt.run_done = 1'b0;
      end
    join
    expect_reg(12'h070, 1 << TIRQ_RUN_DONE, "event in the cycle of its clear");
    check(irq, "irq after the event that met the clear");
    write_reg(12'h070, 32'hffff_ffff);
    write_reg(12'h074, 0);
    irq_model = 0;
  endtask

  // Commands, counters, run cycles, results, baselines and status fields
  task automatic sequencer_side();
    int          starts0;
    int          stops0;
    int unsigned run_count;
    int unsigned cycles;
    lx_trn_evt_t e;
    int          n         [4];

    // START and STOP pulse once, read as zero, and need their byte strobe
    starts0 = starts;
    stops0  = stops;
    write_reg(12'h004, model[12'h004] | 32'h1);
    @(negedge clk);
    check(starts == starts0 + 1 && stops == stops0, "START pulses once");
    write_reg(12'h004, model[12'h004] | 32'h2);
    @(negedge clk);
    check(stops == stops0 + 1 && starts == starts0 + 1, "STOP pulses once");
    write_reg(12'h004, 32'h3, 4'b1110);
    @(negedge clk);
    check(starts == starts0 + 1 && stops == stops0 + 1, "START and STOP need their strobe");
    expect_reg(12'h004, model[12'h004], "CTRL reads its command bits as zero");

    // Counters
    for (int i = 0; i < 4; i++) n[i] = $urandom_range(9, 1);
    for (int i = 0; i < 4; i++) begin
      int unsigned c0;
      read_reg(12'h080 + 4 * i, c0);
      repeat (n[i]) begin
        e = '0;
        case (i)
          0:       e.window = 1'b1;
          1:       e.track_done = 1'b1;
          2:       e.taken = 1'b1;
          default: e.rd_missing = 1'b1;
        endcase
        pulse_evt(e);
      end
      expect_reg(12'h080 + 4 * i, c0 + n[i], "counter");
    end

    // Of those events only TRACK_DONE and TAKEN are status bits
    expect_reg(12'h070, (1 << TIRQ_TRACK_DONE) | (1 << TIRQ_TAKEN),
               "status after the counted events");
    write_reg(12'h070, 32'hffff_ffff);

    // Run cycles, from the START write to the end of the run
    cycles = $urandom_range(400, 50);
    @(negedge clk);
    state.run_busy = 1'b0;
    write_reg(12'h004, model[12'h004] | 32'h1);
    @(negedge clk);
    state.run_busy = 1'b1;
    repeat (cycles - 1) @(negedge clk);
    e          = '0;
    e.run_done = 1'b1;
    pulse_evt(e);
    state.run_busy = 1'b0;
    read_reg(12'h090, run_count);
    check((run_count >= cycles - 2) && (run_count <= cycles + 3), $sformatf(
          "RUN_CYCLES %0d for a run of about %0d", run_count, cycles));
    repeat (20) @(negedge clk);
    expect_reg(12'h090, run_count, "RUN_CYCLES holds after the run");
    write_reg(12'h070, 32'hffff_ffff);

    // Results and baselines from the sequencer
    for (int i = 0; i < 16; i++) begin
      lx_trn_run_t r;
      r = lx_trn_run_t'($urandom);
      @(negedge clk);
      result_we           = 1'b1;
      result_idx          = 3'($urandom);
      result              = r;
      results[result_idx] = {r.width, r.centre, r.last, r.first};
      @(negedge clk);
      result_we = 1'b0;
      expect_reg(12'h100 + 4 * result_idx, results[result_idx], "RESULT from the sequencer");
    end
    for (int i = 0; i < 8; i++) begin
      int unsigned a;
      @(negedge clk);
      base_we    = 1'b1;
      base_point = 2'($urandom);
      base_lane  = 1'($urandom);
      base       = lx_trn_base_t'($urandom);
      a          = 12'h120 + 8 * base_point + 4 * base_lane;
      model[a]   = (int'(base.valid) << 31) | (int'(base.code) << 16) | int'(base.count);
      @(negedge clk);
      base_we = 1'b0;
      expect_reg(a, model[a], "BASE from the sequencer");
    end

    // Status fields follow the sequencer's state
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      state = lx_trn_stat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      foreach (reg_map[a]) begin
        if ((reg_map[a].access == ACC_RO) && (a != 12'h000) && !(a >= 12'h080 && a <= 12'h090)
            && !(a >= 12'h100 && a < 12'h120))
          expect_reg(a, status_value(a), "status field");
      end
    end
    state = '0;
  endtask

  // A reset in the middle of a transfer, then a transfer at once
  task automatic reset_mid_transfer();
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h028;
    pwdata  = 32'h77;
    pstrb   = 4'hf;
    rst_n   = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(negedge clk);
      check(!port_pready, "no ready in reset");
    end
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;
    model_reset();
    irq_model = 0;
    for (int n = 0; n < 8; n++) results[n] = 0;
    repeat (2) @(negedge clk);
    expect_reg(12'h028, 4, "SPAN back at its reset value");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(SEED));
    rst_n      = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    paddr      = '0;
    pwdata     = '0;
    pstrb      = '0;
    state      = '0;
    evt        = '0;
    result_we  = 1'b0;
    result_idx = '0;
    result     = '0;
    base_we    = 1'b0;
    base_point = '0;
    base_lane  = '0;
    base       = '0;
    irq_model  = 0;
    for (int n = 0; n < 8; n++) results[n] = 0;
    build_map();
    first_transfer();
    reset_values();
    access_types();
    config_fields();
    unmapped();
    interrupts();
    sequencer_side();
    reset_mid_transfer();
    reset_values();
    finish_test();
  end

endmodule
