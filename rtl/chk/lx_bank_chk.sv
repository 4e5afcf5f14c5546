// =============================================================================
// lx_bank_chk.sv : command legality checks for the bank unit
// =============================================================================

module lx_bank_chk
  import lx_pkg::*;
(
    input logic clk,
    input logic unit_rst_n,

    input lx_timing_t                  timing,
    input lx_cmd_t    [NUM_PHASES-1:0] slot,

    input logic                    seq_cmd_req,
    input lx_cmd_e                 seq_cmd,
    input logic    [     MR_W-1:0] seq_cmd_mr_addr,
    input logic    [     MR_W-1:0] seq_cmd_mr_data,
    input logic                    seq_cmd_switch,
    input logic                    seq_cmd_ack,
    input logic                    counters_clear,
    input lx_pwr_e                 pwr_state,
    input logic                    ref_enable,
    input logic                    ref_req,
    input logic                    ref_all,
    input logic    [   BANK_W-1:0] ref_bank,
    input logic                    ref_urgent,
    input logic                    ref_ack,
    input logic                    issue_valid,
    input logic    [NUM_BANKS-1:0] open_valid
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  // A time far enough back that no rule reaches it
  localparam longint NEVER = -64'sd1_000_000;
  localparam int NUM_FAW = 4;

  // ---------------------------------------------------------------------------
  // CK-time tracker, own to the checker
  // ---------------------------------------------------------------------------
  longint                  cycle;
  longint                  last_act       [NUM_BANKS];
  longint                  last_pre       [NUM_BANKS];
  longint                  last_rd16      [NUM_BANKS];
  longint                  last_rd32      [NUM_BANKS];
  longint                  last_wr16      [NUM_BANKS];
  longint                  last_wr32      [NUM_BANKS];
  longint                  last_refpb     [NUM_BANKS];
  longint                  act_history    [  NUM_FAW];
  longint                  any_prea;
  longint                  any_pre;
  longint                  any_rd16;
  longint                  any_rd32;
  longint                  any_wr16;
  longint                  any_wr32;
  longint                  any_wrm;
  longint                  any_refpb;
  longint                  any_refab;
  longint                  any_mrw;
  longint                  any_mrr;
  longint                  any_srx;
  longint                  any_pdx;
  longint                  any_switch;
  logic                    switch_acked;
  longint                  srx_due;
  longint                  pdx_due;
  longint                  ca_free;
  logic                    bank_open      [NUM_BANKS];
  logic    [NUM_BANKS-1:0] refreshed;
  lx_pwr_e                 power;

  logic                    viol_ca;
  logic                    viol_bank;
  logic                    viol_power;
  logic                    viol_timing;
  logic                    viol_state_out;

  function automatic longint tim(input logic [TIM_W-1:0] value);
    return longint'(value);
  endfunction

  task automatic forget_times();
    for (int b = 0; b < NUM_BANKS; b++) begin
      last_act[b]   = NEVER;
      last_pre[b]   = NEVER;
      last_rd16[b]  = NEVER;
      last_rd32[b]  = NEVER;
      last_wr16[b]  = NEVER;
      last_wr32[b]  = NEVER;
      last_refpb[b] = NEVER;
    end
    for (int k = 0; k < NUM_FAW; k++) act_history[k] = NEVER;
    any_prea   = NEVER;
    any_pre    = NEVER;
    any_rd16   = NEVER;
    any_rd32   = NEVER;
    any_wr16   = NEVER;
    any_wr32   = NEVER;
    any_wrm    = NEVER;
    any_refpb  = NEVER;
    any_refab  = NEVER;
    any_mrw    = NEVER;
    any_mrr    = NEVER;
    any_srx    = NEVER;
    any_pdx    = NEVER;
    any_switch = NEVER;
  endtask

  // Earliest exit after a counter clear, which restarts tSR and tCKE at the
  // new set without shortening the count from the entry
  function automatic longint exit_due(input longint due, input logic [TIM_W-1:0] value);
    longint restarted;
    restarted = 4 * (cycle + 1) + tim(value);
    return (restarted > due) ? restarted : due;
  endfunction

  // Gap rule: report when t is earlier than from + gap
  function automatic logic early(input longint t, input longint from, input longint gap,
                                 input string rule);
    if (t < from + gap) begin
      $display("%m: %s broken at CK %0d (earlier command at CK %0d, gap %0d)", rule, t, from, gap);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One command against the tracker
  // ---------------------------------------------------------------------------
  task automatic check_command(input lx_cmd_t c, input longint t);
    int     b;
    logic   all_closed;
    longint rcd;
    longint rtw16;
    longint rtw32;
    b          = int'(c.bank);
    all_closed = 1'b1;
    for (int k = 0; k < NUM_BANKS; k++) if (bank_open[k]) all_closed = 1'b0;
    rtw16 = tim(timing.rl) + 8 + tim(timing.t_rtw) - tim(timing.wl);
    rtw32 = tim(timing.rl) + 16 + tim(timing.t_rtw) - tim(timing.wl);
    rcd   = tim(timing.t_rcd);

    // CA bus
    if (t < ca_free) begin
      $display("%m: CA overlap at CK %0d, bus busy to CK %0d", t, ca_free);
      viol_ca = 1'b1;
    end
    ca_free = t + longint'(cmd_ca_len(c.cmd));

    // Power state
    case (power)
      PWR_PD, PWR_SRPD: if (c.cmd != CMD_PDX) viol_power = 1'b1;
      PWR_SR:           if (c.cmd != CMD_PDE && c.cmd != CMD_SRX) viol_power = 1'b1;
      default:          if (c.cmd == CMD_PDX || c.cmd == CMD_SRX) viol_power = 1'b1;
    endcase
    if (viol_power) $display("%m: %s in power state %s at CK %0d", c.cmd.name(), power.name(), t);

    // Rules against any command
    viol_timing |= early(t, any_refab, tim(timing.t_rfc_ab), "REFAB to any (tRFCab)");
    viol_timing |= early(t, any_mrw, tim(timing.t_mrw), "MRW to any (tMRW)");
    viol_timing |= early(t, any_mrr, tim(timing.t_mrr), "MRR to any (tMRR)");
    viol_timing |= early(t, any_pdx, tim(timing.t_xp), "PDX to any (tXP)");
    viol_timing |= early(t, any_switch, tim(timing.t_fc), "set-point switch to any (tFC)");
    if (c.cmd != CMD_PDE) viol_timing |= early(t, any_srx, tim(timing.t_xsr), "SRX to any (tXSR)");

    case (c.cmd)
      CMD_ACT: begin
        if (bank_open[b]) viol_bank = 1'b1;
        viol_timing |= early(t, last_pre[b], tim(timing.t_rp_pb), "PRE to ACT (tRPpb)");
        viol_timing |= early(t, any_prea, tim(timing.t_rp_ab), "PREA to ACT (tRPab)");
        viol_timing |= early(
            t, last_refpb[b], tim(timing.t_rfc_pb), "REFPB to ACT same bank (tRFCpb)"
        );
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (k != b) begin
            viol_timing |= early(t, last_act[k], tim(timing.t_rrd), "ACT to ACT (tRRD)");
            viol_timing |= early(t, last_refpb[k], tim(timing.t_rrd), "REFPB to ACT (tRRD)");
          end
        end
        viol_timing |= early(
            t, act_history[NUM_FAW-1], tim(timing.t_faw), "four-activate window (tFAW)"
        );
        for (int k = NUM_FAW - 1; k > 0; k--) act_history[k] = act_history[k-1];
        act_history[0] = t;
        last_act[b]    = t;
        bank_open[b]   = 1'b1;
      end

      CMD_RD, CMD_WR: begin
        if (!bank_open[b]) viol_bank = 1'b1;
        if (c.addr[3:0] != '0 || (c.bl32 && c.addr[4])) viol_bank = 1'b1;
        if (c.masked && (c.bl32 || c.cmd == CMD_RD)) viol_bank = 1'b1;
        viol_timing |= early(t, last_act[b], rcd, "ACT to column (tRCD)");
        viol_timing |= early(t, any_rd16, tim(timing.t_ccd), "RD16 to column (tCCD)");
        viol_timing |= early(t, any_rd32, 2 * tim(timing.t_ccd), "RD32 to column (2 tCCD)");
        if (c.cmd == CMD_RD) begin
          viol_timing |= early(t, any_wr16, tim(timing.wl) + 8 + tim(timing.t_wtr), "WR16 to RD");
          viol_timing |= early(t, any_wr32, tim(timing.wl) + 16 + tim(timing.t_wtr), "WR32 to RD");
          if (c.bl32) begin
            any_rd32     = t;
            last_rd32[b] = t;
          end else begin
            any_rd16     = t;
            last_rd16[b] = t;
          end
        end else begin
          viol_timing |= early(t, any_rd16, rtw16, "RD16 to WR turnaround");
          viol_timing |= early(t, any_rd32, rtw32, "RD32 to WR turnaround");
          viol_timing |= early(t, any_wr16, tim(timing.t_ccd), "WR16 to WR (tCCD)");
          viol_timing |= early(t, any_wr32, 2 * tim(timing.t_ccd), "WR32 to WR (2 tCCD)");
          if (c.masked) begin
            viol_timing |= early(t, any_wrm, tim(timing.t_ccdmw), "masked WR spacing (tCCDMW)");
            any_wrm = t;
          end
          if (c.bl32) begin
            any_wr32     = t;
            last_wr32[b] = t;
          end else begin
            any_wr16     = t;
            last_wr16[b] = t;
          end
        end
      end

      CMD_PRE, CMD_PREA: begin
        if (c.cmd == CMD_PRE && !bank_open[b]) viol_bank = 1'b1;
        viol_timing |= early(t, any_pre, tim(timing.t_ppd), "PRE to PRE (tPPD)");
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (c.cmd == CMD_PREA || k == b) begin
            viol_timing |= early(t, last_act[k], tim(timing.t_ras), "ACT to PRE (tRAS)");
            viol_timing |= early(t, last_rd16[k], tim(timing.t_rtp), "RD16 to PRE");
            viol_timing |= early(t, last_rd32[k], 8 + tim(timing.t_rtp), "RD32 to PRE");
            viol_timing |= early(
                t, last_wr16[k], tim(timing.wl) + 8 + tim(timing.t_wr), "WR16 to PRE"
            );
            viol_timing |= early(
                t, last_wr32[k], tim(timing.wl) + 16 + tim(timing.t_wr), "WR32 to PRE"
            );
            viol_timing |= early(t, last_refpb[k], tim(timing.t_rfc_pb), "REFPB to PRE (tRFCpb)");
            bank_open[k] = 1'b0;
          end
        end
        any_pre = t;
        if (c.cmd == CMD_PREA) any_prea = t;
        else last_pre[b] = t;
      end

      CMD_REFPB: begin
        if (bank_open[b]) viol_bank = 1'b1;
        viol_timing |= early(t, last_pre[b], tim(timing.t_rp_pb), "PRE to REFPB (tRPpb)");
        viol_timing |= early(t, any_prea, tim(timing.t_rp_ab), "PREA to REFPB (tRPab)");
        viol_timing |= early(
            t, last_refpb[b], tim(timing.t_rfc_pb), "REFPB to REFPB same bank (tRFCpb)"
        );
        viol_timing |= early(t, any_refpb, tim(timing.t_pbr2pbr), "REFPB to REFPB (tPBR2PBR)");
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (k != b)
            viol_timing |= early(t, last_act[k], tim(timing.t_rrd), "ACT to REFPB (tRRD)");
        end
        last_refpb[b] = t;
        any_refpb     = t;
        refreshed[b]  = 1'b1;
      end

      CMD_REFAB, CMD_MRW, CMD_MRR, CMD_SRE: begin
        if (!all_closed) viol_bank = 1'b1;
        viol_timing |= early(t, any_prea, tim(timing.t_rp_ab), "PREA to all-bank command (tRPab)");
        for (int k = 0; k < NUM_BANKS; k++) begin
          viol_timing |=
              early(t, last_refpb[k], tim(timing.t_rfc_pb), "REFPB to all-bank command (tRFCpb)");
        end
        case (c.cmd)
          CMD_REFAB: begin
            any_refab = t;
            refreshed = '1;
          end
          CMD_MRW: begin
            any_mrw = t;
            if (switch_acked) any_switch = t;
          end
          CMD_MRR: any_mrr = t;
          default: begin
            if (refreshed != '1) begin
              $display("%m: SRE at CK %0d without a refresh of every bank since SRX", t);
              viol_power = 1'b1;
            end
            srx_due = t + tim(timing.t_sr);
            power   = PWR_SR;
          end
        endcase
      end

      CMD_SRX: begin
        if (t < srx_due) begin
          $display("%m: SRE to SRX (tSR) broken at CK %0d, allowed from CK %0d", t, srx_due);
          viol_timing = 1'b1;
        end
        any_srx   = t;
        refreshed = '0;
        power     = PWR_ACTIVE;
      end

      CMD_PDE: begin
        pdx_due = t + tim(timing.t_cke);
        power   = (power == PWR_SR) ? PWR_SRPD : PWR_PD;
      end

      CMD_PDX: begin
        if (t < pdx_due) begin
          $display("%m: PDE to PDX (tCKE) broken at CK %0d, allowed from CK %0d", t, pdx_due);
          viol_timing = 1'b1;
        end
        any_pdx = t;
        power   = (power == PWR_SRPD) ? PWR_SR : PWR_ACTIVE;
      end

      default: viol_bank = 1'b1;
    endcase
    if (viol_bank)
      $display("%m: %s bank %0d illegal in its bank state at CK %0d", c.cmd.name(), b, t);
  endtask

  // ---------------------------------------------------------------------------
  // Tracker update, slots in CK order
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    viol_ca        = 1'b0;
    viol_bank      = 1'b0;
    viol_power     = 1'b0;
    viol_timing    = 1'b0;
    viol_state_out = 1'b0;
    if (!rst_n) begin
      cycle     = 0;
      ca_free   = NEVER;
      power     = PWR_PD;
      refreshed = '1;
      for (int b = 0; b < NUM_BANKS; b++) bank_open[b] = 1'b0;
      forget_times();
      srx_due      = NEVER;
      pdx_due      = NEVER;
      switch_acked = 1'b0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        if (slot[p].cmd != CMD_NOP) check_command(slot[p], 4 * cycle + longint'(p));
      end

      // Counter clear, after this cycle's commands
      if (counters_clear) begin
        forget_times();
        srx_due = exit_due(srx_due, timing.t_sr);
        pdx_due = exit_due(pdx_due, timing.t_cke);
      end

      if (pwr_state != power) viol_state_out = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) if (open_valid[b] != bank_open[b]) viol_state_out = 1'b1;
      if (viol_state_out)
        $display("%m: power or open-bank outputs differ from the commands issued");

      // The MRW acknowledged now is in the slots of the next cycle
      switch_acked = seq_cmd_ack && seq_cmd_switch;
      cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot usage
  // ---------------------------------------------------------------------------
  function automatic int count_len(input lx_cmd_t [NUM_PHASES-1:0] s, input logic [2:0] len);
    int n;
    n = 0;
    for (int p = 0; p < NUM_PHASES; p++)
    if (s[p].cmd != CMD_NOP && cmd_ca_len(s[p].cmd) == len) n++;
    return n;
  endfunction

  function automatic logic has_cmd(input lx_cmd_t [NUM_PHASES-1:0] s, input lx_cmd_e c);
    for (int p = 0; p < NUM_PHASES; p++) if (s[p].cmd == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic has_mr(input lx_cmd_t [NUM_PHASES-1:0] s, input lx_cmd_e c,
                                  input logic [MR_W-1:0] addr, input logic [MR_W-1:0] data);
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (s[p].cmd == c && s[p].mr_addr == addr && (c == CMD_MRR || s[p].mr_data == data))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic has_refpb(input lx_cmd_t [NUM_PHASES-1:0] s,
                                     input logic [BANK_W-1:0] bank);
    for (int p = 0; p < NUM_PHASES; p++)
    if (s[p].cmd == CMD_REFPB && s[p].bank == bank) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic is_seq_cmd(input lx_cmd_e c);
    return c inside {CMD_PREA, CMD_REFAB, CMD_MRW, CMD_MRR, CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX};
  endfunction

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_long :
  assert property (@(posedge clk) disable iff (!rst_n) count_len(slot, 3'd4) <= 1);

  a_one_short :
  assert property (@(posedge clk) disable iff (!rst_n) count_len(slot, 3'd2) <= 1);

  a_ca_free :
  assert property (@(posedge clk) disable iff (!rst_n) !viol_ca);

  a_bank_state :
  assert property (@(posedge clk) disable iff (!rst_n) !viol_bank);

  a_power_state :
  assert property (@(posedge clk) disable iff (!rst_n) !viol_power);

  a_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !viol_timing);

  a_state_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !viol_state_out);

  a_slots_nop_in_reset :
  assert property (@(posedge clk) !unit_rst_n |=> count_len(
      slot, 3'd4
  ) == 0 && count_len(
      slot, 3'd2
  ) == 0);

  // Sequence commands
  a_seq_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_req |-> is_seq_cmd(seq_cmd));

  // A request may be withdrawn but never changed while it stands
  a_seq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_cmd_req && !seq_cmd_ack |=> !seq_cmd_req || ($stable(
      seq_cmd
  ) && $stable(
      seq_cmd_switch
  )));

  a_seq_switch_mrw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_cmd_req && seq_cmd_switch |-> seq_cmd == CMD_MRW);

  a_seq_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_ack |-> seq_cmd_req);

  a_seq_ack_issued :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_ack |=> ($past(
      seq_cmd
  ) inside {CMD_MRW, CMD_MRR}) ? has_mr(
      slot, $past(seq_cmd), $past(seq_cmd_mr_addr), $past(seq_cmd_mr_data)
  ) : has_cmd(
      slot, $past(seq_cmd)
  ));

  // Refresh
  a_ref_ack_req :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack |-> ref_req);

  // An urgent refresh request is withdrawn only when refresh is disabled
  a_ref_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ref_req && !ref_ack && ref_enable |=> !ref_enable
                                                       || (ref_req && $stable(
      ref_all
  ) && $stable(
      ref_bank
  )) || (!ref_req && !$past(
      ref_urgent
  )));

  // A refresh reaches the slots only when acknowledged, so a withdrawn one never does
  a_refpb_acked :
  assert property (@(posedge clk) disable iff (!rst_n) has_cmd(
      slot, CMD_REFPB
  ) |-> $past(
      ref_ack && !ref_all
  ));

  a_refab_acked :
  assert property (@(posedge clk) disable iff (!rst_n) has_cmd(
      slot, CMD_REFAB
  ) |-> $past(
      (ref_ack && ref_all) || (seq_cmd_ack && seq_cmd == CMD_REFAB)
  ));

  a_ref_ack_issued :
  assert property (@(posedge clk) disable iff (!rst_n) ref_ack |=> $past(
      ref_all
  ) ? has_cmd(
      slot, CMD_REFAB
  ) : has_refpb(
      slot, $past(ref_bank)
  ));

  // Column issue
  a_issue_column :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |=> has_cmd(
      slot, CMD_RD
  ) || has_cmd(
      slot, CMD_WR
  ));

  a_column_issue_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) has_cmd(
      slot, CMD_RD
  ) || has_cmd(
      slot, CMD_WR
  ) |-> $past(
      issue_valid
  ));

endmodule

bind lx_bank lx_bank_chk u_lx_bank_chk (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .timing         (cfg.timing),
    .slot           (cmd.slot),
    .seq_cmd_req    (seq.cmd_req),
    .seq_cmd        (seq.cmd),
    .seq_cmd_mr_addr(seq.cmd_mr_addr),
    .seq_cmd_mr_data(seq.cmd_mr_data),
    .seq_cmd_switch (seq.cmd_switch),
    .seq_cmd_ack    (seq.cmd_ack),
    .counters_clear (seq.counters_clear),
    .pwr_state      (seq.pwr_state),
    .ref_enable     (seq.ref_enable),
    .ref_req        (refr.ref_req),
    .ref_all        (refr.ref_all),
    .ref_bank       (refr.ref_bank),
    .ref_urgent     (refr.ref_urgent),
    .ref_ack        (refr.ref_ack),
    .issue_valid    (cand.issue_valid),
    .open_valid     (cand.open_valid)
);
