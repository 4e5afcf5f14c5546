// =============================================================================
// lx_optab_regs.sv : global registers, status and counters
// =============================================================================

module lx_optab_regs
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic [APB_ADDR_W-1:0] addr_i,
    input  logic                  write_i,
    input  logic [APB_DATA_W-1:0] wdata_i,
    input  logic [APB_DATA_W-1:0] wmask_i,
    output logic                  hit_o,
    output logic [APB_DATA_W-1:0] rdata_o,
    input  logic                  apb_err_i,

    // Status and events
    input  logic            [        1:0] role_i,
    input  lx_evt_t                       evt_i,
    input  logic                          init_busy_i,
    input  logic                          init_done_i,
    input  logic                          mr_busy_i,
    input  logic            [   MR_W-1:0] mrr_data_i,
    input  logic                          chg_busy_i,
    input  logic            [POINT_W-1:0] cur_point_i,
    input  logic                          fsp_op_i,
    input  logic                          fsp_wr_i,
    input  logic                          fatal_i,
    input  lx_dvfs_result_e               last_result_i,
    input  lx_cause_e                     last_cause_i,
    input  logic            [POINT_W-1:0] last_target_i,
    input  lx_pwr_e                       pwr_state_i,
    input  logic                          trn_grant_i,
    output lx_gcfg_t                      gcfg_o,
    output logic                          irq_event_o,
    output logic                          irq_error_o,

    // Firmware commands
    output logic                 init_req_o,
    output logic [  POINT_W-1:0] boot_point_o,
    output logic                 mr_req_o,
    output logic                 mr_read_o,
    output logic [     MR_W-1:0] mr_addr_o,
    output logic [     MR_W-1:0] mr_data_o,
    output logic                 dly_go_o,
    output logic                 dly_write_o,
    output logic [DLY_IDX_W-1:0] dly_idx_o,
    output logic [   CODE_W-1:0] dly_wdata_o,
    input  logic                 dly_busy_i,
    input  logic [   CODE_W-1:0] dly_rdata_i
);

  // ---------------------------------------------------------------------------
  // Read-write register file
  // ---------------------------------------------------------------------------
  localparam int NUM_RW = 22;
  localparam int RW_INIT = 0;
  localparam int RW_ADDRMAP = 1;
  localparam int RW_QUEUE = 2;
  localparam int RW_QOS = 3;
  localparam int RW_PAGE = 4;
  localparam int RW_REFCTL = 5;
  localparam int RW_PDCTL = 6;
  localparam int RW_SRCTL = 7;
  localparam int RW_INIT_T1 = 8;
  localparam int RW_INIT_T3 = 9;
  localparam int RW_INIT_T5 = 10;
  localparam int RW_SPDESC = 11;
  localparam int RW_MRCMD = 12;
  localparam int RW_DLYCMD = 13;
  localparam int RW_TO_DRAIN = 14;
  localparam int RW_TO_HS = 15;
  localparam int RW_TO_PEER = 16;
  localparam int RW_EVENT_MASK = 17;
  localparam int RW_ERROR_MASK = 18;
  localparam int RW_TRNCTL = 19;
  localparam int RW_TRN_LONGEST = 20;
  localparam int RW_TRN_RELEASE = 21;

  localparam logic [APB_ADDR_W-1:0] RW_ADDR[NUM_RW] = '{
      REG_INIT,
      REG_ADDRMAP,
      REG_QUEUE,
      REG_QOS,
      REG_PAGE,
      REG_REFCTL,
      REG_PDCTL,
      REG_SRCTL,
      REG_INIT_T1,
      REG_INIT_T3,
      REG_INIT_T5,
      REG_SPDESC,
      REG_MRCMD,
      REG_DLYCMD,
      REG_TO_DRAIN,
      REG_TO_HS,
      REG_TO_PEER,
      REG_IRQ_EVENT_MASK,
      REG_IRQ_ERROR_MASK,
      REG_TRNCTL,
      REG_TRN_LONGEST,
      REG_TRN_RELEASE
  };

  localparam logic [APB_DATA_W-1:0] RW_MASK[NUM_RW] = '{
      32'h0000_0003,
      32'h0000_0003,
      32'h03ff_3f3f,
      32'h0000_003f,
      32'h0000_ffff,
      32'h007f_7f0f,
      32'h0000_ffff,
      32'h80ff_ffff,
      32'h0000_ffff,
      32'h0000_ffff,
      32'h0000_ffff,
      32'h0000_77ff,
      32'h0001_ffff,
      32'h0001_ff07,
      32'h000f_ffff,
      32'h000f_ffff,
      32'h000f_ffff,
      32'h0000_00ff,
      32'hffff_ff00,
      32'h0000_0003,
      32'h0000_ffff,
      32'h0000_ffff
  };

  localparam logic [APB_DATA_W-1:0] RW_RESET[NUM_RW] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0100_0818,
      32'h0000_0000,
      32'h0000_0040,
      32'h0040_4004,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_760d,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0100,
      32'h0000_0040
  };

  localparam int GO_BIT = 31;
  localparam int START_BIT = 8;
  localparam int MR_READ_BIT = 16;
  localparam int DLY_WRITE_BIT = 16;
  localparam logic [APB_DATA_W-1:0] STATUS_BITS = 32'h003f_ff0f;

  logic [    NUM_RW-1:0][APB_DATA_W-1:0] rw;
  logic [    NUM_RW-1:0]                 rw_write;
  logic [APB_DATA_W-1:0]                 rw_rdata;
  logic                                  rw_hit;
  logic                                  mr_busy;
  logic                                  mr_req;
  logic                                  init_req;

  assign mr_busy = mr_busy_i || mr_req;

  // MRCMD and DLYCMD keep their fields while the command they hold is busy
  always_comb begin
    rw_hit   = 1'b0;
    rw_rdata = '0;
    for (int i = 0; i < NUM_RW; i++) begin
      rw_write[i] = write_i && (addr_i == RW_ADDR[i]);
      if (addr_i == RW_ADDR[i]) begin
        rw_hit   = 1'b1;
        rw_rdata = rw[i];
      end
    end
    rw_write[RW_MRCMD]  = rw_write[RW_MRCMD] && !mr_busy;
    rw_write[RW_DLYCMD] = rw_write[RW_DLYCMD] && !dly_busy_i;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_RW; i++) begin
      if (!rst_n) begin
        rw[i] <= RW_RESET[i];
      end else if (rw_write[i]) begin
        rw[i] <= ((rw[i] & ~wmask_i) | (wdata_i & wmask_i)) & RW_MASK[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command strobes
  // ---------------------------------------------------------------------------
  logic go_written;

  assign go_written = wmask_i[GO_BIT] && wdata_i[GO_BIT];
  assign dly_go_o   = rw_write[RW_DLYCMD] && go_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mr_req   <= 1'b0;
      init_req <= 1'b0;
    end else begin
      mr_req   <= rw_write[RW_MRCMD] && go_written;
      init_req <= rw_write[RW_INIT] && wmask_i[START_BIT] && wdata_i[START_BIT];
    end
  end

  assign init_req_o   = init_req;
  assign boot_point_o = rw[RW_INIT][POINT_W-1:0];
  assign mr_req_o     = mr_req;
  assign mr_addr_o    = rw[RW_MRCMD][7:0];
  assign mr_data_o    = rw[RW_MRCMD][15:8];
  assign mr_read_o    = rw[RW_MRCMD][MR_READ_BIT];
  assign dly_idx_o    = rw[RW_DLYCMD][DLY_IDX_W-1:0];
  assign dly_wdata_o  = rw[RW_DLYCMD][15:8];
  assign dly_write_o  = rw[RW_DLYCMD][DLY_WRITE_BIT];

  // ---------------------------------------------------------------------------
  // Sticky status and interrupts
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] status;
  logic [APB_DATA_W-1:0] status_set;
  logic [APB_DATA_W-1:0] status_clear;

  always_comb begin
    status_set                   = '0;
    status_set[ST_INIT_DONE]     = evt_i.init_done;
    status_set[ST_MR_DONE]       = evt_i.mr_done;
    status_set[ST_CHG_DONE]      = evt_i.chg_done;
    status_set[ST_CHG_ABORT]     = evt_i.chg_abort;
    status_set[ST_DECERR]        = evt_i.decerr;
    status_set[ST_RD_MISSING]    = evt_i.rd_missing;
    status_set[ST_RD_UNEXPECTED] = evt_i.rd_unexpected;
    status_set[ST_APB_ERR]       = apb_err_i;
    status_set[ST_DVFS_REJECT]   = evt_i.dvfs_reject;
    status_set[ST_PMIC_NACK]     = evt_i.pmic_nack;
    status_set[ST_PMIC_TIMEOUT]  = evt_i.pmic_timeout;
    status_set[ST_CLK_NACK]      = evt_i.clk_nack;
    status_set[ST_CLK_TIMEOUT]   = evt_i.clk_timeout;
    status_set[ST_DRAIN_TIMEOUT] = evt_i.drain_timeout;
    status_set[ST_PEER_TIMEOUT]  = evt_i.peer_timeout;
    status_set[ST_FATAL]         = evt_i.fatal;
    status_set[ST_DONE_LATE]     = evt_i.done_late;
    status_set[ST_TRN_TIMEOUT]   = evt_i.trn_timeout;
    status_clear                 = (write_i && addr_i == REG_IRQ_STATUS) ? (wdata_i & wmask_i) : '0;
  end

  // A bit set and cleared in one cycle stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= ((status & ~status_clear) | status_set) & STATUS_BITS;
    end
  end

  assign irq_event_o = |(status & rw[RW_EVENT_MASK] & ST_EVENT_BITS);
  assign irq_error_o = |(status & rw[RW_ERROR_MASK] & ST_ERROR_BITS);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] cnt_change;
  logic [APB_DATA_W-1:0] cnt_abort;
  logic [APB_DATA_W-1:0] cnt_refresh;
  logic [APB_DATA_W-1:0] cnt_rderr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_change  <= '0;
      cnt_abort   <= '0;
      cnt_refresh <= '0;
      cnt_rderr   <= '0;
    end else begin
      cnt_change  <= cnt_change + APB_DATA_W'(evt_i.chg_done);
      cnt_abort   <= cnt_abort + APB_DATA_W'(evt_i.chg_abort);
      cnt_refresh <= cnt_refresh + APB_DATA_W'(evt_i.refresh_issued);
      cnt_rderr   <= cnt_rderr + APB_DATA_W'(evt_i.rd_missing) + APB_DATA_W'(evt_i.rd_unexpected);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] state_word;
  logic [APB_DATA_W-1:0] dvfs_word;

  assign state_word = {
    18'd0,
    trn_grant_i,
    role_i,
    init_busy_i,
    mr_busy,
    fatal_i,
    pwr_state_i,
    fsp_wr_i,
    fsp_op_i,
    cur_point_i,
    chg_busy_i,
    init_done_i
  };
  assign dvfs_word = {24'd0, last_cause_i, last_result_i, last_target_i};

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    case (addr_i)
      REG_ID:          rdata_o = ID_VALUE;
      REG_STATE:       rdata_o = state_word;
      REG_MRCMD:       rdata_o = {mr_busy, rw[RW_MRCMD][GO_BIT-1:0]};
      REG_MRRDATA:     rdata_o = {24'd0, mrr_data_i};
      REG_DLYCMD:      rdata_o = {dly_busy_i, rw[RW_DLYCMD][GO_BIT-1:0]};
      REG_DLYDATA:     rdata_o = {24'd0, dly_rdata_i};
      REG_DVFS:        rdata_o = dvfs_word;
      REG_IRQ_STATUS:  rdata_o = status;
      REG_CNT_CHANGE:  rdata_o = cnt_change;
      REG_CNT_ABORT:   rdata_o = cnt_abort;
      REG_CNT_REFRESH: rdata_o = cnt_refresh;
      REG_CNT_RDERR:   rdata_o = cnt_rderr;
      default: begin
        hit_o   = rw_hit;
        rdata_o = rw_rdata;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Global configuration
  // ---------------------------------------------------------------------------
  always_comb begin
    gcfg_o         = '0;
    gcfg_o.map_brc = rw[RW_ADDRMAP][0];
    gcfg_o.map_xor = rw[RW_ADDRMAP][1];
    gcfg_o.wm_high = rw[RW_QUEUE][QCNT_W-1:0];
    gcfg_o.wm_low  = rw[RW_QUEUE][8+:QCNT_W];
    gcfg_o.age_cap = rw[RW_QUEUE][16+:AGE_W];
    for (int i = 0; i < NUM_PORTS; i++) begin
      gcfg_o.qos[i] = rw[RW_QOS][QOS_W*i+:QOS_W];
    end
    gcfg_o.page_idle    = rw[RW_PAGE][15:0];
    gcfg_o.ref_all_bank = rw[RW_REFCTL][0];
    gcfg_o.ref_rate     = rw[RW_REFCTL][1+:RATE_W];
    gcfg_o.ref_postpone = rw[RW_REFCTL][8+:LIMIT_W];
    gcfg_o.ref_pullin   = rw[RW_REFCTL][16+:LIMIT_W];
    gcfg_o.pd_idle      = rw[RW_PDCTL][15:0];
    gcfg_o.sr_enable    = rw[RW_SRCTL][31];
    gcfg_o.sr_idle      = rw[RW_SRCTL][23:0];
    gcfg_o.init_t1      = rw[RW_INIT_T1][15:0];
    gcfg_o.init_t3      = rw[RW_INIT_T3][15:0];
    gcfg_o.init_t5      = rw[RW_INIT_T5][15:0];
    gcfg_o.sp_addr      = rw[RW_SPDESC][MR_W-1:0];
    gcfg_o.sp_wr_bit    = rw[RW_SPDESC][10:8];
    gcfg_o.sp_op_bit    = rw[RW_SPDESC][14:12];
    gcfg_o.to_drain     = rw[RW_TO_DRAIN][19:0];
    gcfg_o.to_handshake = rw[RW_TO_HS][19:0];
    gcfg_o.to_peer      = rw[RW_TO_PEER][19:0];
    gcfg_o.trn_win_en   = rw[RW_TRNCTL][0];
    gcfg_o.trn_post_en  = rw[RW_TRNCTL][1];
    gcfg_o.trn_longest  = rw[RW_TRN_LONGEST][15:0];
    gcfg_o.trn_release  = rw[RW_TRN_RELEASE][15:0];
  end

endmodule
