// =============================================================================
// lx_trn_mux_chk.sv : PHY switch assertions
// =============================================================================

module lx_trn_mux_chk
  import lx_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,
    input logic rst_in_n,

    input logic grant,
    input logic dly_eng,

    input logic [NUM_PHASES-1:0][             3:0] eng_cmd,
    input logic [NUM_PHASES-1:0][      BANK_W-1:0] eng_cmd_bank,
    input logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] eng_cmd_addr,
    input logic [NUM_PHASES-1:0]                   eng_cmd_bl32,
    input logic [NUM_PHASES-1:0]                   eng_cmd_masked,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] eng_cmd_mr_addr,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] eng_cmd_mr_data,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] eng_wrdata,
    input logic [NUM_PHASES-1:0]                   eng_wrdata_en,
    input logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] eng_wrdata_mask,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] eng_rddata,
    input logic [NUM_PHASES-1:0]                   eng_rddata_valid,
    input logic                                    eng_dly_req,
    input logic                                    eng_dly_we,
    input logic [ DLY_IDX_W-1:0]                   eng_dly_idx,
    input logic [    CODE_W-1:0]                   eng_dly_wdata,
    input logic                                    eng_dly_ack,
    input logic [    CODE_W-1:0]                   eng_dly_rdata,

    input logic [NUM_PHASES-1:0][             3:0] ctl_cmd,
    input logic [NUM_PHASES-1:0][      BANK_W-1:0] ctl_cmd_bank,
    input logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] ctl_cmd_addr,
    input logic [NUM_PHASES-1:0]                   ctl_cmd_bl32,
    input logic [NUM_PHASES-1:0]                   ctl_cmd_masked,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_cmd_mr_addr,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] ctl_cmd_mr_data,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_wrdata,
    input logic [NUM_PHASES-1:0]                   ctl_wrdata_en,
    input logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] ctl_wrdata_mask,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] ctl_rddata,
    input logic [NUM_PHASES-1:0]                   ctl_rddata_valid,
    input logic                                    ctl_dram_reset_n,
    input logic                                    ctl_dly_req,
    input logic                                    ctl_dly_we,
    input logic [ DLY_IDX_W-1:0]                   ctl_dly_idx,
    input logic [    CODE_W-1:0]                   ctl_dly_wdata,
    input logic                                    ctl_dly_ack,
    input logic [    CODE_W-1:0]                   ctl_dly_rdata,

    input logic [NUM_PHASES-1:0][             3:0] phy_cmd,
    input logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank,
    input logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr,
    input logic [NUM_PHASES-1:0]                   phy_cmd_bl32,
    input logic [NUM_PHASES-1:0]                   phy_cmd_masked,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr,
    input logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    input logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    input logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,
    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    input logic [NUM_PHASES-1:0]                   phy_rddata_valid,
    input logic                                    phy_dram_reset_n,
    input logic                                    phy_dly_req,
    input logic                                    phy_dly_we,
    input logic [ DLY_IDX_W-1:0]                   phy_dly_idx,
    input logic [    CODE_W-1:0]                   phy_dly_wdata,
    input logic                                    phy_dly_ack,
    input logic [    CODE_W-1:0]                   phy_dly_rdata
);

  // Checker reset of the delay-code hand-over, which holds state, from the
  // second cycle after the unit's reset flop rises. The paths with no state
  // are checked in reset too, once a reset has been seen.
  logic rst_n;
  logic unit_rst_q;

  always_ff @(posedge clk) unit_rst_q <= unit_rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n && unit_rst_q),
      .rst_n     (rst_n)
  );

  logic low_seen = 1'b0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    low_seen <= !unit_rst_n;
    if (!unit_rst_n && low_seen) armed <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Sides as the PHY should see them
  // ---------------------------------------------------------------------------
  // The engine's side is idle in reset and for two cycles after the unit's
  // reset flop rises.
  logic eng_live;
  logic eng_req;

  assign eng_live = rst_in_n && unit_rst_q;
  assign eng_req  = eng_live && eng_dly_req;

  logic eng_slots;
  logic ctl_slots;
  logic eng_data;
  logic ctl_data;

  always_comb begin
    eng_slots = 1'b1;
    ctl_slots = 1'b1;
    eng_data  = 1'b1;
    ctl_data  = 1'b1;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (phy_cmd[p] != (eng_live ? eng_cmd[p] : 4'(CMD_NOP))) eng_slots = 1'b0;
      if (phy_cmd_bank[p] != eng_cmd_bank[p] || phy_cmd_addr[p] != eng_cmd_addr[p]
          || phy_cmd_bl32[p] != eng_cmd_bl32[p] || phy_cmd_masked[p] != eng_cmd_masked[p]
          || phy_cmd_mr_addr[p] != eng_cmd_mr_addr[p] || phy_cmd_mr_data[p] != eng_cmd_mr_data[p])
        eng_slots = 1'b0;
      if (phy_cmd[p] != ctl_cmd[p] || phy_cmd_bank[p] != ctl_cmd_bank[p]
          || phy_cmd_addr[p] != ctl_cmd_addr[p] || phy_cmd_bl32[p] != ctl_cmd_bl32[p]
          || phy_cmd_masked[p] != ctl_cmd_masked[p] || phy_cmd_mr_addr[p] != ctl_cmd_mr_addr[p]
          || phy_cmd_mr_data[p] != ctl_cmd_mr_data[p])
        ctl_slots = 1'b0;
      if (phy_wrdata_en[p] != (eng_live && eng_wrdata_en[p]) || phy_wrdata[p] != eng_wrdata[p]
          || phy_wrdata_mask[p] != eng_wrdata_mask[p])
        eng_data = 1'b0;
      if (phy_wrdata_en[p] != ctl_wrdata_en[p] || phy_wrdata[p] != ctl_wrdata[p]
          || phy_wrdata_mask[p] != ctl_wrdata_mask[p])
        ctl_data = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Command slots and write data
  // ---------------------------------------------------------------------------
  a_no_controller_command_granted :
  assert property (@(posedge clk) disable iff (!armed) grant |-> eng_slots)
  else $error("PHY slots are not the engine's while granted");

  a_no_engine_command_ungranted :
  assert property (@(posedge clk) disable iff (!armed) !grant |-> ctl_slots)
  else $error("PHY slots are not the controller's while not granted");

  a_engine_write_data :
  assert property (@(posedge clk) disable iff (!armed) grant |-> eng_data)
  else $error("PHY write data is not the engine's while granted");

  a_controller_write_data :
  assert property (@(posedge clk) disable iff (!armed) !grant |-> ctl_data)
  else $error("PHY write data is not the controller's while not granted");

  a_dram_reset :
  assert property (@(posedge clk) disable iff (!armed) phy_dram_reset_n == ctl_dram_reset_n)
  else $error("DRAM reset does not follow the controller");

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  a_no_controller_read_granted :
  assert property (@(posedge clk) disable iff (!armed) grant |-> ctl_rddata_valid == '0)
  else $error("controller sees a read phase while granted");

  a_no_engine_read_ungranted :
  assert property (@(posedge clk) disable iff (!armed) !grant |-> eng_rddata_valid == '0)
  else $error("engine sees a read phase while not granted");

  a_read_data :
  assert property (@(posedge clk) disable iff (!armed)
      (grant ? eng_rddata_valid : ctl_rddata_valid) == phy_rddata_valid
      && eng_rddata == phy_rddata && ctl_rddata == phy_rddata)
  else $error("read data does not reach its side");

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  // The checker's own view of the last cycle
  logic last_eng_q;
  logic last_open_q;
  logic torn;
  logic owner_req;
  logic owner_fields;

  always_ff @(posedge clk) begin
    last_eng_q  <= dly_eng;
    last_open_q <= phy_dly_req && !phy_dly_ack;
  end

  assign torn = last_open_q && (dly_eng != last_eng_q);
  assign owner_req = dly_eng ? eng_req : ctl_dly_req;
  assign owner_fields = dly_eng ? (phy_dly_we == eng_dly_we && phy_dly_idx == eng_dly_idx
      && phy_dly_wdata == eng_dly_wdata) : (phy_dly_we == ctl_dly_we
      && phy_dly_idx == ctl_dly_idx && phy_dly_wdata == ctl_dly_wdata);

  a_dly_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_dly_req == (owner_req && !torn) && (!phy_dly_req || owner_fields))
  else $error("PHY delay-code request is not its owner's");

  a_dly_ack_controller_request :
  assert property (@(posedge clk) disable iff (!armed) ctl_dly_ack |-> ctl_dly_req)
  else $error("delay-code acknowledge to the controller with no request");

  a_dly_ack_engine_request :
  assert property (@(posedge clk) disable iff (!armed) eng_dly_ack |-> eng_req)
  else $error("delay-code acknowledge to the engine with no request");

  a_dly_ack_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_dly_ack == (phy_dly_ack && !torn && !dly_eng && ctl_dly_req))
      && (eng_dly_ack == (phy_dly_ack && !torn && dly_eng && eng_req)))
  else $error("delay-code acknowledge not delivered to its owner alone");

  a_dly_rdata :
  assert property (@(posedge clk) disable iff (!armed)
      (!ctl_dly_ack || ctl_dly_rdata == phy_dly_rdata)
      && (!eng_dly_ack || eng_dly_rdata == phy_dly_rdata))
  else $error("delay-code read data lost");

  // An access is open at the PHY from its request to its acknowledge, and
  // only its side's reset may withdraw it
  a_dly_switch_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_eng != last_eng_q && last_open_q |-> (last_eng_q ? !eng_req : !ctl_dly_req))
  else $error("delay-code port switched with an access pending at the PHY");

  a_dly_torn_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      torn |-> !phy_dly_req && !ctl_dly_ack && !eng_dly_ack)
  else $error("withdrawn access not followed by an idle cycle at the PHY");

  a_dly_engine_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) grant && (!ctl_dly_req || ($past(
      grant
  ) && $past(
      dly_eng
  ))) |-> dly_eng)
  else $error("delay-code port not the engine's while granted");

  a_dly_controller_outside :
  assert property (@(posedge clk) disable iff (!rst_n) !grant && (!eng_req || (!$past(
      grant
  ) && !$past(
      dly_eng
  ))) |-> !dly_eng)
  else $error("delay-code port not the controller's while not granted");

  a_dly_engine_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) !grant && eng_req && $past(
      dly_eng
  ) && ($past(
      grant
  ) || !$past(
      phy_dly_ack
  )) |-> dly_eng)
  else $error("delay-code port taken from the engine while its request is held");

  a_dly_controller_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) grant && ctl_dly_req && !$past(
      dly_eng
  ) && (!$past(
      grant
  ) || !$past(
      phy_dly_ack
  )) |-> !dly_eng)
  else $error("delay-code port taken from the controller while its request is held");

  a_dly_hand_back :
  assert property (@(posedge clk) disable iff (!rst_n) !grant && !$past(
      grant
  ) && $past(
      phy_dly_ack
  ) |-> !dly_eng)
  else $error("delay-code port kept by the engine after its acknowledge");

  a_dly_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n) grant && $past(
      grant
  ) && $past(
      phy_dly_ack
  ) |-> dly_eng)
  else $error("delay-code port kept by the controller after its acknowledge");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_fall_with_engine_access :
  cover property (@(posedge clk) disable iff (!rst_n)
      !grant && dly_eng && phy_dly_req && !phy_dly_ack);

  c_engine_ack_after_fall :
  cover property (@(posedge clk) disable iff (!rst_n) !grant && eng_dly_ack);

  c_controller_waits_after_fall :
  cover property (@(posedge clk) disable iff (!rst_n) !grant && dly_eng && ctl_dly_req);

  c_rise_with_controller_access :
  cover property (@(posedge clk) disable iff (!rst_n) grant && !dly_eng && ctl_dly_req);

  c_engine_request_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) !grant && !dly_eng && eng_req);

