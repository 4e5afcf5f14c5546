// =============================================================================
// lx_trn_mux.sv : PHY switch between controller and engine
// =============================================================================

module lx_trn_mux
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    input logic grant_i,

    lx_trn_phy_if.mux eng,

    // Controller side
    input  logic [NUM_PHASES-1:0][             3:0] ctl_phy_cmd,
    input  logic [NUM_PHASES-1:0][      BANK_W-1:0] ctl_phy_cmd_bank,
    input  logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] ctl_phy_cmd_addr,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_cmd_bl32,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_cmd_masked,
    input  logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_phy_cmd_mr_addr,
    input  logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_phy_cmd_mr_data,
    input  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_phy_wrdata,
    input  logic [NUM_PHASES-1:0]                   ctl_phy_wrdata_en,
    input  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] ctl_phy_wrdata_mask,
    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_phy_rddata,
    output logic [NUM_PHASES-1:0]                   ctl_phy_rddata_valid,
    input  logic                                    ctl_phy_dram_reset_n,
    input  logic                                    ctl_phy_dly_req,
    input  logic                                    ctl_phy_dly_we,
    input  logic [ DLY_IDX_W-1:0]                   ctl_phy_dly_idx,
    input  logic [    CODE_W-1:0]                   ctl_phy_dly_wdata,
    output logic                                    ctl_phy_dly_ack,
    output logic [    CODE_W-1:0]                   ctl_phy_dly_rdata,

    // PHY side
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
    output logic                                    phy_dram_reset_n,
    output logic                                    phy_dly_req,
    output logic                                    phy_dly_we,
    output logic [ DLY_IDX_W-1:0]                   phy_dly_idx,
    output logic [    CODE_W-1:0]                   phy_dly_wdata,
    input  logic                                    phy_dly_ack,
    input  logic [    CODE_W-1:0]                   phy_dly_rdata
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  // The engine's side is held idle from the first cycle of reset up to and
  // including cycle 2 after it. The incoming reset covers the cycles before
  // this unit's reset flop falls, and a flop one stage behind it the cycles
  // after it rises.
  logic live_q;
  logic eng_live;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign eng_live = rst_in_n && live_q;

  // ---------------------------------------------------------------------------
  // Command slots and write data
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (grant_i) begin
        phy_cmd[p]         = eng_live ? eng.cmd[p] : CMD_NOP;
        phy_cmd_bank[p]    = eng.cmd_bank[p];
        phy_cmd_addr[p]    = eng.cmd_addr[p];
        phy_cmd_bl32[p]    = eng.cmd_bl32[p];
        phy_cmd_masked[p]  = eng.cmd_masked[p];
        phy_cmd_mr_addr[p] = eng.cmd_mr_addr[p];
        phy_cmd_mr_data[p] = eng.cmd_mr_data[p];
        phy_wrdata[p]      = eng.wrdata[p];
        phy_wrdata_en[p]   = eng_live && eng.wrdata_en[p];
        phy_wrdata_mask[p] = eng.wrdata_mask[p];
      end else begin
        phy_cmd[p]         = ctl_phy_cmd[p];
        phy_cmd_bank[p]    = ctl_phy_cmd_bank[p];
        phy_cmd_addr[p]    = ctl_phy_cmd_addr[p];
        phy_cmd_bl32[p]    = ctl_phy_cmd_bl32[p];
        phy_cmd_masked[p]  = ctl_phy_cmd_masked[p];
        phy_cmd_mr_addr[p] = ctl_phy_cmd_mr_addr[p];
        phy_cmd_mr_data[p] = ctl_phy_cmd_mr_data[p];
        phy_wrdata[p]      = ctl_phy_wrdata[p];
        phy_wrdata_en[p]   = ctl_phy_wrdata_en[p];
        phy_wrdata_mask[p] = ctl_phy_wrdata_mask[p];
      end
    end
  end

  assign phy_dram_reset_n     = ctl_phy_dram_reset_n;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  assign ctl_phy_rddata       = phy_rddata;
  assign ctl_phy_rddata_valid = grant_i ? '0 : phy_rddata_valid;
  assign eng.rddata           = phy_rddata;
  assign eng.rddata_valid     = grant_i ? phy_rddata_valid : '0;

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  // The port follows the grant, but the side that held it in the last cycle
  // keeps it while its request stays high, up to and including the cycle of
  // its acknowledge, so an access is never cut at the PHY. At a grant edge
  // this includes a request raised just after an acknowledge, since its side
  // raised it before it could see the edge. In reset the engine has no
  // request, so the controller is taken to hold the port.
  logic eng_req;
  logic dly_eng;
  logic eng_kept_q;
  logic ctl_kept_q;

  assign eng_req = eng_live && eng.dly_req;

  always_comb begin
    if (grant_i) dly_eng = !(ctl_kept_q && ctl_phy_dly_req);
    else dly_eng = eng_kept_q && eng_req;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_kept_q <= 1'b0;
      ctl_kept_q <= 1'b1;
    end else begin
      eng_kept_q <= dly_eng && (grant_i || !phy_dly_ack);
      ctl_kept_q <= !dly_eng && (!grant_i || !phy_dly_ack);
    end
  end

  // Torn access
  // Only a reset withdraws a request before its acknowledge. The port then
  // passes on with one idle cycle at the PHY, so that the PHY drops the old
  // access, and an acknowledge in that cycle, which belongs to the old access,
  // reaches neither side.
  logic eng_last_q;
  logic open_q;
  logic torn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_last_q <= 1'b0;
      open_q     <= 1'b0;
    end else begin
      eng_last_q <= dly_eng;
      open_q     <= phy_dly_req && !phy_dly_ack;
    end
  end

  assign torn              = open_q && (dly_eng != eng_last_q);

  // Request and answer
  assign phy_dly_req       = !torn && (dly_eng ? eng_req : ctl_phy_dly_req);
  assign phy_dly_we        = dly_eng ? eng.dly_we : ctl_phy_dly_we;
  assign phy_dly_idx       = dly_eng ? eng.dly_idx : ctl_phy_dly_idx;
  assign phy_dly_wdata     = dly_eng ? eng.dly_wdata : ctl_phy_dly_wdata;

  assign ctl_phy_dly_ack   = phy_dly_ack && !torn && !dly_eng && ctl_phy_dly_req;
  assign ctl_phy_dly_rdata = phy_dly_rdata;
  assign eng.dly_ack       = phy_dly_ack && !torn && dly_eng && eng_req;
  assign eng.dly_rdata     = phy_dly_rdata;

endmodule
