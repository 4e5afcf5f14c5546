// =============================================================================
// fsc_env.sv : models of the units around one sequencer
// =============================================================================

module fsc_env
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dram_reset_n,

    lx_cfg_if cfg,
    lx_seq_if seq
);

  // ---------------------------------------------------------------------------
  // Knobs, set by the testbench
  // ---------------------------------------------------------------------------
  lx_point_t   tables             [NUM_POINTS];
  lx_gcfg_t    gcfg;
  int unsigned ack_max = 3;
  int unsigned drain_cycles = 0;
  bit          drain_stuck = 0;
  int unsigned catchup_cycles = 2;
  bit          catchup_stuck = 0;
  bit          queue_full = 0;
  int          hold_at = -1;
  int unsigned load_cycles = 10;
  int unsigned ca_cycles = 2;
  int unsigned wake_cycles = 3;
  int unsigned mrr_cycles = 4;
  string       name = "env";

  // ---------------------------------------------------------------------------
  // Observations
  // ---------------------------------------------------------------------------
  string       log                [         $];
  int          errors = 0;
  int          loads = 0;
  int          clears = 0;
  int          restarts = 0;
  longint      cycle = 0;
  longint      load_cycle = 0;
  longint      sre_cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t %s: %s", $time, name, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Tables and active set
  // ---------------------------------------------------------------------------
  lx_timing_t active;
  int         load_left;
  int         ca_left;
  logic       ca_done;
  logic       load_done;

  assign cfg.gcfg         = gcfg;
  assign cfg.timing       = active;
  assign seq.tab          = tables[seq.tab_point];
  assign seq.load_ca_done = ca_done;
  assign seq.load_done    = load_done;

  // The CA codes are in ca_cycles after the request and the rest load_cycles
  // after it
  always @(posedge clk) begin
    if (!rst_n) begin
      active    <= '0;
      load_left <= -1;
      ca_left   <= -1;
      ca_done   <= 1'b0;
      load_done <= 1'b0;
    end else begin
      ca_done   <= 1'b0;
      load_done <= 1'b0;
      if (seq.load_req) begin
        if (load_left >= 0) fail("load requested during a load");
        active     <= tables[seq.load_point].timing;
        load_left  <= load_cycles;
        ca_left    <= (ca_cycles < load_cycles) ? ca_cycles : load_cycles;
        load_cycle <= cycle;
        loads++;
        log.push_back($sformatf("LOAD %0d", seq.load_point));
      end else begin
        if (load_left > 0) begin
          load_left <= load_left - 1;
        end else if (load_left == 0) begin
          load_left <= -1;
          load_done <= 1'b1;
        end
        if (ca_left > 0) begin
          ca_left <= ca_left - 1;
        end else if (ca_left == 0) begin
          ca_left <= -1;
          ca_done <= 1'b1;
        end
      end
      if (seq.counters_clear) clears++;
      if (seq.ref_restart) restarts++;
    end
  end

  // ---------------------------------------------------------------------------
  // Initialization order
  // ---------------------------------------------------------------------------
  // Cycles of the last initialization's steps, -1 until seen
  longint init_load_req;
  longint init_load_done;
  longint init_pdx_shown;
  longint init_pdx_taken;
  longint init_mrw_shown;
  int     init_wake;
  bit     init_pdx_boot_set;
  logic   init_busy_q;

  always @(posedge clk) begin
    init_busy_q <= rst_n && seq.init_busy;
    if (!rst_n || (seq.init_busy && !init_busy_q)) begin
      init_load_req     <= -1;
      init_load_done    <= -1;
      init_pdx_shown    <= -1;
      init_pdx_taken    <= -1;
      init_mrw_shown    <= -1;
      init_wake         <= 0;
      init_pdx_boot_set <= 1'b0;
    end else if (seq.init_busy) begin
      if (seq.load_req && init_load_req < 0) init_load_req <= cycle;
      if (load_done && init_load_req >= 0 && init_load_done < 0) init_load_done <= cycle;
      if (seq.cmd_req && seq.cmd == CMD_PDX && init_pdx_shown < 0) init_pdx_shown <= cycle;
      if (seq.cmd_req && seq.cmd_ack && seq.cmd == CMD_PDX && init_pdx_taken < 0) begin
        init_pdx_taken    <= cycle;
        init_wake         <= int'(gcfg.init_t5);
        init_pdx_boot_set <= active == tables[seq.load_point].timing;
      end
      if (seq.cmd_req && seq.cmd == CMD_MRW && init_mrw_shown < 0) init_mrw_shown <= cycle;
    end
  end

  // Empty when the boot set was loaded before the PDX was presented, was the
  // active set when the PDX was taken, and the first MRW followed the PDX by
  // at least INIT_T5 cycles
  function automatic string init_order_fault();
    if (init_load_req < 0 || init_load_done < 0) return "boot set not loaded";
    if (init_pdx_shown < 0 || init_pdx_taken < 0) return "no PDX";
    if (init_mrw_shown < 0) return "no MRW";
    if (init_load_req >= init_pdx_shown || init_load_done >= init_pdx_shown)
      return $sformatf(
          "PDX presented in cycle %0d, boot set load requested in cycle %0d and done in cycle %0d",
          init_pdx_shown,
          init_load_req,
          init_load_done
      );
    if (!init_pdx_boot_set) return "PDX taken while the active set was not the boot set";
    if (init_mrw_shown - init_pdx_taken < longint'(init_wake))
      return $sformatf(
          "first MRW presented %0d cycles after the PDX was taken, INIT_T5 %0d",
          init_mrw_shown - init_pdx_taken,
          init_wake
      );
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Drain flags
  // ---------------------------------------------------------------------------
  int   busy_left;
  logic adm_stop_q;
  logic busy;

  assign busy            = drain_stuck || queue_full || (busy_left > 0);
  assign seq.sched_empty = !busy;
  assign seq.port_busy   = {NUM_PORTS{busy}};
  assign seq.port_req    = {NUM_PORTS{queue_full}};
  assign seq.phy_busy    = busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_left  <= 0;
      adm_stop_q <= 1'b0;
    end else begin
      adm_stop_q <= seq.adm_stop;
      if (seq.adm_stop && !adm_stop_q) busy_left <= drain_cycles;
      else if (busy_left > 0) busy_left <= busy_left - 1;
    end
  end

  // No command before the CA codes, and no resume before the last code
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq.cmd_req && seq.cmd_ack && (ca_left >= 0 || seq.load_req))
        fail($sformatf("%s before the CA codes were written", seq.cmd.name()));
      if (adm_stop_q && !seq.adm_stop && load_left >= 0)
        fail("admission resumed before every delay code was written");
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh catch-up
  // ---------------------------------------------------------------------------
  int catchup_count;

  assign seq.ref_catchup_done = seq.ref_catchup && !catchup_stuck &&
      (catchup_count >= catchup_cycles);

  always @(posedge clk) begin
    if (!rst_n || !seq.ref_catchup) catchup_count <= 0;
    else catchup_count <= catchup_count + 1;
  end

  // ---------------------------------------------------------------------------
  // Command acknowledge and power state
  // ---------------------------------------------------------------------------
  lx_pwr_e           pwr;
  int unsigned       ack_wait;
  int                wake_left;
  int                mrr_left;
  logic        [7:0] mrr_addr;
  logic              mrr_valid;
  bit                drained_now;

  // The command numbered hold_at since the log was cleared is not answered
  assign seq.cmd_ack   = seq.cmd_req && (ack_wait == 0) && (log.size() != hold_at);
  assign seq.pwr_state = pwr;
  assign seq.mrr_valid = mrr_valid;
  assign seq.mrr_data  = mrr_addr ^ 8'h5a;
  assign drained_now   = seq.sched_empty && !(|seq.port_busy) && !seq.phy_busy;

  function automatic string command_text(lx_cmd_e cmd, logic [7:0] addr, logic [7:0] data,
                                         logic switch_flag);
    if (cmd == CMD_MRW) return $sformatf("MRW %02h %02h%s", addr, data, switch_flag ? " tFC" : "");
    if (cmd == CMD_MRR) return $sformatf("MRR %02h", addr);
    return cmd.name();
  endfunction

  // Put the channel in an idle power state, as the refresh unit would
  lx_pwr_e idle_target;
  int      idle_asked = 0;
  int      idle_served = 0;

  task automatic idle_enter(input lx_pwr_e state);
    @(posedge clk);
    if (seq.pm_block) fail("idle entry while blocked");
    idle_target = state;
    idle_asked++;
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      pwr       <= PWR_PD;
      ack_wait  <= $urandom_range(0, ack_max);
      wake_left <= -1;
      mrr_left  <= -1;
      mrr_addr  <= '0;
      mrr_valid <= 1'b0;
    end else begin
      mrr_valid <= 1'b0;
      if (idle_served != idle_asked) begin
        idle_served <= idle_asked;
        pwr         <= idle_target;
      end
      if (seq.cmd_req && seq.cmd_ack) begin
        log.push_back(command_text(seq.cmd, seq.cmd_mr_addr, seq.cmd_mr_data, seq.cmd_switch));
        ack_wait <= $urandom_range(0, ack_max);
        if (!dram_reset_n) fail($sformatf("%s with DRAM reset low", seq.cmd.name()));
        case (seq.cmd)
          CMD_SRE: begin
            if (pwr != PWR_ACTIVE) fail("SRE while not active");
            if (!drained_now || !seq.adm_stop) fail("SRE before the channel drained");
            sre_cycle <= cycle;
            pwr       <= PWR_SR;
          end
          CMD_PDE: begin
            if (pwr != PWR_SR) fail("PDE outside self-refresh");
            pwr <= PWR_SRPD;
          end
          CMD_PDX: begin
            if (pwr == PWR_SRPD) pwr <= PWR_SR;
            else if (pwr == PWR_PD) pwr <= PWR_ACTIVE;
            else fail("PDX while not in power-down");
          end
          CMD_SRX: begin
            if (pwr != PWR_SR) fail("SRX outside self-refresh");
            pwr <= PWR_ACTIVE;
          end
          CMD_MRR: begin
            if (pwr != PWR_ACTIVE) fail("MRR while not active");
            mrr_left <= mrr_cycles;
            mrr_addr <= seq.cmd_mr_addr;
          end
          default: begin
            if (pwr != PWR_ACTIVE) fail($sformatf("%s while not active", seq.cmd.name()));
          end
        endcase
      end else if (seq.cmd_req && ack_wait != 0) begin
        ack_wait <= ack_wait - 1;
      end

      // Wake on request
      if (seq.pm_wake && pwr != PWR_ACTIVE && wake_left < 0) begin
        wake_left <= wake_cycles;
      end else if (wake_left > 0) begin
        wake_left <= wake_left - 1;
      end else if (wake_left == 0) begin
        wake_left <= -1;
        pwr       <= PWR_ACTIVE;
      end

      if (mrr_left > 0) begin
        mrr_left <= mrr_left - 1;
      end else if (mrr_left == 0) begin
        mrr_left  <= -1;
        mrr_valid <= 1'b1;
      end
    end
  end

endmodule