endmodule

bind lx_trn_mux lx_trn_mux_chk u_lx_trn_mux_chk (
    .clk             (clk),
    .unit_rst_n      (rst_n),
    .rst_in_n        (rst_in_n),
    .grant           (grant_i),
    .dly_eng         (dly_eng),
    .eng_cmd         (eng.cmd),
    .eng_cmd_bank    (eng.cmd_bank),
    .eng_cmd_addr    (eng.cmd_addr),
    .eng_cmd_bl32    (eng.cmd_bl32),
    .eng_cmd_masked  (eng.cmd_masked),
    .eng_cmd_mr_addr (eng.cmd_mr_addr),
    .eng_cmd_mr_data (eng.cmd_mr_data),
    .eng_wrdata      (eng.wrdata),
    .eng_wrdata_en   (eng.wrdata_en),
    .eng_wrdata_mask (eng.wrdata_mask),
    .eng_rddata      (eng.rddata),
    .eng_rddata_valid(eng.rddata_valid),
    .eng_dly_req     (eng.dly_req),
    .eng_dly_we      (eng.dly_we),
    .eng_dly_idx     (eng.dly_idx),
    .eng_dly_wdata   (eng.dly_wdata),
    .eng_dly_ack     (eng.dly_ack),
    .eng_dly_rdata   (eng.dly_rdata),
    .ctl_cmd         (ctl_phy_cmd),
    .ctl_cmd_bank    (ctl_phy_cmd_bank),
    .ctl_cmd_addr    (ctl_phy_cmd_addr),
    .ctl_cmd_bl32    (ctl_phy_cmd_bl32),
    .ctl_cmd_masked  (ctl_phy_cmd_masked),
    .ctl_cmd_mr_addr (ctl_phy_cmd_mr_addr),
    .ctl_cmd_mr_data (ctl_phy_cmd_mr_data),
    .ctl_wrdata      (ctl_phy_wrdata),
    .ctl_wrdata_en   (ctl_phy_wrdata_en),
    .ctl_wrdata_mask (ctl_phy_wrdata_mask),
    .ctl_rddata      (ctl_phy_rddata),
    .ctl_rddata_valid(ctl_phy_rddata_valid),
    .ctl_dram_reset_n(ctl_phy_dram_reset_n),
    .ctl_dly_req     (ctl_phy_dly_req),
    .ctl_dly_we      (ctl_phy_dly_we),
    .ctl_dly_idx     (ctl_phy_dly_idx),
    .ctl_dly_wdata   (ctl_phy_dly_wdata),
    .ctl_dly_ack     (ctl_phy_dly_ack),
    .ctl_dly_rdata   (ctl_phy_dly_rdata),
    .phy_cmd         (phy_cmd),
    .phy_cmd_bank    (phy_cmd_bank),
    .phy_cmd_addr    (phy_cmd_addr),
    .phy_cmd_bl32    (phy_cmd_bl32),
    .phy_cmd_masked  (phy_cmd_masked),
    .phy_cmd_mr_addr (phy_cmd_mr_addr),
    .phy_cmd_mr_data (phy_cmd_mr_data),
    .phy_wrdata      (phy_wrdata),
    .phy_wrdata_en   (phy_wrdata_en),
    .phy_wrdata_mask (phy_wrdata_mask),
    .phy_rddata      (phy_rddata),
    .phy_rddata_valid(phy_rddata_valid),
    .phy_dram_reset_n(phy_dram_reset_n),
    .phy_dly_req     (phy_dly_req),
    .phy_dly_we      (phy_dly_we),
    .phy_dly_idx     (phy_dly_idx),
    .phy_dly_wdata   (phy_dly_wdata),
    .phy_dly_ack     (phy_dly_ack),
    .phy_dly_rdata   (phy_dly_rdata)
);
