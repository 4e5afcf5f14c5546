// =============================================================================
// lx_tests_control.svh : error, reset, initialization and firmware tests
// =============================================================================

// Sticky status, checked against the interrupt pins a few cycles later
task automatic expect_status(int inst, int bit_index, bit expected, string what);
  bit [31:0] status;
  reg_read(inst, REG_IRQ_STATUS, status);
  if (status[bit_index] != expected)
    lx_error($sformatf(
             "i%0d IRQ_STATUS[%0d] (%s) is %0b after %s, status %08h",
             inst,
             bit_index,
             what,
             status[bit_index],
             what,
             status
             ));
endtask

task automatic expect_irq_error(int inst, bit expected, string what);
  wait_cycles(4);
  if (irq_error[inst] !== expected)
    lx_error($sformatf("i%0d irq_error_o is %0b after %s", inst, irq_error[inst], what));
endtask

task automatic clear_status(int inst, bit [31:0] bits);
  bit [31:0] status;
  reg_write(inst, REG_IRQ_STATUS, bits);
  reg_read(inst, REG_IRQ_STATUS, status);
  if ((status & bits) != 0)
    lx_error($sformatf("i%0d IRQ_STATUS %08h after clearing %08h", inst, status, bits));
endtask

// One 64-byte burst on a port, waiting for it to finish
task automatic one_burst(int inst, int port, bit write, bit [AXI_ADDR_W-1:0] addr,
                         output lx_axi_txn txn);
  lx_traffic gen = new();
  txn                   = new();
  txn.write             = write;
  txn.id                = AXI_ID_W'($urandom_range(AXI_IDS - 1));
  txn.addr              = addr;
  txn.size              = 3'd4;
  txn.len               = 8'd3;
  txn.burst             = AXI_INCR;
  gen.random_strobe_pct = 0;
  if (write) gen.fill(txn);
  masters[inst][port].push(txn);
  wait_idle(1 << inst, 20000);
endtask

function automatic bit [31:0] bit_mask(int index);
  return 32'h1 << index;
endfunction

