// =============================================================================
// lx_tests_perf.svh : data-bus utilization at 3200 MT/s
// =============================================================================

typedef enum int {
  UTIL_RD,
  UTIL_MIX,
  UTIL_SEQ
} util_kind_e;

localparam int UTIL_WARMUP = 2000;
localparam int UTIL_WINDOW = 12000;

// Each port walks its own region in 256-byte bursts
task automatic sequential_stream(int port, bit write);
  lx_axi_master                  master = masters[LEADER][port];
  lx_traffic                     gen = new();
  lx_axi_txn                     txn;
  bit           [AXI_ADDR_W-1:0] next;
  gen.random_strobe_pct = 0;
  next                  = AXI_ADDR_W'(port) << 24;
  while (!stream_stop) begin
    if (master.pending() >= 8) begin
      @(posedge clk);
      continue;
    end
    txn       = new();
    txn.write = write;
    txn.id    = AXI_ID_W'(port);
    txn.addr  = next;
    txn.size  = 3'd4;
    txn.len   = 8'd15;
    txn.burst = AXI_INCR;
    if (write) gen.fill(txn);
    master.push(txn);
    next += 256;
  end
endtask

task automatic test_util(util_kind_e kind);
  lx_traffic gen = new();
  real       target;
  real       figure;
  real       act_gap;
  string     name;
  start(ROLE_STANDALONE, ROLE_STANDALONE, 2'b01);
  set_backpressure(LEADER, 100, 0);
  gen.block_64          = 1'b1;
  gen.row_count         = 4096;
  gen.block_count       = 32;
  gen.beyond_pct        = 0;
  gen.lock_pct          = 0;
  gen.random_strobe_pct = 0;
  case (kind)
    UTIL_RD: begin
      name         = "util_rd";
      target       = 0.70;
      gen.read_pct = 100;
    end
    UTIL_MIX: begin
      name         = "util_mix";
      target       = 0.60;
      gen.read_pct = 67;
    end
    default: begin
      name   = "util_seq";
      target = 0.90;
    end
  endcase

  stream_stop = 1'b0;
  fork
    if (kind == UTIL_SEQ) begin
      sequential_stream(0, 1'b0);
      sequential_stream(1, 1'b0);
      sequential_stream(2, 1'b0);
    end else begin
      mixed_stream(LEADER, 0, gen, 24);
      mixed_stream(LEADER, 1, gen, 24);
      mixed_stream(LEADER, 2, gen, 24);
    end
    begin
      wait_cycles(UTIL_WARMUP);
      chan_window(LEADER, 1'b1);
      wait_cycles(UTIL_WINDOW);
      chan_window(LEADER, 1'b0);
      stream_stop = 1'b1;
    end
  join
  wait_idle(2'b01);

  figure  = chan_utilization(LEADER);
  act_gap = chan_act_gap(LEADER);
  $display(
      "%s: data-bus utilization %0.1f %% over %0d cycles, mean ACT gap %0.1f CK, target %0.0f %%",
      name, 100.0 * figure, UTIL_WINDOW, act_gap, 100.0 * target);
  if (figure < target)
    lx_error($sformatf(
             "%s: utilization %0.1f %% below the target of %0.0f %%",
             name,
             100.0 * figure,
             100.0 * target
             ));
endtask
