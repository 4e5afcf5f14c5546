// =============================================================================
// lx_trn_regs_chk.sv : engine register assertions
// =============================================================================

module lx_trn_regs_chk
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  setup_seen,

    // Interrupt
    input logic [APB_DATA_W-1:0] irq_status,
    input logic [APB_DATA_W-1:0] irq_mask,
    input logic                  irq,

    // Commands and configuration
    input logic        run_start,
    input logic        run_stop,
    input lx_trn_cfg_t trn
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------
  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && setup_seen && !pready |=> pready)
  else $error("APB transfer not answered after one wait state");

  a_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else $error("pready high for two cycles");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pready |-> prdata == '0)
  else $error("prdata driven outside a response");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_mask))
  else $error("irq does not follow the masked status");

  a_irq_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status & ~TIRQ_BITS) == '0)
  else $error("undefined interrupt status bit set");

  // ---------------------------------------------------------------------------
  // Commands and configuration
  // ---------------------------------------------------------------------------
  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) run_start |=> !run_start)
  else $error("START longer than one cycle");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) run_stop |=> !run_stop)
  else $error("STOP longer than one cycle");

  logic [NUM_KINDS-1:0] step_zero;

  always_comb begin
    for (int k = 0; k < NUM_KINDS; k++) step_zero[k] = trn.sweep[k].step == '0;
  end

  a_taken_values :
  assert property (@(posedge clk) disable iff (!rst_n)
      (trn.repeats != '0) && (trn.passes != '0) && (trn.passes <= trn.repeats)
      && (step_zero == '0) && (trn.seed != '0)
      && (trn.mr_count <= TRN_MR_CNT_W'(unsigned'(TRN_MR_MAX))))
  else $error("configuration value outside the range that the registers give");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  c_irq_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(irq));

endmodule

bind lx_trn_regs lx_trn_regs_chk u_lx_trn_regs_chk (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .psel      (psel),
    .penable   (penable),
    .pready    (pready),
    .pslverr   (pslverr),
    .prdata    (prdata),
    .setup_seen(setup_seen),
    .irq_status(irq_status),
    .irq_mask  (rw[RW_IRQ_MASK]),
    .irq       (irq_o),
    .run_start (stat.run_start),
    .run_stop  (stat.run_stop),
    .trn       (cfg.trn)
);
