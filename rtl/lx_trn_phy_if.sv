// =============================================================================
// lx_trn_phy_if.sv : engine side of the PHY switch
// =============================================================================

interface lx_trn_phy_if;
  import lx_pkg::*;

  // Command slots, empty slots carry CMD_NOP
  lx_cmd_e [NUM_PHASES-1:0]                   cmd;
  logic    [NUM_PHASES-1:0][      BANK_W-1:0] cmd_bank;
  logic    [NUM_PHASES-1:0][   ROW_MAX_W-1:0] cmd_addr;
  logic    [NUM_PHASES-1:0]                   cmd_bl32;
  logic    [NUM_PHASES-1:0]                   cmd_masked;
  logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_addr;
  logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_data;

  // Write and read data
  logic    [NUM_PHASES-1:0][PHASE_DATA_W-1:0] wrdata;
  logic    [NUM_PHASES-1:0]                   wrdata_en;
  logic    [NUM_PHASES-1:0][PHASE_MASK_W-1:0] wrdata_mask;
  logic    [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rddata;
  logic    [NUM_PHASES-1:0]                   rddata_valid;

  // Delay-code port, request held until the one-cycle acknowledge
  logic                                       dly_req;
  logic                                       dly_we;
  logic    [ DLY_IDX_W-1:0]                   dly_idx;
  logic    [    CODE_W-1:0]                   dly_wdata;
  logic                                       dly_ack;
  logic    [    CODE_W-1:0]                   dly_rdata;

  modport op(
      output cmd,
      output cmd_bank,
      output cmd_addr,
      output cmd_bl32,
      output cmd_masked,
      output cmd_mr_addr,
      output cmd_mr_data,
      output wrdata,
      output wrdata_en,
      output wrdata_mask,
      input rddata,
      input rddata_valid,
      output dly_req,
      output dly_we,
      output dly_idx,
      output dly_wdata,
      input dly_ack,
      input dly_rdata
  );

  modport mux(
      input cmd,
      input cmd_bank,
      input cmd_addr,
      input cmd_bl32,
      input cmd_masked,
      input cmd_mr_addr,
      input cmd_mr_data,
      input wrdata,
      input wrdata_en,
      input wrdata_mask,
      output rddata,
      output rddata_valid,
      input dly_req,
      input dly_we,
      input dly_idx,
      input dly_wdata,
      output dly_ack,
      output dly_rdata
  );
endinterface
