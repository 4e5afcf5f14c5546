// =============================================================================
// trn_op_phy.sv : PHY and DRAM stand-in of the operation unit testbench
// =============================================================================

module trn_op_phy
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import trn_op_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic grant,

    input lx_trn_cfg_t            trn,
    input logic        [MR_W-1:0] desc_addr,

    input lx_cmd_e [NUM_PHASES-1:0]                   cmd,
    input logic    [NUM_PHASES-1:0][   ROW_MAX_W-1:0] cmd_addr,
    input logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_addr,
    input logic    [NUM_PHASES-1:0][        MR_W-1:0] cmd_mr_data,
    input logic    [NUM_PHASES-1:0][PHASE_DATA_W-1:0] wrdata,
    input logic    [NUM_PHASES-1:0]                   wrdata_en,
    input logic    [NUM_PHASES-1:0][PHASE_MASK_W-1:0] wrdata_mask,

    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rddata,
    output logic [NUM_PHASES-1:0]                   rddata_valid,

    input  logic                 dly_req,
    input  logic                 dly_we,
    input  logic [DLY_IDX_W-1:0] dly_idx,
    input  logic [   CODE_W-1:0] dly_wdata,
    output logic                 dly_ack,
    output logic [   CODE_W-1:0] dly_rdata
);

  // ---------------------------------------------------------------------------
  // State set by the testbench
  // ---------------------------------------------------------------------------
  // Latencies of the point in use, eyes per delay-code index, fault list
  int                                           rl = 14;
  int                                           wl = 8;
  int                                           phy_rl = 2;
  int                                           ack_max = 3;
  int                                           eye_centre         [NUM_DLY];
  int                                           eye_half           [NUM_DLY];
  logic    [      CODE_W-1:0]                   codes              [NUM_DLY];
  logic    [      CODE_W-1:0]                   table_codes        [NUM_DLY];
  logic    [   NUM_LANES-1:0][       OSC_W-1:0] osc_base;
  fault_t                                       faults             [      $];

  // ---------------------------------------------------------------------------
  // State seen by the testbench
  // ---------------------------------------------------------------------------
  int                                           cycle = 0;
  logic                                         training = 1'b0;
  int                                           errors = 0;
  int                                           checks = 0;
  cmd_t                                         commands           [      $];
  read_t                                        reads              [      $];
  phase_t                                       delivered          [      $];
  access_t                                      accesses           [      $];
  logic    [BURST_PHASES-1:0][PHASE_DATA_W-1:0] wff_sent           [      $];
  logic    [BURST_PHASES-1:0]                   wff_seen           [      $];
  logic    [   NUM_LANES-1:0][       OSC_W-1:0] osc_count;
  logic    [        MR_W-1:0]                   mode_reg           [    256];

  phase_t                                       stream             [      $];
  int                                           stream_last = 0;
  int                                           last_deadline = 0;
  int                                           lost = 0;
  int                                           wff_start          [      $];
  int                                           ack_wait = 0;
  int                                           ack_first = 0;
  logic                                         ack_pending = 1'b0;

  task automatic model_error(input string message);
    errors++;
    $display("ERROR %0t: PHY model: %s", $time, message);
  endtask

  function automatic int code_distance(input int idx);
    int offset;
    offset = int'(codes[idx]) - eye_centre[idx];
    if (offset < 0) offset = -offset;
    return (offset > eye_half[idx]) ? offset - eye_half[idx] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  // The acknowledge comes 0 to ack_max cycles after a request is first seen
  assign dly_ack   = dly_req && ack_pending && (ack_wait == 0);
  assign dly_rdata = codes[dly_idx];

  always @(posedge clk) begin
    if (dly_req && !ack_pending) begin
      ack_pending <= 1'b1;
      ack_wait    <= $urandom_range(ack_max);
      ack_first   <= cycle;
    end else if (dly_ack) begin
      ack_pending <= 1'b0;
      accesses.push_back('{ack_first, cycle, dly_we, dly_idx, dly_we ? dly_wdata : codes[dly_idx]});
      if (dly_we) codes[dly_idx] <= dly_wdata;
    end else if (ack_pending && ack_wait > 0) begin
      ack_wait <= ack_wait - 1;
    end
    // Only a reset of the engine may withdraw a request
    if (!dly_req && ack_pending) begin
      if (rst_n) model_error("delay-code request withdrawn before its acknowledge");
      ack_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read bursts
  // ---------------------------------------------------------------------------
  // Phases leave in order, none before its own time, so a late burst delays
  // the bursts behind it as a PHY read FIFO does
  task automatic add_burst(input read_t rd, input logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] data,
                           input int gate_late);
    fault_t fault;
    fault = '{FAULT_NONE, 0, 0};
    if (faults.size() > 0) fault = faults.pop_front();
    if (fault.kind == FAULT_MISSING || gate_late < 0) return;
    for (int k = 0; k < BURST_PHASES; k++) begin
      phase_t entry;
      int     pos;
      if (fault.kind == FAULT_DROP && k == fault.phase) continue;
      pos = rd.nominal + k + gate_late;
      if (fault.kind == FAULT_EDGE)
        pos = 4 * rd.deadline + 3 - (BURST_PHASES - 1) + k + fault.shift;
      if (fault.kind == FAULT_LATE) pos += fault.shift;
      if (fault.kind == FAULT_GAP && k >= fault.phase) pos += fault.shift;
      if (pos <= stream_last) pos = stream_last + 1;
      stream_last = pos;
      entry       = '{pos, data[k], rd.wff, k};
      stream.push_back(entry);
    end
  endtask

  // Gate codes outside their eye shift the burst late by two phases a code,
  // and lose it beyond three codes
  function automatic int gate_shift();
    int worst;
    worst = 0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (code_distance(l * 4 + DLY_RGATE) > worst) worst = code_distance(l * 4 + DLY_RGATE);
    end
    return (worst > 3) ? -1 : 2 * worst;
  endfunction

  function automatic logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] lane_spoil(
      input logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] data, input int kind,
      input logic [7:0] flip);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (code_distance(l * 4 + kind) > 0) begin
        for (int k = 0; k < BURST_PHASES; k++) begin
          data[k][l*8+:8]    = data[k][l*8+:8] ^ flip;
          data[k][16+l*8+:8] = data[k][16+l*8+:8] ^ flip;
        end
      end
    end
    return data;
  endfunction

  function automatic int lane_of_beat_byte(input int beat, input int lane);
    return (beat % 2) * 16 + lane * 8;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!grant) begin
      // The controller's reload after the window ends training and restores
      // the table's codes, and read data goes to the controller
      stream.delete();
      stream_last = 4 * cycle + 3;
      wff_start.delete();
    end
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (cmd[p] != CMD_NOP) begin
        read_t                                      rd;
        logic  [BURST_PHASES-1:0][PHASE_DATA_W-1:0] data;
        commands.push_back('{cmd[p], cycle, p, cmd_addr[p], cmd_mr_addr[p], cmd_mr_data[p]});
        rd.cycle    = cycle;
        rd.phase    = p;
        rd.nominal  = 4 * (cycle + phy_rl) + p + rl;
        rd.deadline = cycle + phy_rl + (p + rl + BURST_PHASES - 1) / 4 + RD_WINDOW;
        rd.wff      = -1;
        if (rd.deadline > last_deadline) last_deadline = rd.deadline;
        for (int k = 0; k < BURST_PHASES; k++) data[k] = $urandom();
        case (cmd[p])
          CMD_MRW: begin
            mode_reg[cmd_mr_addr[p]] = cmd_mr_data[p];
            if (cmd_mr_addr[p] == desc_addr) training = (cmd_mr_data[p] & trn.cbt_set) != '0;
          end
          CMD_CBT: begin
            if (!training) model_error("CBT outside command-bus training");
            rd.kind = READ_CBT;
            for (int l = 0; l < NUM_LANES; l++) begin
              data[0][l*8+:CBT_PAT_W] = cmd_addr[p][CBT_PAT_W-1:0] ^
                  ((code_distance(l * 4 + DLY_CA) > 0) ? 6'h15 : 6'h00);
            end
            reads.push_back(rd);
            add_burst(rd, data, 0);
          end
          CMD_MRR: begin
            rd.kind = READ_MRR;
            for (int l = 0; l < NUM_LANES; l++) begin
              if (cmd_mr_addr[p] == trn.osc_lsb) data[0][l*8+:8] = osc_count[l][7:0];
              else if (cmd_mr_addr[p] == trn.osc_msb) data[0][l*8+:8] = osc_count[l][15:8];
              else data[0][l*8+:8] = mode_reg[cmd_mr_addr[p]];
            end
            reads.push_back(rd);
            add_burst(rd, data, gate_shift());
          end
          CMD_MPC: begin
            if (cmd_mr_data[p] == trn.mpc[MPC_RDC]) begin
              rd.kind = READ_RDC;
              for (int b = 0; b < BURST_BEATS; b++) begin
                for (int l = 0; l < NUM_LANES; l++) begin
                  data[b/2][lane_of_beat_byte(b, l)+:8] = {8{trn.rdc_pat[b]}} ^ trn.rdc_inv[l];
                end
              end
              reads.push_back(rd);
              add_burst(rd, lane_spoil(data, DLY_RDQ, 8'ha5), gate_shift());
            end else if (cmd_mr_data[p] == trn.mpc[MPC_WFF]) begin
              wff_start.push_back(4 * (cycle + PHY_CMD_LEAD) + p + wl);
              wff_sent.push_back('0);
              wff_seen.push_back('0);
            end else if (cmd_mr_data[p] == trn.mpc[MPC_RFF]) begin
              rd.kind = READ_RFF;
              rd.wff  = wff_sent.size() - 1;
              if (rd.wff < 0) model_error("read FIFO with nothing written");
              reads.push_back(rd);
              add_burst(rd, data, gate_shift());
            end else if (cmd_mr_data[p] == trn.mpc[MPC_OSC]) begin
              for (int l = 0; l < NUM_LANES; l++) begin
                osc_count[l] = osc_base[l] + OSC_W'(3 * int'(codes[l*4+DLY_WDQ]));
              end
            end else begin
              model_error($sformatf("MPC with unknown operand %h", cmd_mr_data[p]));
            end
          end
          default: model_error($sformatf("command %0d from the engine", cmd[p]));
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  // Every enabled phase must belong to a write FIFO burst at WL, and every
  // phase of such a burst must be enabled
  always @(posedge clk) begin
    if (grant) begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        int pos;
        bit owned;
        pos   = 4 * cycle + p;
        owned = 1'b0;
        for (int w = 0; w < wff_start.size(); w++) begin
          int id;
          id = wff_sent.size() - wff_start.size() + w;
          if (pos >= wff_start[w] && pos < wff_start[w] + BURST_PHASES) begin
            owned = 1'b1;
            checks++;
            if (!wrdata_en[p]) begin
              model_error($sformatf("write FIFO phase at %0d not enabled", pos));
            end else begin
              logic [PHASE_DATA_W-1:0] word;
              word                           = wrdata[p];
              wff_sent[id][pos-wff_start[w]] = word;
              wff_seen[id][pos-wff_start[w]] = 1'b1;
            end
            if (wrdata_mask[p] != '0) model_error("write FIFO data with mask bits");
          end
        end
        if (wrdata_en[p] && !owned) model_error($sformatf("write data enabled at %0d", pos));
      end
      while (wff_start.size() > 0 && 4 * cycle + 3 >= wff_start[0] + BURST_PHASES - 1) begin
        void'(wff_start.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data out
  // ---------------------------------------------------------------------------
  // The read FIFO returns the stored burst, spoiled on a lane whose write
  // code was outside its eye when it was written
  always @(posedge clk) begin
    logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] data;
    logic [NUM_PHASES-1:0]                   valid;
    data  = '0;
    valid = '0;
    while (stream.size() > 0 && stream[0].pos < 4 * (cycle + 1) + NUM_PHASES) begin
      phase_t entry;
      entry = stream.pop_front();
      if (entry.pos < 4 * (cycle + 1)) begin
        model_error("read phase behind its time");
        continue;
      end

      // A phase later than every deadline so far is lost, because no rule
      // keeps it from the next reads
      if (entry.pos / 4 > last_deadline) begin
        lost++;
        continue;
      end
      if (entry.wff >= 0) begin
        if (!wff_seen[entry.wff][entry.index]) model_error("read FIFO before its data was written");
        entry.data = wff_sent[entry.wff][entry.index];
        for (int l = 0; l < NUM_LANES; l++) begin
          if (code_distance(l * 4 + DLY_WDQ) > 0 || code_distance(l * 4 + DLY_RDQ) > 0) begin
            entry.data[l*8+:8]    = entry.data[l*8+:8] ^ 8'h3c;
            entry.data[16+l*8+:8] = entry.data[16+l*8+:8] ^ 8'h3c;
          end
        end
      end
      valid[entry.pos%4] = 1'b1;
      data[entry.pos%4]  = entry.data;
      delivered.push_back(entry);
    end
    rddata_valid <= valid;
    rddata       <= data;
    cycle        <= cycle + 1;
  end

  // Take-back or release: the controller reloads the codes and its
  // descriptor write ends training
  always @(posedge clk) begin
    if (!grant) begin
      training = 1'b0;
      for (int i = 0; i < NUM_DLY; i++) codes[i] <= table_codes[i];
    end
  end

endmodule