// ---------------------------------------------------------------------------
// errors
// ---------------------------------------------------------------------------
task automatic test_errors();
  lx_traffic        gen = new();
  lx_axi_txn        txn;
  bit        [31:0] old_count;
  bit        [31:0] new_count;
  bit        [31:0] data;
  int               bad_offset;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 90, 5);
  gen.row_count  = 4;
  gen.beyond_pct = 0;
  run_ports(LEADER, gen, 40);
  wait_idle(2'b01);
  clear_status(LEADER, bit_mask(ST_INIT_DONE));
  expect_irq_error(LEADER, 1'b0, "bring-up");

  // Beyond capacity, every port, read and write
  for (int port = 0; port < NUM_PORTS; port++) begin
    one_burst(LEADER, port, 1'b1, 32'h4000_0000 + 32'(port) * 32'h0100_0040, txn);
    if (txn.done_time < 0) lx_error("write beyond capacity got no B");
    one_burst(LEADER, port, 1'b0, 32'hffff_ff00 - 32'(port) * 32'h40, txn);
    if (txn.done_time < 0) lx_error("read beyond capacity got no R");
  end
  if (refs[LEADER].decerr_reads != NUM_PORTS || refs[LEADER].decerr_writes != NUM_PORTS)
    lx_error($sformatf(
             "%0d DECERR reads and %0d writes seen, %0d each expected",
             refs[LEADER].decerr_reads,
             refs[LEADER].decerr_writes,
             NUM_PORTS
             ));
  expect_status(LEADER, ST_DECERR, 1'b1, "DECERR");
  expect_irq_error(LEADER, 1'b1, "DECERR");

  // Masked error bits leave the pin low but the status set
  reg_write(LEADER, REG_IRQ_ERROR_MASK, ~bit_mask(ST_DECERR) & ST_ERROR_BITS);
  expect_irq_error(LEADER, 1'b0, "masking DECERR");
  reg_write(LEADER, REG_IRQ_ERROR_MASK, ST_ERROR_BITS);
  clear_status(LEADER, bit_mask(ST_DECERR));
  expect_irq_error(LEADER, 1'b0, "clearing DECERR");

  // Missing read data: one chunk answered SLVERR with zero data
  one_burst(LEADER, 0, 1'b1, 32'h0001_2340, txn);
  reg_read(LEADER, REG_CNT_RDERR, old_count);
  refs[LEADER].slverr_allowed = 1'b1;
  chan_inject(LEADER, FAULT_MISSING);
  one_burst(LEADER, 1, 1'b0, 32'h0001_2340, txn);
  if (txn.slverr_beats != txn.beats())
    lx_error($sformatf(
             "missing data answered with %0d SLVERR beats of %0d", txn.slverr_beats, txn.beats()));
  expect_status(LEADER, ST_RD_MISSING, 1'b1, "missing read data");
  expect_irq_error(LEADER, 1'b1, "missing read data");
  reg_read(LEADER, REG_CNT_RDERR, new_count);
  if (new_count != old_count + 1)
    lx_error($sformatf("CNT_RDERR %0d after one missing burst, was %0d", new_count, old_count));
  clear_status(LEADER, bit_mask(ST_RD_MISSING));

  // Late read data: missing, then its phases arrive with nothing outstanding
  chan_inject(LEADER, FAULT_LATE);
  one_burst(LEADER, 2, 1'b0, 32'h0001_2340, txn);
  wait_cycles(4 * RD_WINDOW);
  if (txn.slverr_beats != txn.beats())
    lx_error($sformatf(
             "late data answered with %0d SLVERR beats of %0d", txn.slverr_beats, txn.beats()));
  expect_status(LEADER, ST_RD_MISSING, 1'b1, "late read data");
  expect_status(LEADER, ST_RD_UNEXPECTED, 1'b1, "late read data");
  refs[LEADER].slverr_allowed = 1'b0;
  clear_status(LEADER, bit_mask(ST_RD_MISSING) | bit_mask(ST_RD_UNEXPECTED));
  expect_irq_error(LEADER, 1'b0, "clearing read errors");

  // Stray read data with no read outstanding
  reg_read(LEADER, REG_CNT_RDERR, old_count);
  chan_inject(LEADER, FAULT_STRAY);
  wait_cycles(10);
  expect_status(LEADER, ST_RD_UNEXPECTED, 1'b1, "stray read data");
  expect_irq_error(LEADER, 1'b1, "stray read data");
  reg_read(LEADER, REG_CNT_RDERR, new_count);
  if (new_count != old_count + 1)
    lx_error($sformatf("CNT_RDERR %0d after one stray burst, was %0d", new_count, old_count));
  clear_status(LEADER, bit_mask(ST_RD_UNEXPECTED));

  // Reads after the faults return the right data
  one_burst(LEADER, 0, 1'b0, 32'h0001_2340, txn);
  run_ports(LEADER, gen, 40);
  wait_idle(2'b01);

  // Unmapped APB addresses
  apbs[LEADER].read(12'h074, data, 1'b1);
  apbs[LEADER].write(12'h0fc, 32'h1234_5678, 1'b1);
  apbs[LEADER].read(12'h3fc, data, 1'b1);
  for (bad_offset = 0; bad_offset < int'(TAB_STRIDE); bad_offset += 4)
    if (!table_offset_valid(bad_offset)) break;
  apbs[LEADER].write(TAB_BASE + APB_ADDR_W'(bad_offset), 32'h0, 1'b1);
  apbs[LEADER].read(TAB_BASE + TAB_STRIDE + APB_ADDR_W'(bad_offset), data, 1'b1);
  expect_status(LEADER, ST_APB_ERR, 1'b1, "PSLVERR");
  expect_irq_error(LEADER, 1'b1, "PSLVERR");
  clear_status(LEADER, bit_mask(ST_APB_ERR));
  expect_irq_error(LEADER, 1'b0, "clearing APB_ERR");
  apbs[LEADER].read_check(REG_ID, ID_VALUE);
endtask

// ---------------------------------------------------------------------------
// reset
// ---------------------------------------------------------------------------
task automatic test_reset();
  lx_traffic        gen = new();
  lx_axi_txn        txn;
  bit        [31:0] data;
  int               presented;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 80, 10);
  gen.row_count   = 8;
  gen.block_count = 8;
  gen.beyond_pct  = 1;

  for (int round = 0; round < 2; round++) begin
    // Reset in mid-traffic
    stream_stop = 1'b0;
    fork
      stream(LEADER, 0, gen, 1'b1, 16);
      stream(LEADER, 1, gen, 1'b0, 16);
      stream(LEADER, 2, gen, $urandom_range(1), 16);
    join_none
    wait_cycles(1500 + 700 * round);
    stream_stop = 1'b1;

    // Addresses are presented from the middle of reset, so they stand in the
    // first cycle after reset and wait there until INIT_DONE.
    fork
      reset_dut(8 + 5 * round);
      begin
        wait_cycles(3);
        for (int port = 0; port < NUM_PORTS; port++) begin
          masters[LEADER][port].enabled = 1'b1;
          masters[LEADER][port].push(gen.make(port != 1));
          masters[LEADER][port].push(gen.make(port == 1));
        end
      end
    join
    presented = 0;
    for (int port = 0; port < NUM_PORTS; port++)
    if (axi_vif[LEADER][port].awvalid === 1'b1 || axi_vif[LEADER][port].arvalid === 1'b1)
      presented++;
    if (presented == 0) lx_error("no address presented in the first cycle after reset");
    else lx_cover("address_first_cycle_after_reset", presented);

    // APB access with its setup phase in the first cycle that is served,
    // two cycles after the first cycle with rst_n high
    wait_cycles(2);
    apbs[LEADER].read(REG_ID, data, 1'b0, 1'b1);
    if (data != ID_VALUE) lx_error($sformatf("ID %08h in the first access after reset", data));
    apbs[LEADER].read(REG_STATE, data);
    if (data[0] || data[10])
      lx_error($sformatf("STATE %08h after reset, initialization not expected", data));
    bring_up(2'b01, 0);

    // APB read data may lag the state by a cycle, so an address accepted at
    // the edge that sampled a STATE without INIT_DONE is allowed.
    for (int port = 0; port < NUM_PORTS; port++)
    if (masters[LEADER][port].first_accept_time >= 0 &&
            masters[LEADER][port].first_accept_time < fws[LEADER].not_done_time)
      lx_error($sformatf(
               "port %0d accepted an address at %0d ps, STATE read at %0d ps had no INIT_DONE",
               port,
               masters[LEADER][port].first_accept_time,
               fws[LEADER].not_done_time
               ));
    wait_idle(2'b01);
    run_ports(LEADER, gen, 60);
    wait_idle(2'b01);
  end
endtask

// ---------------------------------------------------------------------------
// fw_mr
// ---------------------------------------------------------------------------
localparam logic [MR_W-1:0] FREE_MR = 8'd4;

task automatic mr_command(int inst, bit read, logic [MR_W-1:0] addr, logic [MR_W-1:0] value);
  bit [31:0] data;
  reg_write(inst, REG_MRCMD, 32'h8000_0000 | (32'(read) << 16) | (32'(value) << 8) | 32'(addr));
  apbs[inst].poll(REG_MRCMD, 32'h8000_0000, 32'h0, 2000, data);
  reg_read(inst, REG_STATE, data);
  if (data[9]) lx_error($sformatf("STATE.MR_BUSY still set: %08h", data));
  expect_status(inst, ST_MR_DONE, 1'b1, read ? "MRR" : "MRW");
  clear_status(inst, bit_mask(ST_MR_DONE));
endtask

function automatic int traced_mrw(int inst, logic [MR_W-1:0] addr, output logic [MR_W-1:0] data);
  int found = 0;
  foreach (trace[inst][i]) begin
    if (trace[inst][i].cmd == CMD_MRW && trace[inst][i].mr_addr == int'(addr)) begin
      found++;
      data = MR_W'(trace[inst][i].mr_data);
    end
  end
  return found;
endfunction

task automatic test_fw_mr();
  lx_traffic            gen = new();
  bit        [    31:0] data;
  logic      [MR_W-1:0] seen;
  logic      [MR_W-1:0] expected;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 90, 10);
  gen.row_count = 4;
  stream_stop   = 1'b0;
  fork
    stream(LEADER, 0, gen, 1'b1, 8);
    stream(LEADER, 1, gen, 1'b0, 8);
  join_none
  wait_cycles(300);

  // MRW under traffic, then MRR of the same register
  trace[LEADER].delete();
  trace_on[LEADER] = 1'b1;
  mr_command(LEADER, 1'b0, FREE_MR, 8'h5a);
  if (traced_mrw(LEADER, FREE_MR, seen) != 1 || seen != 8'h5a)
    lx_error($sformatf("MRW of MR%0d not seen once with 0x5a on the PHY", FREE_MR));
  mr_command(LEADER, 1'b1, FREE_MR, 8'h00);
  reg_read(LEADER, REG_MRRDATA, data);
  if (data[7:0] != 8'h5a) lx_error($sformatf("MRRDATA %02h, expected 5a", data[7:0]));

  // The descriptor register keeps its select bits on the active set (0)
  expected = 8'h3c;
  mr_command(LEADER, 1'b0, SP_ADDR, expected | 8'(1 << SP_WR_BIT) | 8'(1 << SP_OP_BIT));
  if (traced_mrw(LEADER, SP_ADDR, seen) != 1 || seen != expected)
    lx_error($sformatf("MRW of the descriptor sent %02h, expected %02h", seen, expected));
  mr_command(LEADER, 1'b1, SP_ADDR, 8'h00);
  reg_read(LEADER, REG_MRRDATA, data);
  if (data[7:0] != expected)
    lx_error($sformatf("MRRDATA of the descriptor %02h, expected %02h", data[7:0], expected));
  trace_on[LEADER] = 1'b0;

  // A second MRW and MRR with another value
  mr_command(LEADER, 1'b0, FREE_MR, 8'ha7);
  mr_command(LEADER, 1'b1, FREE_MR, 8'h00);
  reg_read(LEADER, REG_MRRDATA, data);
  if (data[7:0] != 8'ha7) lx_error($sformatf("MRRDATA %02h, expected a7", data[7:0]));

  // Delay-code read of the active point
  reg_write(LEADER, REG_DLYCMD, 32'h8000_0000 | 32'd2);
  apbs[LEADER].poll(REG_DLYCMD, 32'h8000_0000, 32'h0, 200, data);
  reg_read(LEADER, REG_DLYDATA, data);
  if (data[7:0] != DLY_CODE[0][2])
    lx_error($sformatf("DLYDATA %02h, expected %02h", data[7:0], DLY_CODE[0][2]));

  stream_stop = 1'b1;
  wait_idle(2'b01);
endtask

// ---------------------------------------------------------------------------
// init_txp
// ---------------------------------------------------------------------------
localparam int INIT_ROUNDS = 2;
localparam int INIT_BOOT[INIT_ROUNDS] = '{0, 2};
localparam int INIT_XP_CK[INIT_ROUNDS] = '{400, 600};

function automatic int chan_need_ck(int inst, int idx);
  return (inst == LEADER) ? g_inst[0].u_chan.need_ck[idx] : g_inst[1].u_chan.need_ck[idx];
endfunction

// The first command after the initialization PDX waits tXP of the boot
// point's table as firmware wrote it
function automatic void check_init_exit(int inst, int point, string what);
  int     pdx_index = -1;
  int     mrw_index = -1;
  int     gap;
  int     need;
  string  next_name;
  need = tim_reg(point, TIX_XP);
  for (int i = 0; i < trace[inst].size(); i++) begin
    if (pdx_index < 0 && trace[inst][i].cmd == CMD_PDX) pdx_index = i;
    if (pdx_index >= 0 && mrw_index < 0 && trace[inst][i].cmd == CMD_MRW) mrw_index = i;
  end
  if (pdx_index != 0) begin
    lx_error($sformatf("i%0d %s: PDX is not the first command of initialization", inst, what));
    if (pdx_index < 0) return;
  end
  if (pdx_index + 1 >= trace[inst].size()) begin
    lx_error($sformatf("i%0d %s: no command after the initialization PDX", inst, what));
    return;
  end

  // Gap at the pins
  gap = NUM_PHASES * int'(trace[inst][pdx_index+1].cycle - trace[inst][pdx_index].cycle) +
      trace[inst][pdx_index+1].phase - trace[inst][pdx_index].phase;
  next_name = trace[inst][pdx_index+1].cmd.name();
  $display("init_txp: i%0d %s: PDX in cycle %0d, first MRW in cycle %0d, %s %0d CK after the PDX",
           inst, what, trace[inst][pdx_index].cycle,
           (mrw_index < 0) ? -1 : trace[inst][mrw_index].cycle, next_name, gap);
  if (gap < need)
    lx_error($sformatf(
             "i%0d %s: %s %0d CK after the initialization PDX, tXP %0d CK",
             inst,
             what,
             next_name,
             gap,
             need
             ));
  if (trace[inst][pdx_index+1].cmd != CMD_MRW || trace[inst][pdx_index+1].mr_addr != int'(SP_ADDR))
    lx_error($sformatf(
             "i%0d %s: %s after the initialization PDX, MRW of MR%0d expected",
             inst,
             what,
             next_name,
             SP_ADDR
             ));

  // The channel model checks the same gap
  if (chan_need_ck(inst, TIX_XP) != need)
    lx_error($sformatf(
             "i%0d %s: channel model checks tXP of %0d CK, table holds %0d CK",
             inst,
             what,
             chan_need_ck(inst, TIX_XP),
             need
             ));
endfunction

task automatic test_init_txp();
  lx_traffic gen = new();
  string     what;
  role[LEADER]    = ROLE_STANDALONE;
  role[FOLLOWER]  = ROLE_STANDALONE;
  gen.row_count   = 8;
  gen.block_count = 8;
  gen.beyond_pct  = 0;
  for (int inst = 0; inst < NUM_INST; inst++) fws[inst].init_t5 = 0;

  for (int round = 0; round < INIT_ROUNDS; round++) begin
    what = $sformatf("boot point %0d with T_XP %0d CK", INIT_BOOT[round], INIT_XP_CK[round]);
    set_timing(INIT_BOOT[round], TIX_XP, INIT_XP_CK[round]);

    // Bring-up with the commands traced from the reset release
    reset_dut(16, INIT_BOOT[round]);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      trace[inst].delete();
      trace_on[inst] = 1'b1;
    end
    wait_cycles(2);
    bring_up(2'b11, INIT_BOOT[round]);
    for (int inst = 0; inst < NUM_INST; inst++) begin
      trace_on[inst] = 1'b0;
      check_init_exit(inst, INIT_BOOT[round], what);
    end

    // Traffic and data read back
    set_backpressure(LEADER, 90, 10);
    set_backpressure(FOLLOWER, 90, 10);
    fork
      run_ports(LEADER, gen, 40);
      run_ports(FOLLOWER, gen, 40);
    join
    wait_idle(2'b11);
    write_read_back(2'b11, 90 + round);
  end
endtask
