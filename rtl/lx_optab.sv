// =============================================================================
// lx_optab.sv : operating point tables and registers
// =============================================================================

module lx_optab
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Training engine table writes, ready while the window is granted
    input  logic                 trn_tab_valid_i,
    output logic                 trn_tab_ready_o,
    input  logic [DLY_IDX_W-1:0] trn_tab_idx_i,
    input  logic [   CODE_W-1:0] trn_tab_code_i,

    input  logic    [1:0] role_i,
    input  lx_evt_t       evt_i,
    output logic          irq_event_o,
    output logic          irq_error_o,

    lx_cfg_if.src   cfg,
    lx_seq_if.optab seq,
    lx_dly_if.optab dly
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // ---------------------------------------------------------------------------
  // APB transfer
  // ---------------------------------------------------------------------------
  localparam logic [1:0] TABLE_SPACE = 2'b01;
  localparam int TAB_DATA_W = 16;

  logic                  setup_seen;
  logic                  ready;
  logic                  error;
  logic [APB_DATA_W-1:0] read_data;
  logic                  access;
  logic                  is_table;
  logic                  aligned;
  logic                  protect;
  logic                  hit;
  logic                  fault;
  logic                  write;
  logic [APB_DATA_W-1:0] wmask;
  logic                  tab_hit;
  logic [APB_DATA_W-1:0] tab_rdata;
  logic                  regs_hit;
  logic [APB_DATA_W-1:0] regs_rdata;

  // A transfer is served only from a setup phase seen after reset
  assign access   = psel && penable && setup_seen && !ready;
  assign is_table = paddr[11:10] == TABLE_SPACE;
  assign aligned  = paddr[1:0] == 2'b00;
  assign protect  = pwrite && is_table && seq.chg_busy && (paddr[9:8] == seq.chg_target);
  assign hit      = is_table ? (aligned && tab_hit) : regs_hit;
  assign fault    = !hit || protect;
  assign write    = access && pwrite && !fault;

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
      if (psel && !penable) begin
        setup_seen <= 1'b1;
      end else if (ready) begin
        setup_seen <= 1'b0;
      end
      ready <= access;
      if (access) begin
        error     <= fault;
        read_data <= (pwrite || fault) ? '0 : (is_table ? tab_rdata : regs_rdata);
      end
    end
  end

  // PPROT is ignored
  logic unused_prot;
  assign unused_prot = ^pprot;

  assign pready      = ready;
  assign pslverr     = ready && error;
  assign prdata      = ready ? read_data : '0;

  // ---------------------------------------------------------------------------
  // Tables and active set
  // ---------------------------------------------------------------------------
  lx_timing_t                           active;
  logic       [POINT_W-1:0]             code_point;
  logic       [NUM_DLY-1:0][CODE_W-1:0] load_codes;

  lx_optab_tab #(
      .TAB_DATA_W(TAB_DATA_W)
  ) u_tab (
      .clk         (clk),
      .rst_n       (rst_n),
      .point_i     (paddr[9:8]),
      .word_i      (paddr[7:2]),
      .write_i     (write && is_table),
      .wdata_i     (pwdata[TAB_DATA_W-1:0]),
      .wmask_i     (wmask[TAB_DATA_W-1:0]),
      .hit_o       (tab_hit),
      .rdata_o     (tab_rdata),
      .trn_write_i (trn_tab_valid_i && seq.trn_grant),
      .trn_point_i (seq.cur_point),
      .trn_idx_i   (trn_tab_idx_i),
      .trn_code_i  (trn_tab_code_i),
      .view_point_i(seq.tab_point),
      .view_o      (seq.tab),
      .load_i      (seq.load_req),
      .load_point_i(seq.load_point),
      .code_point_i(code_point),
      .active_o    (active),
      .load_codes_o(load_codes)
  );

  assign cfg.timing      = active;
  assign trn_tab_ready_o = seq.trn_grant;

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  logic                 dly_go;
  logic                 dly_write;
  logic [DLY_IDX_W-1:0] dly_idx;
  logic [   CODE_W-1:0] dly_wdata;
  logic                 dly_busy;
  logic [   CODE_W-1:0] dly_rdata;

  lx_optab_dly u_dly (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_i       (seq.load_req),
      .load_point_i (seq.load_point),
      .code_point_o (code_point),
      .codes_i      (load_codes),
      .ca_done_o    (seq.load_ca_done),
      .load_done_o  (seq.load_done),
      .reload_ca_i  (seq.dly_reload_ca),
      .reload_rest_i(seq.dly_reload_rest),
      .fw_hold_i    (seq.dly_hold),
      .fw_go_i      (dly_go),
      .fw_write_i   (dly_write),
      .fw_idx_i     (dly_idx),
      .fw_wdata_i   (dly_wdata),
      .fw_busy_o    (dly_busy),
      .fw_rdata_o   (dly_rdata),
      .dly_req_o    (dly.req),
      .dly_we_o     (dly.we),
      .dly_idx_o    (dly.idx),
      .dly_wdata_o  (dly.wdata),
      .dly_ack_i    (dly.ack),
      .dly_rdata_i  (dly.rdata)
  );

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------
  lx_gcfg_t gcfg;

  lx_optab_regs u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .addr_i       (paddr),
      .write_i      (write && !is_table),
      .wdata_i      (pwdata),
      .wmask_i      (wmask),
      .hit_o        (regs_hit),
      .rdata_o      (regs_rdata),
      .apb_err_i    (access && fault),
      .role_i       (role_i),
      .evt_i        (evt_i),
      .init_busy_i  (seq.init_busy),
      .init_done_i  (seq.init_done),
      .mr_busy_i    (seq.fw_mr_busy),
      .mrr_data_i   (seq.fw_mrr_data),
      .chg_busy_i   (seq.chg_busy),
      .cur_point_i  (seq.cur_point),
      .fsp_op_i     (seq.fsp_op),
      .fsp_wr_i     (seq.fsp_wr),
      .fatal_i      (seq.fatal),
      .last_result_i(seq.last_result),
      .last_cause_i (seq.last_cause),
      .last_target_i(seq.last_target),
      .pwr_state_i  (seq.pwr_state),
      .trn_grant_i  (seq.trn_grant),
      .gcfg_o       (gcfg),
      .irq_event_o  (irq_event_o),
      .irq_error_o  (irq_error_o),
      .init_req_o   (seq.fw_init_req),
      .boot_point_o (seq.fw_boot_point),
      .mr_req_o     (seq.fw_mr_req),
      .mr_read_o    (seq.fw_mr_read),
      .mr_addr_o    (seq.fw_mr_addr),
      .mr_data_o    (seq.fw_mr_data),
      .dly_go_o     (dly_go),
      .dly_write_o  (dly_write),
      .dly_idx_o    (dly_idx),
      .dly_wdata_o  (dly_wdata),
      .dly_busy_i   (dly_busy),
      .dly_rdata_i  (dly_rdata)
  );

  assign cfg.gcfg     = gcfg;
  assign seq.dly_busy = dly_busy;

endmodule
