// =============================================================================
// lx_optab_chk.sv : register block and table load assertions
// =============================================================================

module lx_optab_chk
  import lx_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  access,
    input logic                  hit,
    input logic                  tab_write,

    // Sequencer
    input logic               chg_busy,
    input logic [POINT_W-1:0] chg_target,
    input logic               load_req,
    input logic               load_done,
    input logic               fw_mr_req,
    input logic               fw_mr_busy,
    input logic               trn_grant,
    input logic [POINT_W-1:0] cur_point,
    input logic               reload_ca,
    input logic               reload_rest,
    input logic               load_ca_done,
    input logic               dly_hold,
    input logic               dly_fw,

    // Engine table writes and the codes of the active point
    input logic                             tab_valid,
    input logic                             tab_ready,
    input logic [DLY_IDX_W-1:0]             tab_idx,
    input logic [   CODE_W-1:0]             tab_code,
    input logic [  NUM_DLY-1:0][CODE_W-1:0] active_codes,
    input logic                             apb_same_code,

    // Delay-code port
    input logic                 dly_req,
    input logic                 dly_we,
    input logic [DLY_IDX_W-1:0] dly_idx,
    input logic [   CODE_W-1:0] dly_wdata,
    input logic                 dly_ack,

    // Status
    input logic                  evt_chg_done,
    input logic                  evt_chg_abort,
    input logic                  evt_fatal,
    input logic [APB_DATA_W-1:0] status
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_ready_reset :
  assert property (@(posedge clk) !unit_rst_n |=> !pready)
  else $error("PREADY high in or just after reset");

  a_ready_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) psel && $rose(penable) |-> !pready)
  else $error("transfer completed with no wait state");

  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) access |=> pready)
  else $error("transfer not completed after one wait state");

  a_slverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n) access && !hit |=> pslverr)
  else $error("unmapped address 0x%03h answered without PSLVERR", $past(paddr));

  a_master_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=>
      psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else $error("APB master changed a transfer before PREADY");

  // ---------------------------------------------------------------------------
  // Target table protection
  // ---------------------------------------------------------------------------
  a_target_protected :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_write && chg_busy |-> paddr[9:8] != chg_target)
  else $error("table %0d written during a change to it", chg_target);

  a_target_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (paddr[11:10] == 2'b01) && chg_busy && (paddr[9:8] == chg_target)
      |=> pslverr)
  else $error("write to the target table answered without PSLVERR");

  // ---------------------------------------------------------------------------
  // Load and delay codes
  // ---------------------------------------------------------------------------
  logic load_open;
  logic ca_open;

  always_ff @(posedge clk) begin
    if (!rst_n) load_open <= 1'b0;
    else if (load_req || reload_rest) load_open <= 1'b1;
    else if (load_done) load_open <= 1'b0;
    if (!rst_n) ca_open <= 1'b0;
    else if (load_req || reload_ca) ca_open <= 1'b1;
    else if (load_ca_done) ca_open <= 1'b0;
  end

  a_load_done :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_open)
  else $error("load done with no load requested");

  a_ca_done :
  assert property (@(posedge clk) disable iff (!rst_n) load_ca_done |-> ca_open)
  else $error("CA codes done with no load or reload requested");

  // A firmware code access never starts while a window holds it
  a_dly_held :
  assert property (@(posedge clk) disable iff (!rst_n) dly_hold |-> !dly_fw)
  else $error("firmware code access started while held");

  // ---------------------------------------------------------------------------
  // Engine table writes
  // ---------------------------------------------------------------------------
  a_tab_ready_grant :
  assert property (@(posedge clk) disable iff (!rst_n) tab_ready == trn_grant)
  else $error("table write ready differs from the grant");

  a_tab_ready_reset :
  assert property (@(posedge clk) !unit_rst_n |=> !tab_ready)
  else $error("table write ready high in or just after reset");

  // An accepted code is in the active point's table in the next cycle,
  // unless an APB write of that code took effect in the same cycle
  a_tab_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_valid && tab_ready && !apb_same_code |=> active_codes[$past(
      tab_idx
  )] == $past(
      tab_code
  ))
  else $error("engine code not written into the active point's table");

  a_dly_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_req && !dly_ack |=> dly_ack || (dly_req && $stable(
      dly_we
  ) && $stable(
      dly_idx
  ) && $stable(
      dly_wdata
  )))
  else $error("delay-code request changed before its acknowledge");

  // ---------------------------------------------------------------------------
  // Firmware commands and status
  // ---------------------------------------------------------------------------
  a_mr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fw_mr_req |-> !fw_mr_busy ##1 !fw_mr_req)
  else $error("MR command issued while one is busy");

  a_sticky_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_chg_done || evt_chg_abort || evt_fatal |=>
      (!$past(
      evt_chg_done
  ) || status[ST_CHG_DONE]) && (!$past(
      evt_chg_abort
  ) || status[ST_CHG_ABORT]) && (!$past(
      evt_fatal
  ) || status[ST_FATAL]))
  else $error("status event not recorded");

endmodule

bind lx_optab lx_optab_chk u_lx_optab_chk (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .access       (access),
    .hit          (hit),
    .tab_write    (write && is_table),
    .chg_busy     (seq.chg_busy),
    .chg_target   (seq.chg_target),
    .load_req     (seq.load_req),
    .load_done    (seq.load_done),
    .fw_mr_req    (seq.fw_mr_req),
    .fw_mr_busy   (seq.fw_mr_busy),
    .trn_grant    (seq.trn_grant),
    .cur_point    (seq.cur_point),
    .reload_ca    (seq.dly_reload_ca),
    .reload_rest  (seq.dly_reload_rest),
    .load_ca_done (seq.load_ca_done),
    .dly_hold     (seq.dly_hold),
    .dly_fw       (u_dly.fw_start),
    .tab_valid    (trn_tab_valid_i),
    .tab_ready    (trn_tab_ready_o),
    .tab_idx      (trn_tab_idx_i),
    .tab_code     (trn_tab_code_i),
    .active_codes (u_tab.shadow[seq.cur_point].dly),
    .apb_same_code(u_tab.apb_same_code),
    .dly_req      (dly.req),
    .dly_we       (dly.we),
    .dly_idx      (dly.idx),
    .dly_wdata    (dly.wdata),
    .dly_ack      (dly.ack),
    .evt_chg_done (evt_i.chg_done),
    .evt_chg_abort(evt_i.chg_abort),
    .evt_fatal    (evt_i.fatal),
    .status       (u_regs.status)
);
