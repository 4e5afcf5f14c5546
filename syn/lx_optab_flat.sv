// =============================================================================
// lx_optab_flat.sv : lx_optab with flat ports for layout
// =============================================================================

module lx_optab_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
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

    input  logic    [1:0] role_i,
    input  lx_evt_t       evt_i,
    output logic          irq_event_o,
    output logic          irq_error_o,

    // Training engine table writes
    input  logic                 trn_tab_valid_i,
    output logic                 trn_tab_ready_o,
    input  logic [DLY_IDX_W-1:0] trn_tab_idx_i,
    input  logic [   CODE_W-1:0] trn_tab_code_i,

    // Configuration
    output lx_timing_t timing,
    output lx_gcfg_t   gcfg,

    // Sequencer
    input  logic                          load_req,
    input  logic            [POINT_W-1:0] load_point,
    output logic                          load_done,
    input  logic            [POINT_W-1:0] tab_point,
    output lx_point_t                     tab,
    output logic                          fw_init_req,
    output logic            [POINT_W-1:0] fw_boot_point,
    output logic                          fw_mr_req,
    output logic                          fw_mr_read,
    output logic            [   MR_W-1:0] fw_mr_addr,
    output logic            [   MR_W-1:0] fw_mr_data,
    input  logic                          init_busy,
    input  logic                          init_done,
    input  logic                          fw_mr_busy,
    input  logic            [   MR_W-1:0] fw_mrr_data,
    input  logic                          chg_busy,
    input  logic            [POINT_W-1:0] chg_target,
    input  logic            [POINT_W-1:0] cur_point,
    input  logic                          fsp_op,
    input  logic                          fsp_wr,
    input  logic                          fatal,
    input  lx_dvfs_result_e               last_result,
    input  lx_cause_e                     last_cause,
    input  logic            [POINT_W-1:0] last_target,
    input  lx_pwr_e                       pwr_state,
    output logic                          load_ca_done,
    input  logic                          trn_grant,
    input  logic                          dly_reload_ca,
    input  logic                          dly_reload_rest,
    input  logic                          dly_hold,
    output logic                          dly_busy,

    // Delay-code requests
    output logic                 dly_req,
    output logic                 dly_we,
    output logic [DLY_IDX_W-1:0] dly_idx,
    output logic [   CODE_W-1:0] dly_wdata,
    input  logic                 dly_ack,
    input  logic [   CODE_W-1:0] dly_rdata
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_dly_if dly ();

  assign timing              = cfg.timing;
  assign gcfg                = cfg.gcfg;

  assign seq.load_req        = load_req;
  assign seq.load_point      = load_point;
  assign load_done           = seq.load_done;
  assign seq.tab_point       = tab_point;
  assign tab                 = seq.tab;
  assign fw_init_req         = seq.fw_init_req;
  assign fw_boot_point       = seq.fw_boot_point;
  assign fw_mr_req           = seq.fw_mr_req;
  assign fw_mr_read          = seq.fw_mr_read;
  assign fw_mr_addr          = seq.fw_mr_addr;
  assign fw_mr_data          = seq.fw_mr_data;
  assign seq.init_busy       = init_busy;
  assign seq.init_done       = init_done;
  assign seq.fw_mr_busy      = fw_mr_busy;
  assign seq.fw_mrr_data     = fw_mrr_data;
  assign seq.chg_busy        = chg_busy;
  assign seq.chg_target      = chg_target;
  assign seq.cur_point       = cur_point;
  assign seq.fsp_op          = fsp_op;
  assign seq.fsp_wr          = fsp_wr;
  assign seq.fatal           = fatal;
  assign seq.last_result     = last_result;
  assign seq.last_cause      = last_cause;
  assign seq.last_target     = last_target;
  assign seq.pwr_state       = pwr_state;
  assign load_ca_done        = seq.load_ca_done;
  assign seq.trn_grant       = trn_grant;
  assign seq.dly_reload_ca   = dly_reload_ca;
  assign seq.dly_reload_rest = dly_reload_rest;
  assign seq.dly_hold        = dly_hold;
  assign dly_busy            = seq.dly_busy;

  assign dly_req             = dly.req;
  assign dly_we              = dly.we;
  assign dly_idx             = dly.idx;
  assign dly_wdata           = dly.wdata;
  assign dly.ack             = dly_ack;
  assign dly.rdata           = dly_rdata;

  lx_optab u_optab (
      .clk            (clk),
      .rst_in_n       (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .trn_tab_valid_i(trn_tab_valid_i),
      .trn_tab_ready_o(trn_tab_ready_o),
      .trn_tab_idx_i  (trn_tab_idx_i),
      .trn_tab_code_i (trn_tab_code_i),
      .role_i         (role_i),
      .evt_i          (evt_i),
      .irq_event_o    (irq_event_o),
      .irq_error_o    (irq_error_o),
      .cfg            (cfg),
      .seq            (seq),
      .dly            (dly)
  );

endmodule
