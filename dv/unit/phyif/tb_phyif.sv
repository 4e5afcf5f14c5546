// =============================================================================
// tb_phyif.sv : unit testbench of the PHY data paths
// =============================================================================

module tb_phyif;
  import lx_pkg::*;

  localparam int SEED = 11;
  localparam int NUM_CONFIGS = 12;
  localparam int CONFIG_CYCLES = 20000;
  localparam int MAX_DELAY = 4;
  localparam int DLY_ACK_MAX = 5;

  logic clk;
  logic rst_n;
  logic rst_drive_n;
  int   errors;
  int   passed;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_cmd_if cmd ();
  lx_wbuf_if wbuf0 ();
  lx_wbuf_if wbuf1 ();
  lx_wbuf_if wbuf2 ();
  lx_rret_if rret ();
  lx_dly_if dly ();

  logic [NUM_PHASES-1:0][             3:0] phy_cmd;
  logic [NUM_PHASES-1:0][      BANK_W-1:0] phy_cmd_bank;
  logic [NUM_PHASES-1:0][   ROW_MAX_W-1:0] phy_cmd_addr;
  logic [NUM_PHASES-1:0]                   phy_cmd_bl32;
  logic [NUM_PHASES-1:0]                   phy_cmd_masked;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_addr;
  logic [NUM_PHASES-1:0][        MR_W-1:0] phy_cmd_mr_data;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata;
  logic [NUM_PHASES-1:0]                   phy_wrdata_en;
  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata;
  logic [NUM_PHASES-1:0]                   phy_rddata_valid;
  logic                                    phy_dly_req;
  logic                                    phy_dly_we;
  logic [ DLY_IDX_W-1:0]                   phy_dly_idx;
  logic [    CODE_W-1:0]                   phy_dly_wdata;
  logic                                    phy_dly_ack;
  logic [    CODE_W-1:0]                   phy_dly_rdata;
  logic                                    rd_missing;
  logic                                    rd_unexpected;

  lx_phyif dut (
      .clk             (clk),
      .rst_in_n        (rst_drive_n),
      .cfg             (cfg),
      .seq             (seq),
      .cmd             (cmd),
      .wbuf0           (wbuf0),
      .wbuf1           (wbuf1),
      .wbuf2           (wbuf2),
      .rret            (rret),
      .dly             (dly),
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
      .phy_dly_req     (phy_dly_req),
      .phy_dly_we      (phy_dly_we),
      .phy_dly_idx     (phy_dly_idx),
      .phy_dly_wdata   (phy_dly_wdata),
      .phy_dly_ack     (phy_dly_ack),
      .phy_dly_rdata   (phy_dly_rdata),
      .rd_missing_o    (rd_missing),
      .rd_unexpected_o (rd_unexpected)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;


  function automatic void finish_test();
    $display("phyif: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "phyif failed");
    end
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
    if (errors > 20) finish_test();
  endtask

  // Counted check, the message is built only on failure
  `define FAIL_IF(bad, msg) \
    begin \
      if (bad) fail(msg); \
      else passed++; \
    end

  // ---------------------------------------------------------------------------
  // Configuration and cycle count
  // ---------------------------------------------------------------------------
  int unsigned wl;
  int unsigned rl;
  int unsigned phy_rl;
  longint      cycle;
  bit          hold_traffic;

  task automatic set_latency();
    wl                = ($urandom_range(3) == 0) ? $urandom_range(7, 4) : $urandom_range(61, 4);
    rl                = $urandom_range(60, 6);
    phy_rl            = $urandom_range(15);
    cfg.timing        = '0;
    cfg.timing.wl     = TIM_W'(wl);
    cfg.timing.rl     = TIM_W'(rl);
    cfg.timing.phy_rl = PHYRL_W'(phy_rl);
    $display("latency: WL %0d RL %0d PHY_RL %0d", wl, rl, phy_rl);
  endtask

  // The unit registers its reset, so the testbench follows the same
  // registered reset and stays in step with the unit
  always @(posedge clk) rst_n <= rst_drive_n;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Write buffers
  // ---------------------------------------------------------------------------
  logic        [AXI_DATA_W-1:0] buffer_data[NUM_PORTS][NUM_SLOTS] [BEATS_PER_SLOT];
  logic        [AXI_STRB_W-1:0] buffer_mask[NUM_PORTS][NUM_SLOTS] [BEATS_PER_SLOT];
  bit                           slot_busy  [NUM_PORTS][NUM_SLOTS];
  int unsigned                  releases;

  task automatic serve_wbuf(input int port, input logic en, input logic [SLOT_W-1:0] slot,
                            input logic [BEAT_W-1:0] beat, input logic release_slot,
                            output logic [AXI_DATA_W-1:0] data, output logic [AXI_STRB_W-1:0] mask);
    data = 'x;
    mask = 'x;
    if (en) begin
      data = buffer_data[port][slot][beat];
      mask = buffer_mask[port][slot][beat];
      `FAIL_IF(!slot_busy[port][slot], $sformatf("read of free write slot %0d/%0d", port, slot))
    end
    if (release_slot) begin
      slot_busy[port][slot] = 1'b0;
      releases++;
    end
  endtask

  always @(posedge clk) begin
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] mask;
    if (rst_n) begin
      serve_wbuf(0, wbuf0.rd_en, wbuf0.rd_slot, wbuf0.rd_beat, wbuf0.rd_release, data, mask);
      wbuf0.rd_data <= data;
      wbuf0.rd_mask <= mask;
      serve_wbuf(1, wbuf1.rd_en, wbuf1.rd_slot, wbuf1.rd_beat, wbuf1.rd_release, data, mask);
      wbuf1.rd_data <= data;
      wbuf1.rd_mask <= mask;
      serve_wbuf(2, wbuf2.rd_en, wbuf2.rd_slot, wbuf2.rd_beat, wbuf2.rd_release, data, mask);
      wbuf2.rd_data <= data;
      wbuf2.rd_mask <= mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PHASE_DATA_W-1:0] data;
    logic [PHASE_MASK_W-1:0] mask;
  } write_phase_t;

  typedef struct packed {
    logic [PHASE_DATA_W-1:0] data;
    longint                  earliest;
    longint                  nominal;
  } read_phase_t;

  write_phase_t                      expect_write        [longint];
  logic         [    AXI_DATA_W-1:0] expect_read         [NUM_PORTS] [NUM_SLOTS] [BEATS_PER_SLOT];
  bit                                expect_err          [NUM_PORTS] [NUM_SLOTS] [BEATS_PER_SLOT];
  logic         [BEATS_PER_SLOT-1:0] owed                [NUM_PORTS] [NUM_SLOTS];
  logic         [        BEAT_W-1:0] owed_last           [NUM_PORTS] [NUM_SLOTS];
  read_phase_t                       phy_queue           [        $];
  logic         [          MR_W-1:0] expect_mrr          [        $];
  int unsigned                       reads_open;
  int unsigned                       count_writes;
  int unsigned                       count_reads;
  int unsigned                       count_beats;
  int unsigned                       count_mrr;
  int unsigned                       count_drops;
  int unsigned                       count_missing;
  int unsigned                       count_spurious;
  int unsigned                       count_unexpected;
  int unsigned                       count_late;
  int unsigned                       count_edge;
  longint                            read_block_until;
  longint                            data_block_until;
  longint                            command_block_until;
  bit                                inject_stray;
  longint                            next_write_ck;
  longint                            next_read_ck;

  // ---------------------------------------------------------------------------
  // Command generator
  // ---------------------------------------------------------------------------
  lx_cmd_t      [    NUM_PHASES-1:0] last_slot;

  task automatic make_write(input int p, output lx_cmd_t command);
    int     port;
    int     slot;
    int     first;
    int     phases;
    longint start;
    bit     bl32;
    bit     masked;
    bit     found;

    port  = $urandom_range(NUM_PORTS - 1);
    found = 1'b0;
    slot  = 0;
    for (int tries = 0; tries < 8 && !found; tries++) begin
      slot  = $urandom_range(NUM_SLOTS - 1);
      found = !slot_busy[port][slot];
    end
    command = '0;
    if (!found) return;

    masked                = $urandom_range(3) == 0;
    bl32                  = !masked && ($urandom_range(1) == 0);
    first                 = bl32 ? 0 : 2 * $urandom_range(1);
    phases                = bl32 ? 16 : 8;
    slot_busy[port][slot] = 1'b1;
    for (int b = 0; b < BEATS_PER_SLOT; b++) begin
      buffer_data[port][slot][b] = {$urandom, $urandom, $urandom, $urandom};
      buffer_mask[port][slot][b] = AXI_STRB_W'($urandom);
    end

    // Data is due from cycle c + 2 at CK offset p + WL, c being the pin cycle
    start = 4 * (cycle + 2 + 2) + p + wl;
    for (int k = 0; k < phases; k++) begin
      write_phase_t phase;
      int           beat;
      beat = first + k / 4;
      phase.data = buffer_data[port][slot][beat][(k%4)*PHASE_DATA_W+:PHASE_DATA_W];
      phase.mask = masked ? buffer_mask[port][slot][beat][(k%4)*PHASE_MASK_W+:PHASE_MASK_W] : '0;
      expect_write[start+k] = phase;
    end
    next_write_ck  = 4 * (cycle + 2) + p + phases;

    command.cmd    = CMD_WR;
    command.bank   = BANK_W'($urandom);
    command.addr   = ROW_MAX_W'({$urandom_range(63), first[1], 4'b0000});
    command.bl32   = bl32;
    command.masked = masked;
    command.port   = PORT_W'(port);
    command.slot   = SLOT_W'(slot);
    count_writes++;
  endtask

  typedef enum int {
    RD_NORMAL,
    RD_DROP,
    RD_PARTIAL,
    RD_EDGE,
    RD_TOO_LATE
  } read_mode_e;

  task automatic make_read(input int p, input bit mrr, output lx_cmd_t command);
    int                                            port;
    int                                            slot;
    int                                            first;
    int                                            phases;
    int                                            delay;
    int                                            sent;
    bit                                            bl32;
    bit                                            found;
    read_mode_e                                    mode;
    longint                                        start;
    longint                                        last_cycle;
    logic       [NUM_PHASES-1:0][PHASE_DATA_W-1:0] beat_data;
    logic       [      MR_W-1:0]                   mrr_value;

    command = '0;
    port    = $urandom_range(NUM_PORTS - 1);
    slot    = 0;
    found   = mrr;
    for (int tries = 0; tries < 8 && !found; tries++) begin
      slot  = $urandom_range(NUM_SLOTS - 1);
      found = owed[port][slot] == '0;
    end
    if (!found) return;

    bl32       = !mrr && ($urandom_range(1) == 0);
    first      = bl32 ? 0 : 2 * $urandom_range(1);
    phases     = bl32 ? 16 : 8;
    start      = 4 * (cycle + 2 + phy_rl) + p + rl;
    last_cycle = (start + phases - 1) / 4;
    if (start / 4 <= data_block_until) return;

    // Missing and late bursts only follow a quiet bus, so that their outcome
    // is known exactly
    mode = RD_NORMAL;
    if (phy_queue.size() == 0 && reads_open == 0 && expect_mrr.size() == 0) begin
      case ($urandom_range(
          40
      ))
        0:       mode = RD_DROP;
        1:       mode = RD_PARTIAL;
        2:       mode = RD_EDGE;
        3:       mode = RD_TOO_LATE;
        default: mode = RD_NORMAL;
      endcase
    end
    case (mode)
      RD_DROP:    sent = 0;
      RD_PARTIAL: sent = $urandom_range(phases - 1, 1);
      default:    sent = phases;
    endcase
    case (mode)
      RD_EDGE: delay = RD_WINDOW;
      RD_TOO_LATE: delay = RD_WINDOW + phases / 4 + 1;
      default:
      delay = (phy_queue.size() == 0 && $urandom_range(7) == 0) ? $urandom_range(MAX_DELAY, 1) : 0;
    endcase

    mrr_value = '0;
    for (int k = 0; k < phases; k++) begin
      read_phase_t phase;
      bit          lost;
      phase.data     = $urandom;
      phase.nominal  = start + k;
      phase.earliest = (start + k) / 4 + delay;
      if (k < sent) phy_queue.push_back(phase);
      beat_data[k%4] = phase.data;
      if (k % 4 == 3) begin
        lost = (mode == RD_TOO_LATE) || (k >= sent);
        if (mrr && k == 3 && !lost) mrr_value = beat_data[0][MR_W-1:0];
        if (!mrr) begin
          expect_read[port][slot][first+k/4] = lost ? '0 : beat_data;
          expect_err[port][slot][first+k/4]  = lost;
        end
      end
    end
    if (delay != 0) count_late++;
    if (mode == RD_EDGE) count_edge++;
    if (mode == RD_TOO_LATE) count_spurious += int'(last_cycle - start / 4) + 1;
    if (mode == RD_DROP || mode == RD_PARTIAL || mode == RD_TOO_LATE) count_drops++;

    // The next burst may start once this one has been given up or delivered.
    // Phases of a burst given up must be gone before the next tag exists.
    if (mode == RD_TOO_LATE) command_block_until = last_cycle + delay + 3;
    else if (mode != RD_NORMAL) data_block_until = last_cycle + RD_WINDOW + 2;
    if (mode != RD_NORMAL) read_block_until = last_cycle + delay + RD_WINDOW + 4;

    if (mrr) begin
      expect_mrr.push_back(mrr_value);
      count_mrr++;
    end else begin
      owed[port][slot]      = bl32 ? 4'b1111 : (first == 2 ? 4'b1100 : 4'b0011);
      owed_last[port][slot] = BEAT_W'(first + phases / 4 - 1);
      reads_open++;
      count_reads++;
    end
    next_read_ck    = 4 * (cycle + 2) + p + phases;

    command.cmd     = mrr ? CMD_MRR : CMD_RD;
    command.bank    = BANK_W'($urandom);
    command.addr    = ROW_MAX_W'({$urandom_range(63), first[1], 4'b0000});
    command.bl32    = bl32;
    command.port    = PORT_W'(port);
    command.slot    = SLOT_W'(slot);
    command.mr_addr = MR_W'($urandom);
  endtask

  always @(posedge clk) begin
    lx_cmd_t [NUM_PHASES-1:0] slots;
    lx_cmd_t                  command;
    int                       p;
    int                       kind;
    longint                   ck;

    slots = '0;
    if (!rst_n || hold_traffic) inject_stray <= 1'b0;
    if (rst_n && !hold_traffic) begin
      for (int i = 0; i < NUM_PHASES; i++) begin
        if ($urandom_range(5) == 0) begin
          slots[i].cmd  = ($urandom_range(1) == 0) ? CMD_ACT : CMD_PRE;
          slots[i].bank = BANK_W'($urandom);
          slots[i].addr = ROW_MAX_W'($urandom);
        end
      end

      // Stray phases only when no read is anywhere in flight, and no read
      // may follow until they have been dropped
      inject_stray <= 1'b0;
      if (phy_queue.size() == 0 && reads_open == 0 && expect_mrr.size() == 0 && !seq.phy_busy
          && cycle > read_block_until + 2 && $urandom_range(
              20
          ) == 0) begin
        inject_stray <= 1'b1;
        command_block_until = cycle + 6;
      end

      // One column command a cycle, with the data bus spacing of BL/2 CK
      if ($urandom_range(2) == 0) begin
        p       = $urandom_range(NUM_PHASES - 1);
        ck      = 4 * (cycle + 2) + p;
        kind    = $urandom_range(19);
        command = '0;
        if (kind < 9 && ck >= next_write_ck) make_write(p, command);
        else if (kind >= 9 && ck >= next_read_ck && cycle > command_block_until)
          make_read(p, kind == 19, command);
        if (command.cmd != CMD_NOP) slots[p] = command;
      end
    end
    cmd.slot <= slots;
  end

  // ---------------------------------------------------------------------------
  // PHY read data
  // ---------------------------------------------------------------------------
  // Phases go out in order, each at its nominal slot when on time and packed
  // low when late, so the exact cycle never matches the nominal one.
  always @(posedge clk) begin
    logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] data;
    logic [NUM_PHASES-1:0]                   valid;
    int                                      position;

    data  = 'x;
    valid = '0;
    if (rst_n) begin
      position = 0;
      while (phy_queue.size() != 0 && position < NUM_PHASES && phy_queue[0].earliest <= cycle + 1)
      begin
        int target;
        target = (phy_queue[0].nominal / 4 == cycle + 1) ? int'(phy_queue[0].nominal % 4)
            : position;
        if (target < position) break;
        data[target]  = phy_queue[0].data;
        valid[target] = 1'b1;
        position      = target + 1;
        void'(phy_queue.pop_front());
      end

      if (inject_stray && valid == '0) begin
        valid = NUM_PHASES'($urandom_range(15, 1));
        count_spurious++;
      end
    end
    phy_rddata       <= data;
    phy_rddata_valid <= valid;
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // Pins carry the previous cycle's slots
      for (int i = 0; i < NUM_PHASES; i++) begin
        `FAIL_IF(
            phy_cmd[i] != 4'(last_slot[i].cmd) || phy_cmd_bank[i] != last_slot[i].bank
            || phy_cmd_addr[i] != last_slot[i].addr || phy_cmd_bl32[i] != last_slot[i].bl32
            || phy_cmd_masked[i] != last_slot[i].masked
            || phy_cmd_mr_addr[i] != last_slot[i].mr_addr,
            $sformatf("pin slot %0d does not follow the command", i))
      end

      // Write data at exactly the expected phases
      for (int i = 0; i < NUM_PHASES; i++) begin
        longint index;
        index = 4 * cycle + i;
        if (expect_write.exists(index)) begin
          `FAIL_IF(!phy_wrdata_en[i], $sformatf("write phase %0d missing", index))
          if (phy_wrdata_en[i])
            `FAIL_IF(
                phy_wrdata[i] != expect_write[index].data
                   || phy_wrdata_mask[i] != expect_write[index].mask,
                $sformatf(
                "write phase %0d: data %h mask %h, expected %h %h",
                index,
                phy_wrdata[i],
                phy_wrdata_mask[i],
                expect_write[index].data,
                expect_write[index].mask
                ))
          expect_write.delete(index);
        end else `FAIL_IF(phy_wrdata_en[i], $sformatf("write phase %0d not expected", index))
      end

      // Read beats and their errors
      if (rret.valid) begin
        int port;
        int slot;
        port = rret.port_idx;
        slot = rret.slot;
        count_beats++;
        if (port >= NUM_PORTS || !owed[port][slot][rret.beat])
          fail($sformatf("read beat %0d/%0d/%0d not owed", port, slot, rret.beat));
        else begin
          `FAIL_IF(rret.err != expect_err[port][slot][rret.beat], "read error flag wrong")
          `FAIL_IF(rret.data != expect_read[port][slot][rret.beat], $sformatf(
                   "read data %0d/%0d/%0d wrong", port, slot, rret.beat))
          `FAIL_IF(rret.last != (rret.beat == owed_last[port][slot]), "read last flag wrong")
          owed[port][slot][rret.beat] = 1'b0;
          if (owed[port][slot] == '0) reads_open--;
        end
      end

      if (seq.mrr_valid) begin
        `FAIL_IF(expect_mrr.size() == 0, "MRR data not expected")
        if (expect_mrr.size() != 0)
          `FAIL_IF(seq.mrr_data != expect_mrr.pop_front(), "MRR data wrong")
      end

      if (rd_missing) count_missing++;
      if (rd_unexpected) count_unexpected++;
    end
    last_slot <= cmd.slot;
  end

  // ---------------------------------------------------------------------------
  // Delay-code requester and PHY side
  // ---------------------------------------------------------------------------
  logic        [  NUM_DLY-1:0][CODE_W-1:0] codes_phy;
  logic        [  NUM_DLY-1:0][CODE_W-1:0] codes_model;
  int unsigned                             dly_sent;
  int unsigned                             dly_done;
  int unsigned                             dly_seen;
  int unsigned                             dly_wait;
  logic                                    held_req;
  logic                                    held_we;
  logic        [DLY_IDX_W-1:0]             held_idx;
  logic        [   CODE_W-1:0]             held_wdata;
  logic                                    draw_req;
  logic                                    draw_we;
  logic        [DLY_IDX_W-1:0]             draw_idx;
  logic        [   CODE_W-1:0]             draw_wdata;

  // Requester: in the ack cycle the port already shows the next request
  always_comb begin
    if (!held_req || dly.ack) begin
      dly.req   = draw_req;
      dly.we    = draw_we;
      dly.idx   = draw_idx;
      dly.wdata = draw_wdata;
    end else begin
      dly.req   = held_req;
      dly.we    = held_we;
      dly.idx   = held_idx;
      dly.wdata = held_wdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_req      <= 1'b0;
      held_we       <= 1'b0;
      held_idx      <= '0;
      held_wdata    <= '0;
      draw_req      <= 1'b0;
      draw_we       <= 1'b0;
      draw_idx      <= '0;
      draw_wdata    <= '0;
      phy_dly_ack   <= 1'b0;
      phy_dly_rdata <= '0;
      dly_wait      <= 0;
    end else begin
      if (dly.ack) begin
        dly_done++;
        if (held_we) codes_model[held_idx] = held_wdata;
        else `FAIL_IF(dly.rdata != codes_model[held_idx], "delay code read back wrong")
      end
      if ((!held_req || dly.ack) && dly.req) dly_sent++;
      held_req   <= dly.req;
      held_we    <= dly.we;
      held_idx   <= dly.idx;
      held_wdata <= dly.wdata;
      draw_req   <= $urandom_range(3) == 0;
      draw_we    <= $urandom_range(1) == 0;
      draw_idx   <= DLY_IDX_W'($urandom);
      draw_wdata <= CODE_W'($urandom);

      `FAIL_IF(dly_seen < dly_done || dly_seen > dly_done + 1 || dly_sent > dly_done + 1, $sformatf(
               "delay codes: %0d sent, %0d seen, %0d acked", dly_sent, dly_seen, dly_done))

      // PHY: ack once per request after a random delay
      phy_dly_ack <= 1'b0;
      if (phy_dly_req && !phy_dly_ack) begin
        if (dly_wait == 0) dly_wait <= $urandom_range(DLY_ACK_MAX, 1);
        else if (dly_wait == 1) begin
          dly_wait      <= 0;
          phy_dly_ack   <= 1'b1;
          phy_dly_rdata <= codes_phy[phy_dly_idx];
          if (phy_dly_we) codes_phy[phy_dly_idx] <= phy_dly_wdata;
          dly_seen++;
        end else dly_wait <= dly_wait - 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic clear_models();
    expect_write.delete();
    phy_queue.delete();
    expect_mrr.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_busy[port][slot] = 1'b0;
        owed[port][slot]      = '0;
      end
    end
    reads_open          = 0;
    read_block_until    = 0;
    data_block_until    = 0;
    command_block_until = 0;
    next_write_ck       = 0;
    next_read_ck        = 0;
    dly_sent            = 0;
    dly_done            = 0;
    dly_seen            = 0;
    codes_phy           = '0;
    codes_model         = '0;
  endtask

  task automatic drain();
    int unsigned wait_cycles;
    hold_traffic = 1'b1;
    wait_cycles  = 0;
    while ((seq.phy_busy || phy_queue.size() != 0 || reads_open != 0 || expect_write.size() != 0)
           && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    `FAIL_IF(wait_cycles >= 2000, "traffic did not drain")
    repeat (8) @(posedge clk);
  endtask

  initial begin
    int unsigned reset_at;
    int unsigned drops_before;

    void'($urandom(SEED));
    errors           = 0;
    passed           = 0;
    count_writes     = 0;
    count_reads      = 0;
    count_beats      = 0;
    count_mrr        = 0;
    count_drops      = 0;
    count_missing    = 0;
    count_spurious   = 0;
    count_unexpected = 0;
    count_late       = 0;
    count_edge       = 0;
    releases         = 0;
    hold_traffic     = 1'b0;
    cfg.gcfg         = '0;
    cmd.slot         = '0;
    last_slot        = '0;
    rst_n            = 1'b0;
    rst_drive_n      = 1'b0;

    for (int index = 0; index < NUM_CONFIGS; index++) begin
      @(negedge clk);
      set_latency();
      clear_models();
      repeat (3) @(posedge clk);
      rst_drive_n <= 1'b1;
      hold_traffic = 1'b0;

      // A new timing set between two halves of traffic, with nothing in flight
      repeat (CONFIG_CYCLES / 2) @(posedge clk);
      drain();
      `FAIL_IF(count_missing != count_drops, $sformatf(
               "%0d missing reported, %0d dropped", count_missing, count_drops))
      `FAIL_IF(count_unexpected != count_spurious, $sformatf(
               "%0d unexpected reported, %0d sent", count_unexpected, count_spurious))
      @(negedge clk);
      set_latency();
      repeat (2) @(posedge clk);
      hold_traffic = 1'b0;

      // Reset lands in mid-traffic
      reset_at     = $urandom_range(CONFIG_CYCLES / 2, CONFIG_CYCLES / 8);
      drops_before = count_drops;
      repeat (reset_at) @(posedge clk);
      rst_drive_n <= 1'b0;
      hold_traffic = 1'b1;
      @(posedge clk);
      count_missing    = count_drops;
      count_unexpected = count_spurious;
    end

    $display("WR %0d, RD %0d, beats %0d, MRR %0d, late bursts %0d, releases %0d", count_writes,
             count_reads, count_beats, count_mrr, count_late, releases);
    $display("missing bursts %0d, bursts at the window edge %0d, stray cycles %0d", count_drops,
             count_edge, count_spurious);
    `FAIL_IF(
        count_writes == 0 || count_reads == 0 || count_mrr == 0 || count_drops == 0
        || count_spurious == 0 || count_late == 0 || count_edge == 0,
        "a scenario was never reached")

    finish_test();
  end

endmodule
