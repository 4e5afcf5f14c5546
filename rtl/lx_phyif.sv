// =============================================================================
// lx_phyif.sv : PHY command, write and read data paths
// =============================================================================

module lx_phyif
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    lx_cfg_if.dst    cfg,
    lx_seq_if.phyif  seq,
    lx_cmd_if.phyif  cmd,
    lx_wbuf_if.phyif wbuf0,
    lx_wbuf_if.phyif wbuf1,
    lx_wbuf_if.phyif wbuf2,
    lx_rret_if.phyif rret,
    lx_dly_if.phyif  dly,

    output logic [NUM_PHASES-1:0][             3:0] phy_cmd,
    output logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank,
    output logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr,
    output logic [NUM_PHASES-1:0]                   phy_cmd_bl32,
    output logic [NUM_PHASES-1:0]                   phy_cmd_masked,
    output logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr,
    output logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    output logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    input  logic [NUM_PHASES-1:0]                   phy_rddata_valid,
    output logic                                    phy_dly_req,
    output logic                                    phy_dly_we,
    output logic [ DLY_IDX_W-1:0]                   phy_dly_idx,
    output logic [    CODE_W-1:0]                   phy_dly_wdata,
    input  logic                                    phy_dly_ack,
    input  logic [    CODE_W-1:0]                   phy_dly_rdata,

    output logic rd_missing_o,
    output logic rd_unexpected_o
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // ---------------------------------------------------------------------------
  // Command slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_cmd         <= '0;
      phy_cmd_bank    <= '0;
      phy_cmd_addr    <= '0;
      phy_cmd_bl32    <= '0;
      phy_cmd_masked  <= '0;
      phy_cmd_mr_addr <= '0;
      phy_cmd_mr_data <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        phy_cmd[p]         <= cmd.slot[p].cmd;
        phy_cmd_bank[p]    <= cmd.slot[p].bank;
        phy_cmd_addr[p]    <= cmd.slot[p].addr;
        phy_cmd_bl32[p]    <= cmd.slot[p].bl32;
        phy_cmd_masked[p]  <= cmd.slot[p].masked;
        phy_cmd_mr_addr[p] <= cmd.slot[p].mr_addr;
        phy_cmd_mr_data[p] <= cmd.slot[p].mr_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0]                 wbuf_en;
  logic [NUM_PORTS-1:0]                 wbuf_release;
  logic [   SLOT_W-1:0]                 wbuf_slot;
  logic [   BEAT_W-1:0]                 wbuf_beat;
  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] wbuf_data;
  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] wbuf_mask;
  logic                                 write_busy;

  assign wbuf0.rd_en      = wbuf_en[0];
  assign wbuf1.rd_en      = wbuf_en[1];
  assign wbuf2.rd_en      = wbuf_en[2];
  assign wbuf0.rd_release = wbuf_release[0];
  assign wbuf1.rd_release = wbuf_release[1];
  assign wbuf2.rd_release = wbuf_release[2];
  assign wbuf0.rd_slot    = wbuf_slot;
  assign wbuf1.rd_slot    = wbuf_slot;
  assign wbuf2.rd_slot    = wbuf_slot;
  assign wbuf0.rd_beat    = wbuf_beat;
  assign wbuf1.rd_beat    = wbuf_beat;
  assign wbuf2.rd_beat    = wbuf_beat;
  assign wbuf_data        = {wbuf2.rd_data, wbuf1.rd_data, wbuf0.rd_data};
  assign wbuf_mask        = {wbuf2.rd_mask, wbuf1.rd_mask, wbuf0.rd_mask};

  lx_phyif_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot           (cmd.slot),
      .wl             (cfg.timing.wl),
      .rd_en          (wbuf_en),
      .rd_slot        (wbuf_slot),
      .rd_beat        (wbuf_beat),
      .rd_release     (wbuf_release),
      .rd_data        (wbuf_data),
      .rd_mask        (wbuf_mask),
      .phy_wrdata     (phy_wrdata),
      .phy_wrdata_en  (phy_wrdata_en),
      .phy_wrdata_mask(phy_wrdata_mask),
      .busy_o         (write_busy)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic read_busy;

  lx_phyif_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot            (cmd.slot),
      .rl              (cfg.timing.rl),
      .phy_rl          (cfg.timing.phy_rl),
      .phy_rddata      (phy_rddata),
      .phy_rddata_valid(phy_rddata_valid),
      .rret_valid      (rret.valid),
      .rret_port       (rret.port_idx),
      .rret_slot       (rret.slot),
      .rret_beat       (rret.beat),
      .rret_data       (rret.data),
      .rret_err        (rret.err),
      .rret_last       (rret.last),
      .mrr_valid       (seq.mrr_valid),
      .mrr_data        (seq.mrr_data),
      .rd_missing_o    (rd_missing_o),
      .rd_unexpected_o (rd_unexpected_o),
      .busy_o          (read_busy)
  );

  assign seq.phy_busy = write_busy || read_busy;

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  // The request is registered toward the PHY and the ack returns unregistered.
  // In the ack cycle the requester already shows its next request, which is
  // taken at once, so back-to-back codes need no idle cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_dly_req   <= 1'b0;
      phy_dly_we    <= 1'b0;
      phy_dly_idx   <= '0;
      phy_dly_wdata <= '0;
    end else if (!phy_dly_req || phy_dly_ack) begin
      phy_dly_req   <= dly.req;
      phy_dly_we    <= dly.we;
      phy_dly_idx   <= dly.idx;
      phy_dly_wdata <= dly.wdata;
    end
  end

  assign dly.ack   = phy_dly_req && phy_dly_ack;
  assign dly.rdata = phy_dly_rdata;

endmodule
