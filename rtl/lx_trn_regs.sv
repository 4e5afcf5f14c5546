// =============================================================================
// lx_trn_regs.sv : engine registers, tables and interrupt
// =============================================================================

module lx_trn_regs
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic irq_o,

    lx_trn_cfg_if.regs  cfg,
    lx_trn_stat_if.regs stat
);

  // Reset is registered once more here, so its net stays within this unit
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int TAB_WORDS = 11;
  localparam int NUM_BASE = NUM_POINTS * NUM_LANES;

  typedef logic [APB_DATA_W-1:0] word_t;


  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  localparam int NUM_RW = 25;
  localparam int RW_CTRL = 0;
  localparam int RW_SWEEP = 1;
  localparam int RW_REPEAT = 5;
  localparam int RW_INTERVAL = 6;
  localparam int RW_SPAN = 7;
  localparam int RW_OSC = 8;
  localparam int RW_MPC = 9;
  localparam int RW_MODE = 10;
  localparam int RW_MR_COUNT = 11;
  localparam int RW_SEED = 12;
  localparam int RW_MR = 13;
  localparam int RW_CBT_PAT = 21;
  localparam int RW_RDC_PAT = 22;
  localparam int RW_RDC_INV = 23;
  localparam int RW_IRQ_MASK = 24;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    word_t                 mask;
    word_t                 reset;
  } rw_spec_t;

  // Offset, writable bits and reset value of each register. The BASE words
  // are held apart, because the sequencer writes them too.
  localparam rw_spec_t RW_SPEC[NUM_RW] = '{
      '{TRN_REG_CTRL, 32'h0000_1f10, 32'h0000_1f00},
      '{TRN_REG_SWEEP + 12'h000, 32'h000f_ffff, 32'h0001_ff00},
      '{TRN_REG_SWEEP + 12'h004, 32'h000f_ffff, 32'h0001_ff00},
      '{TRN_REG_SWEEP + 12'h008, 32'h000f_ffff, 32'h0001_ff00},
      '{TRN_REG_SWEEP + 12'h00c, 32'h000f_ffff, 32'h0001_ff00},
      '{TRN_REG_REPEAT, 32'h0000_0f0f, 32'h0000_0404},
      '{TRN_REG_INTERVAL, 32'h00ff_ffff, 32'h0001_0000},
      '{TRN_REG_SPAN, 32'h0000_00ff, 32'h0000_0004},
      '{TRN_REG_OSC, 32'h7f1f_ffff, 32'h0000_0000},
      '{TRN_REG_MPC, 32'hffff_ffff, 32'h0000_0000},
      '{TRN_REG_MODE, 32'h00ff_ffff, 32'h0000_0000},
      '{TRN_REG_MR_COUNT, 32'h0000_000f, 32'h0000_0000},
      '{TRN_REG_SEED, 32'hffff_ffff, 32'h0000_0001},
      '{TRN_REG_MR + 12'h000, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h004, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h008, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h00c, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h010, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h014, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h018, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_MR + 12'h01c, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_CBT_PAT, 32'h3f3f_3f3f, 32'h0000_0000},
      '{TRN_REG_RDC_PAT, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_RDC_INV, 32'h0000_ffff, 32'h0000_0000},
      '{TRN_REG_IRQ_MASK, TIRQ_BITS, 32'h0000_0000}
  };

  localparam word_t BASE_MASK = 32'h80ff_ffff;
  localparam logic [TRN_MR_CNT_W-1:0] MR_LIST_MAX = TRN_MR_CNT_W'(unsigned'(TRN_MR_MAX));
  localparam logic [SEED_W-1:0] SEED_ZERO_VALUE = 32'd1;

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  logic  setup_seen;
  logic  ready;
  logic  error;
  word_t read_data;
  logic  access;
  logic  hit;
  logic  write;
  word_t wmask;
  word_t rdata;

  // A transfer is served only from a setup phase seen after reset
  assign access = psel && penable && setup_seen && !ready;
  assign write  = access && pwrite && hit;

  for (genvar b = 0; b < APB_DATA_W / 8; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{pstrb[b]}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_seen <= 1'b0;
      ready      <= 1'b0;
      error      <= 1'b0;
      read_data  <= '0;
    end else begin
      if (psel && !penable) setup_seen <= 1'b1;
      else if (ready) setup_seen <= 1'b0;
      ready <= access;
      if (access) begin
        error     <= !hit;
        read_data <= (pwrite || !hit) ? '0 : rdata;
      end
    end
  end

  assign pready  = ready;
  assign pslverr = ready && error;
  assign prdata  = ready ? read_data : '0;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  word_t [  NUM_RW-1:0] rw;
  word_t [NUM_BASE-1:0] base;
  logic  [  NUM_RW-1:0] rw_hit;
  logic  [NUM_BASE-1:0] base_hit;
  logic  [NUM_BASE-1:0] base_seq;

  always_comb begin
    for (int i = 0; i < NUM_RW; i++) rw_hit[i] = paddr == RW_SPEC[i].addr;
    for (int i = 0; i < NUM_BASE; i++) begin
      base_hit[i] = paddr == (TRN_REG_BASE + APB_ADDR_W'(unsigned'(4 * i)));
      base_seq[i] = stat.base_we && ({stat.base_point, stat.base_lane} == 3'(unsigned'(i)));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_RW; i++) begin
      if (!rst_n) rw[i] <= RW_SPEC[i].reset;
      else if (write && rw_hit[i]) rw[i] <= ((rw[i] & ~wmask) | (pwdata & wmask)) & RW_SPEC[i].mask;
    end
  end

  // A sequencer write of a baseline wins over a firmware write in its cycle
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_BASE; i++) begin
      if (!rst_n) base[i] <= '0;
      else if (base_seq[i]) base[i] <= {stat.base.valid, 7'd0, stat.base.code, stat.base.count};
      else if (write && base_hit[i]) base[i] <= ((base[i] & ~wmask) | (pwdata & wmask)) & BASE_MASK;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine tables
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] TAB_END = TRN_TAB_BASE + TRN_TAB_STRIDE * APB_ADDR_W'(
      unsigned'(NUM_POINTS));

  localparam word_t TAB_MASK[TAB_WORDS] = '{
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_000f,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_0fff,
      32'h0000_ffff
  };

  logic [NUM_POINTS-1:0][TAB_WORDS-1:0][OSC_TIME_W-1:0] tab;
  logic                                                 tab_space;
  logic [   POINT_W-1:0]                                tab_point;
  logic [           3:0]                                tab_word;
  logic                                                 tab_hit;

  assign tab_space = (paddr >= TRN_TAB_BASE) && (paddr < TAB_END);
  assign tab_point = paddr[7:6];
  assign tab_word  = paddr[5:2];
  assign tab_hit   = tab_space && (tab_word < 4'(unsigned'(TAB_WORDS)));

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_POINTS; p++) begin
      for (int w = 0; w < TAB_WORDS; w++) begin
        if (!rst_n) begin
          tab[p][w] <= '0;
        end else if (write && tab_hit && (tab_point == POINT_W'(unsigned'(p))) && (tab_word == 4'(unsigned'(w)))) begin
          tab[p][w] <= OSC_TIME_W'(((word_t'(tab[p][w]) & ~wmask) | (pwdata & wmask))
                                   & TAB_MASK[w]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  word_t [NUM_DLY-1:0] result;

  always_ff @(posedge clk) begin
    for (int n = 0; n < NUM_DLY; n++) begin
      if (!rst_n) result[n] <= '0;
      else if (stat.result_we && (stat.result_idx == DLY_IDX_W'(unsigned'(n))))
        result[n] <= {stat.result.width, stat.result.centre, stat.result.last, stat.result.first};
    end
  end

  // ---------------------------------------------------------------------------
  // Run commands
  // ---------------------------------------------------------------------------
  logic ctrl_write;
  logic run_start;
  logic run_stop;

  assign ctrl_write = write && rw_hit[RW_CTRL] && pstrb[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_start <= 1'b0;
      run_stop  <= 1'b0;
    end else begin
      run_start <= ctrl_write && pwdata[CTRL_START];
      run_stop  <= ctrl_write && pwdata[CTRL_STOP];
    end
  end

  assign stat.run_start = run_start;
  assign stat.run_stop  = run_stop;

  // ---------------------------------------------------------------------------
  // Sticky status and interrupt
  // ---------------------------------------------------------------------------
  word_t irq_status;
  word_t irq_set;
  word_t irq_clear;

  always_comb begin
    irq_set                  = '0;
    irq_set[TIRQ_RUN_DONE]   = stat.evt.run_done;
    irq_set[TIRQ_TRACK_DONE] = stat.evt.track_done;
    irq_set[TIRQ_RUN_FAIL]   = stat.evt.run_fail;
    irq_set[TIRQ_TRACK_FAIL] = stat.evt.track_fail;
    irq_set[TIRQ_TAKEN]      = stat.evt.taken;
    irq_set[TIRQ_TAKEN_CBT]  = stat.evt.taken_cbt;
    irq_set[TIRQ_CHANGED]    = stat.evt.changed;
    irq_set[TIRQ_APB_ERR]    = access && !hit;
    irq_clear                = (write && (paddr == TRN_REG_IRQ_STATUS)) ? (pwdata & wmask) : '0;
  end

  // A bit set and cleared in one cycle stays set
  always_ff @(posedge clk) begin
    if (!rst_n) irq_status <= '0;
    else irq_status <= ((irq_status & ~irq_clear) | irq_set) & TIRQ_BITS;
  end

  assign irq_o = |(irq_status & rw[RW_IRQ_MASK]);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] cnt_window;
  logic [CNT_W-1:0] cnt_track;
  logic [CNT_W-1:0] cnt_taken;
  logic [CNT_W-1:0] cnt_rdmiss;
  logic [CNT_W-1:0] run_cycles;
  logic             run_timing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_window <= '0;
      cnt_track  <= '0;
      cnt_taken  <= '0;
      cnt_rdmiss <= '0;
      run_cycles <= '0;
      run_timing <= 1'b0;
    end else begin
      cnt_window <= cnt_window + CNT_W'(stat.evt.window);
      cnt_track  <= cnt_track + CNT_W'(stat.evt.track_done);
      cnt_taken  <= cnt_taken + CNT_W'(stat.evt.taken);
      cnt_rdmiss <= cnt_rdmiss + CNT_W'(stat.evt.rd_missing);

      // Cycles from the accepted START to the end of the run
      if (run_start && !stat.state.run_busy) begin
        run_cycles <= '0;
        run_timing <= 1'b1;
      end else if (run_timing) begin
        run_cycles <= run_cycles + 1'b1;
        if (stat.evt.run_done) run_timing <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  lx_trn_stat_t                                          state;
  word_t                                                 status_word;
  word_t                                                 fail_word;

  logic         [NUM_LANES-1:0][NUM_SUMS-1:0][SUM_W-1:0] sums;

  assign state = stat.state;
  assign sums = state.sum;
  assign status_word = {
    8'd0,
    state.code,
    1'b0,
    state.result,
    2'd0,
    state.point,
    1'b0,
    state.proc,
    state.cbt_active,
    state.granted,
    state.window,
    state.run_busy
  };
  assign fail_word = {16'd0, state.track_fail, state.run_fail};

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    case (paddr)
      TRN_REG_ID:         rdata = TRN_ID_VALUE;
      TRN_REG_STATUS:     rdata = status_word;
      TRN_REG_FAIL:       rdata = fail_word;
      TRN_REG_IRQ_STATUS: rdata = irq_status;
      TRN_REG_CNT_WINDOW: rdata = cnt_window;
      TRN_REG_CNT_TRACK:  rdata = cnt_track;
      TRN_REG_CNT_TAKEN:  rdata = cnt_taken;
      TRN_REG_CNT_RDMISS: rdata = cnt_rdmiss;
      TRN_REG_RUN_CYCLES: rdata = run_cycles;
      default: begin
        hit = 1'b0;
        for (int i = 0; i < NUM_RW; i++) begin
          if (rw_hit[i]) begin
            hit   = 1'b1;
            rdata = rw[i];
          end
        end
        for (int i = 0; i < NUM_BASE; i++) begin
          if (base_hit[i]) begin
            hit   = 1'b1;
            rdata = base[i];
          end
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (paddr == TRN_REG_SUM + APB_ADDR_W'(unsigned'(4 * l))) begin
            hit   = 1'b1;
            rdata = {6'd0, sums[l][SUM_RGATE], 6'd0, sums[l][SUM_RDQ]};
          end
          if (paddr == TRN_REG_OSC_LAST + APB_ADDR_W'(unsigned'(4 * l))) begin
            hit   = 1'b1;
            rdata = {state.osc_step[l], 8'd0, state.osc_count[l]};
          end
        end
        for (int n = 0; n < NUM_DLY; n++) begin
          if (paddr == TRN_REG_RESULT + APB_ADDR_W'(unsigned'(4 * n))) begin
            hit   = 1'b1;
            rdata = result[n];
          end
        end
        if (tab_hit) begin
          hit   = 1'b1;
          rdata = word_t'(tab[tab_point][tab_word]);
        end
      end
    endcase
    if (paddr[1:0] != 2'b00) hit = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  function automatic logic [REPEAT_W-1:0] at_least_one(logic [REPEAT_W-1:0] value);
    return (value == '0) ? REPEAT_W'(1) : value;
  endfunction

  logic [REPEAT_W-1:0] repeats;
  logic [REPEAT_W-1:0] passes;

  assign repeats = at_least_one(rw[RW_REPEAT][3:0]);
  assign passes  = at_least_one(rw[RW_REPEAT][11:8]);

  always_comb begin
    cfg.trn          = '0;
    cfg.trn.proc_en  = rw[RW_CTRL][CTRL_PROC_EN+:NUM_RUN_PROC];
    cfg.trn.track_en = rw[RW_CTRL][CTRL_TRACK_EN];
    for (int k = 0; k < NUM_KINDS; k++) begin
      cfg.trn.sweep[k].first = rw[RW_SWEEP+k][7:0];
      cfg.trn.sweep[k].last = rw[RW_SWEEP+k][15:8];
      cfg.trn.sweep[k].step  = (rw[RW_SWEEP+k][19:16] == '0) ? SWEEP_STEP_W'(1)
          : rw[RW_SWEEP+k][19:16];
    end
    cfg.trn.repeats  = repeats;
    cfg.trn.passes   = (passes > repeats) ? repeats : passes;
    cfg.trn.interval = rw[RW_INTERVAL][INTERVAL_W-1:0];
    cfg.trn.span     = rw[RW_SPAN][CODE_W-1:0];
    cfg.trn.gain     = signed'(rw[RW_OSC][15:0]);
    cfg.trn.shift    = rw[RW_OSC][20:16];
    cfg.trn.clamp    = rw[RW_OSC][30:24];
    for (int m = 0; m < NUM_MPC; m++) cfg.trn.mpc[m] = rw[RW_MPC][8*m+:MR_W];
    cfg.trn.cbt_set  = rw[RW_MODE][7:0];
    cfg.trn.osc_lsb  = rw[RW_MODE][15:8];
    cfg.trn.osc_msb  = rw[RW_MODE][23:16];
    cfg.trn.mr_count = (rw[RW_MR_COUNT][3:0] > MR_LIST_MAX) ? MR_LIST_MAX : rw[RW_MR_COUNT][3:0];
    for (int i = 0; i < TRN_MR_MAX; i++) begin
      cfg.trn.mr[i].addr = rw[RW_MR+i][7:0];
      cfg.trn.mr[i].data = rw[RW_MR+i][15:8];
    end
    for (int j = 0; j < NUM_CBT_PAT; j++) cfg.trn.cbt_pat[j] = rw[RW_CBT_PAT][8*j+:CBT_PAT_W];
    cfg.trn.rdc_pat = rw[RW_RDC_PAT][BURST_BEATS-1:0];
    for (int l = 0; l < NUM_LANES; l++) cfg.trn.rdc_inv[l] = rw[RW_RDC_INV][8*l+:LANE_DATA_W];
    cfg.trn.seed = (rw[RW_SEED] == '0) ? SEED_ZERO_VALUE : rw[RW_SEED];
    for (int p = 0; p < NUM_POINTS; p++) begin
      cfg.trn.point[p].rl     = tab[p][0][TIM_W-1:0];
      cfg.trn.point[p].wl     = tab[p][1][TIM_W-1:0];
      cfg.trn.point[p].phy_rl = tab[p][2][PHYRL_W-1:0];
      cfg.trn.point[p].t_ccd  = tab[p][3][TIM_W-1:0];
      cfg.trn.point[p].t_wtr  = tab[p][4][TIM_W-1:0];
      cfg.trn.point[p].t_rtw  = tab[p][5][TIM_W-1:0];
      cfg.trn.point[p].t_mrw  = tab[p][6][TIM_W-1:0];
      cfg.trn.point[p].t_mrr  = tab[p][7][TIM_W-1:0];
      cfg.trn.point[p].t_mpc  = tab[p][8][TIM_W-1:0];
      cfg.trn.point[p].t_cbt  = tab[p][9][TIM_W-1:0];
      cfg.trn.point[p].t_osc  = tab[p][10];
      for (int l = 0; l < NUM_LANES; l++) begin
        cfg.trn.base[p][l].valid = base[p*NUM_LANES+l][31];
        cfg.trn.base[p][l].code  = base[p*NUM_LANES+l][23:16];
        cfg.trn.base[p][l].count = base[p*NUM_LANES+l][15:0];
      end
    end
  end

endmodule
