// =============================================================================
// tb_axi_port.sv : unit testbench of the AXI port
// =============================================================================

module tb_axi_port;
  import lx_pkg::*;

  localparam int PORT = 1;
  localparam int ROW_W = 12;
  localparam int CAP_W = ROW_W + 14;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int BUS_BYTES = AXI_STRB_W;
  localparam int BLOCK_BYTES = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int DEFAULT_SEED = 7;
  localparam int RANDOM_TXNS = 4000;
  localparam int STREAM_BURSTS = 32;
  localparam int TIMEOUT_CYCLES = 2_000_000;

  localparam logic [1:0] FIXED = 2'd0;
  localparam logic [1:0] INCR = 2'd1;
  localparam logic [1:0] WRAP = 2'd2;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Transactions
  // ---------------------------------------------------------------------------
  class axi_txn;
    bit                      write;
    bit     [  AXI_ID_W-1:0] id;
    bit     [AXI_ADDR_W-1:0] addr;
    bit     [ AXI_LEN_W-1:0] len;
    bit     [           2:0] size;
    bit     [           1:0] burst;
    bit                      decerr;
    bit     [AXI_ADDR_W-1:0] beat_addr    [];
    bit     [ BUS_BYTES-1:0] lanes        [];
    bit     [AXI_DATA_W-1:0] data         [];
    bit     [ BUS_BYTES-1:0] strb         [];
    int                      visit_of_beat[];
    int                      num_visits;
    bit     [AXI_ADDR_W-1:0] visit_block  [];
    bit     [          63:0] visit_bytes  [];
    bit     [          63:0] visit_strb   [];
    bit     [         511:0] visit_data   [];
    bit                      visit_err    [];
    longint                  lo;
    longint                  hi;
    int                      beats_sent;
    int                      beats_seen;
    int                      chunks_left;
    int                      exec_left;
    bit                      b_seen;
    bit                      aw_done;
  endclass

  typedef struct {
    axi_txn               txn;
    int                   visit;
    logic [BANK_W-1:0]    bank;
    logic [ROW_MAX_W-1:0] row;
    logic [CCOL_W-1:0]    ccol;
    logic                 bl32;
    logic                 masked;
  } exp_chunk_t;

  typedef struct {
    exp_chunk_t        exp;
    logic [SLOT_W-1:0] slot;
    longint            seq;
  } sched_chunk_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk ();
  lx_wbuf_if wbuf ();
  lx_rret_if rret ();

  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_LEN_W-1:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;
  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic                  arvalid;
  logic                  arready;
  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;
  logic                  busy_o;
  logic                  req_o;
  logic                  decerr_o;

  lx_axi_port #(
      .PORT (PORT),
      .ROW_W(ROW_W)
  ) u_dut (
      .clk     (clk),
      .rst_in_n(rst_n),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (1'b0),
      .awcache (4'h0),
      .awprot  (3'h0),
      .awqos   (4'h0),
      .awvalid (awvalid),
      .awready (awready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .wvalid  (wvalid),
      .wready  (wready),
      .bid     (bid),
      .bresp   (bresp),
      .bvalid  (bvalid),
      .bready  (bready),
      .arid    (arid),
      .araddr  (araddr),
      .arlen   (arlen),
      .arsize  (arsize),
      .arburst (arburst),
      .arlock  (1'b1),
      .arcache (4'hf),
      .arprot  (3'h7),
      .arqos   (4'hf),
      .arvalid (arvalid),
      .arready (arready),
      .rid     (rid),
      .rdata   (rdata),
      .rresp   (rresp),
      .rlast   (rlast),
      .rvalid  (rvalid),
      .rready  (rready),
      .cfg     (cfg),
      .seq     (seq),
      .chunk   (chunk),
      .wbuf    (wbuf),
      .rret    (rret),
      .busy_o  (busy_o),
      .req_o   (req_o),
      .decerr_o(decerr_o)
  );

  // ---------------------------------------------------------------------------
  // Memories: reference image and the fake DRAM
  // ---------------------------------------------------------------------------
  byte unsigned                  ref_mem[bit [AXI_ADDR_W-1:0]];
  byte unsigned                  dram   [bit [AXI_ADDR_W-1:0]];
  bit           [AXI_ADDR_W-1:0] touched[$];

  function automatic byte unsigned preload(bit [AXI_ADDR_W-1:0] a);
    return a[7:0] ^ a[15:8] ^ {a[22:16], 1'b1} ^ 8'h5a;
  endfunction

  function automatic byte unsigned ref_read(bit [AXI_ADDR_W-1:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : preload(a);
  endfunction

  function automatic byte unsigned dram_read(bit [AXI_ADDR_W-1:0] a);
    return dram.exists(a) ? dram[a] : preload(a);
  endfunction

  // ---------------------------------------------------------------------------
  // Address map, written from the specification
  // ---------------------------------------------------------------------------
  bit map_brc;
  bit map_xor;

  function automatic void map_fwd(input bit [AXI_ADDR_W-1:0] a, output logic [BANK_W-1:0] bank,
                                  output logic [ROW_MAX_W-1:0] row);
    bit [ ROW_W-1:0] r;
    bit [BANK_W-1:0] b;
    if (map_brc) begin
      b = a[ROW_W+11+:BANK_W];
      r = a[11+:ROW_W];
    end else begin
      b = a[11+:BANK_W];
      r = a[14+:ROW_W];
    end
    if (map_xor) b = b ^ r[BANK_W-1:0];
    bank = b;
    row  = ROW_MAX_W'(r);
  endfunction

  function automatic bit [AXI_ADDR_W-1:0] map_inv(
      logic [BANK_W-1:0] bank, logic [ROW_MAX_W-1:0] row, logic [CCOL_W-1:0] ccol);
    bit [AXI_ADDR_W-1:0] a;
    bit [    BANK_W-1:0] b;
    b       = map_xor ? (bank ^ row[BANK_W-1:0]) : bank;
    a       = '0;
    a[10:5] = ccol;
    if (map_brc) begin
      a[ROW_W+11+:BANK_W] = b;
      a[11+:ROW_W]        = row[ROW_W-1:0];
    end else begin
      a[11+:BANK_W] = b;
      a[14+:ROW_W]  = row[ROW_W-1:0];
    end
    return a;
  endfunction

  // ---------------------------------------------------------------------------
  // Burst geometry, following the AXI address formulas
  // ---------------------------------------------------------------------------
  function automatic void prepare(axi_txn t);
    int                      nb;
    int                      beats;
    longint                  aligned;
    longint                  wrap_bound;
    longint                  a;
    int                      lower;
    int                      upper;
    int                      v;
    bit     [AXI_ADDR_W-1:0] blk;
    nb              = 1 << t.size;
    beats           = int'(t.len) + 1;
    aligned         = (longint'(t.addr) / nb) * nb;
    wrap_bound      = (longint'(t.addr) / (nb * beats)) * (nb * beats);
    t.decerr        = (t.addr >> CAP_W) != 0;
    t.beat_addr     = new[beats];
    t.lanes         = new[beats];
    t.visit_of_beat = new[beats];
    if (t.data.size() != beats) t.data = new[beats];
    if (t.strb.size() != beats) t.strb = new[beats];
    t.lo = longint'(t.addr);
    t.hi = longint'(t.addr);
    for (int n = 0; n < beats; n++) begin
      if (t.burst == FIXED || n == 0) begin
        a = longint'(t.addr);
      end else begin
        a = aligned + longint'(n) * nb;
        if (t.burst == WRAP && a >= wrap_bound + nb * beats) a = a - nb * beats;
      end
      t.beat_addr[n] = AXI_ADDR_W'(a);
      lower          = int'(a % BUS_BYTES);
      if (t.burst == FIXED || n == 0) begin
        upper = int'(aligned + nb - 1 - (longint'(t.addr) / BUS_BYTES) * BUS_BYTES);
      end else begin
        upper = lower + nb - 1;
      end
      t.lanes[n] = '0;
      for (int l = lower; l <= upper; l++) t.lanes[n][l] = 1'b1;
      if ((a - lower + upper) > t.hi) t.hi = a - lower + upper;
      if (a < t.lo) t.lo = a;
    end
    if (t.burst == WRAP) begin
      t.lo = wrap_bound;
      t.hi = wrap_bound + nb * beats - 1;
    end

    // A visit is a run of beats in one block, or one beat of a FIXED burst
    v = 0;
    for (int n = 0; n < beats; n++) begin
      if (n > 0 && (t.burst == FIXED || (t.beat_addr[n] >> 6) != (t.beat_addr[n-1] >> 6))) v++;
      t.visit_of_beat[n] = v;
    end
    t.num_visits  = v + 1;
    t.visit_block = new[t.num_visits];
    t.visit_bytes = new[t.num_visits];
    t.visit_strb  = new[t.num_visits];
    t.visit_data  = new[t.num_visits];
    t.visit_err   = new[t.num_visits];
    for (int k = 0; k < t.num_visits; k++) begin
      t.visit_bytes[k] = '0;
      t.visit_strb[k]  = '0;
      t.visit_data[k]  = '0;
      t.visit_err[k]   = 1'b0;
    end
    for (int n = 0; n < beats; n++) begin
      v                = t.visit_of_beat[n];
      blk              = t.beat_addr[n] & ~AXI_ADDR_W'(BLOCK_BYTES - 1);
      t.visit_block[v] = blk;
      for (int l = 0; l < BUS_BYTES; l++) begin
        int ofs;
        ofs = int'(t.beat_addr[n][5:4]) * BUS_BYTES + l;
        if (t.lanes[n][l]) begin
          t.visit_bytes[v][ofs] = 1'b1;
          if (t.write && t.strb[n][l]) begin
            t.visit_strb[v][ofs]      = 1'b1;
            t.visit_data[v][ofs*8+:8] = t.data[n][l*8+:8];
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected chunks
  // ---------------------------------------------------------------------------
  exp_chunk_t exp_rd[$];
  exp_chunk_t exp_wr[$];

  function automatic void push_chunk(axi_txn t, int v, bit half, bit bl32, bit masked);
    exp_chunk_t e;
    e.txn   = t;
    e.visit = v;
    map_fwd(t.visit_block[v], e.bank, e.row);
    e.ccol   = {t.visit_block[v][10:6], half};
    e.bl32   = bl32;
    e.masked = masked;
    if (t.write) exp_wr.push_back(e);
    else exp_rd.push_back(e);
    t.chunks_left++;
    t.exec_left++;
  endfunction

  function automatic void expect_chunks(axi_txn t);
    bit [31:0] lo;
    bit [31:0] hi;
    t.chunks_left = 0;
    t.exec_left   = 0;
    if (t.decerr) return;
    for (int v = 0; v < t.num_visits; v++) begin
      lo = t.write ? t.visit_strb[v][31:0] : t.visit_bytes[v][31:0];
      hi = t.write ? t.visit_strb[v][63:32] : t.visit_bytes[v][63:32];
      if (!t.write) begin
        if (lo != 0 && hi != 0) push_chunk(t, v, 1'b0, 1'b1, 1'b0);
        else push_chunk(t, v, (hi != 0), 1'b0, 1'b0);
      end else if (&lo && &hi) begin
        push_chunk(t, v, 1'b0, 1'b1, 1'b0);
      end else begin
        if (lo != 0) push_chunk(t, v, 1'b0, 1'b0, !(&lo));
        if (hi != 0) push_chunk(t, v, 1'b1, 1'b0, !(&hi));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Error accounting
  // ---------------------------------------------------------------------------
  int errors = 0;
  int passed = 0;

  function automatic void finish_test();
    $display("axi_port: %0d passed, %0d failed", passed, errors);
    if (errors == 0 && passed > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "axi_port failed");
    end
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $time, msg);
  endfunction

  // The message is built only when the check fails
  `define CHECK(ok, msg) \
    begin \
      if (!(ok)) fail(msg); \
      else passed++; \
    end

  // ---------------------------------------------------------------------------
  // Traffic generation
  // ---------------------------------------------------------------------------
  typedef enum int {
    MODE_RANDOM,
    MODE_FEW_IDS,
    MODE_WSTREAM,
    MODE_RSTREAM,
    MODE_FIXED
  } mode_e;

  mode_e mode;
  bit    fast;
  int    gen_left;
  int    stream_index;

  function automatic bit [AXI_ADDR_W-1:0] pick_addr(int size);
    bit [AXI_ADDR_W-1:0] a;
    int                  r;
    r = $urandom_range(7);
    a = AXI_ADDR_W'(r) << (CAP_W - 3);
    a = a | (AXI_ADDR_W'(r * 3) << 14) | AXI_ADDR_W'($urandom_range(16383));
    if ($urandom_range(99) < 5) begin
      a = ($urandom_range(1) == 0) ? (AXI_ADDR_W'(1) << CAP_W) |
          AXI_ADDR_W'($urandom_range(65535)) : AXI_ADDR_W'($urandom) | 32'hf000_0000;
    end
    if ($urandom_range(99) < 60) a = a & ~AXI_ADDR_W'((1 << size) - 1);
    return a;
  endfunction

  function automatic axi_txn gen_random(bit write);
    axi_txn t;
    int     nb;
    int     room;
    int     kind;
    t = new;
    t.write = write;
    t.id = (mode == MODE_FEW_IDS) ? AXI_ID_W'($urandom_range(1)) :
        AXI_ID_W'($urandom_range(NUM_IDS - 1));
    kind = $urandom_range(99);
    t.burst = (kind < 60) ? INCR : (kind < 80) ? WRAP : FIXED;
    t.size = ($urandom_range(1) == 0) ? 3'd4 : 3'($urandom_range(3));
    nb = 1 << t.size;
    t.addr = pick_addr(int'(t.size));
    case (t.burst)
      WRAP: begin
        t.addr = t.addr & ~AXI_ADDR_W'(nb - 1);
        t.len  = AXI_LEN_W'((2 << $urandom_range(3)) - 1);
      end
      FIXED: t.len = AXI_LEN_W'($urandom_range(15));
      default: begin
        t.len = ($urandom_range(9) == 0) ? AXI_LEN_W'($urandom_range(255)) :
            AXI_LEN_W'($urandom_range(7));
        room = (PAGE_BYTES - (int'(t.addr % PAGE_BYTES) & ~(nb - 1))) / nb;
        if (int'(t.len) + 1 > room) t.len = AXI_LEN_W'(room - 1);
      end
    endcase
    t.data = new[int'(t.len) + 1];
    t.strb = new[int'(t.len) + 1];
    kind   = $urandom_range(99);
    for (int n = 0; n <= int'(t.len); n++) begin
      t.data[n] = {$urandom, $urandom, $urandom, $urandom};
      if (kind < 65) t.strb[n] = '1;
      else if (kind < 80) t.strb[n] = AXI_STRB_W'($urandom);
      else if (kind < 90) t.strb[n] = ($urandom_range(2) == 0) ? '0 : '1;
      else t.strb[n] = '0;
    end
    return t;
  endfunction

  // Full-width aligned bursts and FIXED bursts for the throughput checks
  function automatic axi_txn gen_stream(bit write, int index, bit fixed_burst);
    axi_txn t;
    t       = new;
    t.write = write;
    t.id    = AXI_ID_W'(index);
    t.size  = 3'd4;
    t.burst = fixed_burst ? FIXED : INCR;
    t.len   = 8'd15;
    t.addr  = AXI_ADDR_W'(32'h0100_0000 + index * 256 + (write ? 0 : 32'h0010_0000));
    t.data  = new[16];
    t.strb  = new[16];
    for (int n = 0; n < 16; n++) begin
      t.data[n] = {$urandom, $urandom, $urandom, $urandom};
      t.strb[n] = '1;
    end
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Master state
  // ---------------------------------------------------------------------------
  axi_txn                pend_w        [      $];
  axi_txn                pend_r        [      $];
  axi_txn                w_q           [      $];
  axi_txn                b_q           [      $];
  axi_txn                live_w        [      $];
  axi_txn                live_r        [      $];
  axi_txn                r_q           [NUM_IDS] [$];
  axi_txn                aw_txn;
  axi_txn                ar_txn;
  bit                    r_active;
  bit     [AXI_ID_W-1:0] r_id;
  int                    accepted_aw;
  int                    accepted_ar;
  int                    done_w;
  int                    done_r;
  int                    decerr_bursts;
  int                    decerr_pulses;
  int                    slverr_chunks;

  function automatic bit overlaps(axi_txn t, axi_txn list[$]);
    foreach (list[i]) begin
      if (!list[i].decerr && !t.decerr && t.lo <= list[i].hi && list[i].lo <= t.hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Fake scheduler state
  // ---------------------------------------------------------------------------
  sched_chunk_t sched_rd     [$];
  sched_chunk_t sched_wr     [$];
  longint       chunk_seq;
  int           rd_ready_pct;
  int           wr_ready_pct;
  int           bready_pct;
  int           rready_pct;
  int           valid_pct;
  int           err_pct;

  // Write executor, one buffer read a cycle
  bit           wx_active;
  sched_chunk_t wx;
  int           wx_beat;
  int           wx_end;
  // The read issued in one step reaches the DUT in the next cycle, and its
  // data is sampled one step later again
  bit           wx_req;
  bit           wx_req_last;
  int           wx_req_beat;
  sched_chunk_t wx_req_chunk;
  bit           wx_cap;
  bit           wx_cap_last;
  int           wx_cap_beat;
  sched_chunk_t wx_cap_chunk;

  // Read executor, beats of one chunk on consecutive cycles
  bit           rx_active;
  sched_chunk_t rx;
  int           rx_beat;
  int           rx_end;
  int           rx_delay;

  function automatic bit read_blocked(sched_chunk_t c);
    foreach (sched_wr[i]) begin
      if (sched_wr[i].seq < c.seq && sched_wr[i].exp.bank == c.exp.bank &&
          sched_wr[i].exp.row == c.exp.row && sched_wr[i].exp.ccol[5:1] == c.exp.ccol[5:1])
        return 1'b1;
    end
    if (wx_active && wx.seq < c.seq && wx.exp.bank == c.exp.bank && wx.exp.row == c.exp.row &&
        wx.exp.ccol[5:1] == c.exp.ccol[5:1])
      return 1'b1;
    if (wx_cap && wx_cap_chunk.seq < c.seq && wx_cap_chunk.exp.bank == c.exp.bank &&
        wx_cap_chunk.exp.row == c.exp.row && wx_cap_chunk.exp.ccol[5:1] == c.exp.ccol[5:1])
      return 1'b1;
    if (wx_req && wx_req_chunk.seq < c.seq && wx_req_chunk.exp.bank == c.exp.bank &&
        wx_req_chunk.exp.row == c.exp.row && wx_req_chunk.exp.ccol[5:1] == c.exp.ccol[5:1])
      return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the testbench side
  // ---------------------------------------------------------------------------
  // Writes in flight may have reached the fake DRAM in part, so the reference
  // takes the DRAM's bytes for them.
  function automatic void flush_all();
    foreach (live_w[i]) begin
      if (!live_w[i].decerr) begin
        for (longint a = live_w[i].lo; a <= live_w[i].hi; a++) begin
          ref_mem[AXI_ADDR_W'(a)] = dram_read(AXI_ADDR_W'(a));
        end
      end
    end
    pend_w.delete();
    pend_r.delete();
    w_q.delete();
    b_q.delete();
    live_w.delete();
    live_r.delete();
    for (int i = 0; i < NUM_IDS; i++) r_q[i].delete();
    exp_rd.delete();
    exp_wr.delete();
    sched_rd.delete();
    sched_wr.delete();
    aw_txn      = null;
    ar_txn      = null;
    r_active    = 1'b0;
    wx_active   = 1'b0;
    wx_cap      = 1'b0;
    wx_req      = 1'b0;
    rx_active   = 1'b0;
    accepted_aw = 0;
  endfunction

  // A write stays live until the fake DRAM holds all of it
  function automatic void retire_write(axi_txn t);
    if (!t.b_seen || t.exec_left != 0) return;
    foreach (live_w[i]) begin
      if (live_w[i] == t) begin
        live_w.delete(i);
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  longint cycle;
  int     adm_stop_left;

  // Throughput counters, sampled only while fast
  int     w_beats;
  int     w_bubbles;
  bit     w_seen;
  int     r_beats;
  int     r_bubbles;
  int     r_steady_bubbles;
  int     wr_chunks;
  int     wr_chunk_bubbles;
  int     rd_chunks;
  int     rd_chunk_bubbles;

  task automatic step_master();
    axi_txn t;

    // B channel
    if (bvalid && bready) begin
      if (b_q.size() == 0) begin
        fail("B with no write outstanding");
      end else begin
        t = b_q.pop_front();
        `CHECK(t.beats_sent == int'(t.len) + 1, "B before the last W beat");
        `CHECK(bid == t.id, $sformatf("BID %0d, expected %0d", bid, t.id));
        `CHECK(bresp == (t.decerr ? DECERR : OKAY), $sformatf("BRESP %0d for addr %h", bresp, t.addr
               ));
        if (!t.decerr) begin
          `CHECK(t.chunks_left == 0, "B before every write chunk was accepted");
          for (int n = 0; n <= int'(t.len); n++) begin
            for (int l = 0; l < BUS_BYTES; l++) begin
              if (t.lanes[n][l] && t.strb[n][l]) begin
                ref_mem[(t.beat_addr[n] & ~AXI_ADDR_W'(BUS_BYTES - 1)) + AXI_ADDR_W'(l)] =
                    t.data[n][l*8+:8];
                touched.push_back((t.beat_addr[n] & ~AXI_ADDR_W'(BUS_BYTES - 1)) + AXI_ADDR_W'(l));
              end
            end
          end
        end
        t.b_seen = 1'b1;
        retire_write(t);
        done_w++;
      end
    end

    // R channel
    if (rvalid && rready) begin
      if (r_active) `CHECK(rid == r_id, "R bursts interleaved");
      if (r_q[rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", rid));
      end else begin
        bit [1:0] resp;
        int       n;
        t    = r_q[rid][0];
        n    = t.beats_seen;
        resp = t.decerr ? DECERR : t.visit_err[t.visit_of_beat[n]] ? SLVERR : OKAY;
        `CHECK(rresp == resp, $sformatf(
               "RRESP %0d, expected %0d (addr %h beat %0d)", rresp, resp, t.addr, n));
        `CHECK(rlast == (n == int'(t.len)), $sformatf("RLAST wrong at beat %0d of %0d", n, t.len));
        if (resp != OKAY) begin
          `CHECK(rdata == '0, "error beat with nonzero data");
        end else begin
          int bad_lane;
          bad_lane = -1;
          for (int l = BUS_BYTES - 1; l >= 0; l--) begin
            if (t.lanes[n][l] && rdata[l*8+:8] != t.data[n][l*8+:8]) bad_lane = l;
          end
          `CHECK(bad_lane < 0, $sformatf(
                 "read data addr %h beat %0d lane %0d: %h, expected %h",
                 t.addr,
                 n,
                 bad_lane,
                 rdata[bad_lane*8+:8],
                 t.data[n][bad_lane*8+:8]
                 ));
        end
        t.beats_seen++;
        r_active = !rlast;
        r_id     = rid;
        if (rlast) begin
          void'(r_q[rid].pop_front());
          foreach (live_r[i]) begin
            if (live_r[i] == t) begin
              live_r.delete(i);
              break;
            end
          end
          done_r++;
        end
      end
    end

    // W channel
    if (wvalid && wready) begin
      t = w_q[0];
      t.beats_sent++;
      if (t.beats_sent == int'(t.len) + 1) void'(w_q.pop_front());
    end
    // A beat that is waiting stays on the bus
    if (!(wvalid && !wready)) begin
      if (w_q.size() > 0 && (fast || $urandom_range(99) < valid_pct)) begin
        t = w_q[0];
        wvalid <= 1'b1;
        wdata  <= t.data[t.beats_sent];
        wstrb  <= t.strb[t.beats_sent];
        wlast  <= (t.beats_sent == int'(t.len));
      end else begin
        wvalid <= 1'b0;
      end
    end

    // AW channel
    if (awvalid && awready) begin
      accepted_aw++;
      aw_txn.aw_done = 1'b1;
      expect_chunks(aw_txn);
      aw_txn = null;
    end
    if (aw_txn == null && pend_w.size() > 0 && (fast || $urandom_range(99) < valid_pct)) begin
      t = pend_w[0];
      if (!overlaps(t, live_r)) begin
        void'(pend_w.pop_front());
        aw_txn = t;
        w_q.push_back(t);
        b_q.push_back(t);
        live_w.push_back(t);
        if (t.decerr) decerr_bursts++;
      end
    end
    awvalid <= (aw_txn != null);
    if (aw_txn != null) begin
      awid    <= aw_txn.id;
      awaddr  <= aw_txn.addr;
      awlen   <= aw_txn.len;
      awsize  <= aw_txn.size;
      awburst <= aw_txn.burst;
    end

    // AR channel
    if (arvalid && arready) begin
      accepted_ar++;
      expect_chunks(ar_txn);
      r_q[ar_txn.id].push_back(ar_txn);
      ar_txn = null;
    end
    if (ar_txn == null && pend_r.size() > 0 && (fast || $urandom_range(99) < valid_pct)) begin
      t = pend_r[0];
      if (!overlaps(t, live_w)) begin
        void'(pend_r.pop_front());
        // Nothing overlapping is in flight, so the expected data is known now
        for (int n = 0; n <= int'(t.len); n++) begin
          for (int l = 0; l < BUS_BYTES; l++) begin
            t.data[n][l*8+:8] =
                ref_read((t.beat_addr[n] & ~AXI_ADDR_W'(BUS_BYTES - 1)) + AXI_ADDR_W'(l));
          end
        end
        ar_txn = t;
        live_r.push_back(t);
        if (t.decerr) decerr_bursts++;
      end
    end
    arvalid <= (ar_txn != null);
    if (ar_txn != null) begin
      arid    <= ar_txn.id;
      araddr  <= ar_txn.addr;
      arlen   <= ar_txn.len;
      arsize  <= ar_txn.size;
      arburst <= ar_txn.burst;
    end

    bready <= fast || ($urandom_range(99) < bready_pct);
    rready <= fast || ($urandom_range(99) < rready_pct);
  endtask

  function automatic bit same_chunk(exp_chunk_t e, lx_chunk_t c);
    return e.bank == c.bank && e.row == c.row && e.ccol == c.ccol && e.bl32 == c.bl32 &&
        e.masked == c.masked && c.port == PORT_W'(PORT);
  endfunction

  task automatic step_sched();
    sched_chunk_t                  c;
    int                            pick;
    bit           [AXI_ADDR_W-1:0] base;

    // Chunk intake
    if (chunk.rd_valid && chunk.rd_ready) begin
      if (exp_rd.size() == 0) begin
        fail("unexpected read chunk");
      end else begin
        c.exp = exp_rd.pop_front();
        `CHECK(same_chunk(c.exp, chunk.rd_chunk) && !chunk.rd_chunk.write, $sformatf(
               "read chunk bank %0d row %h ccol %h bl32 %0d, expected %0d %h %h %0d",
               chunk.rd_chunk.bank,
               chunk.rd_chunk.row,
               chunk.rd_chunk.ccol,
               chunk.rd_chunk.bl32,
               c.exp.bank,
               c.exp.row,
               c.exp.ccol,
               c.exp.bl32
               ));
        c.slot = chunk.rd_chunk.slot;
        c.seq  = chunk_seq++;
        c.exp.txn.chunks_left--;
        sched_rd.push_back(c);
      end
    end
    if (chunk.wr_valid && chunk.wr_ready) begin
      if (exp_wr.size() == 0) begin
        fail("unexpected write chunk");
      end else begin
        c.exp = exp_wr.pop_front();
        `CHECK(same_chunk(c.exp, chunk.wr_chunk) && chunk.wr_chunk.write, $sformatf(
               "write chunk bank %0d row %h ccol %h bl32 %0d masked %0d, expected %0d %h %h %0d %0d",
               chunk.wr_chunk.bank,
               chunk.wr_chunk.row,
               chunk.wr_chunk.ccol,
               chunk.wr_chunk.bl32,
               chunk.wr_chunk.masked,
               c.exp.bank,
               c.exp.row,
               c.exp.ccol,
               c.exp.bl32,
               c.exp.masked
               ));
        c.slot = chunk.wr_chunk.slot;
        c.seq  = chunk_seq++;
        c.exp.txn.chunks_left--;
        sched_wr.push_back(c);
      end
    end

    // Write-buffer data of the read issued last cycle
    if (wx_cap) begin
      base = map_inv(wx_cap_chunk.exp.bank, wx_cap_chunk.exp.row, wx_cap_chunk.exp.ccol & 6'h3e);
      for (int l = 0; l < BUS_BYTES; l++) begin
        int ofs;
        bit written;
        ofs     = wx_cap_beat * BUS_BYTES + l;
        written = wx_cap_chunk.exp.txn.visit_strb[wx_cap_chunk.exp.visit][ofs];
        `CHECK(wbuf.rd_mask[l] == !written, $sformatf("write mask beat %0d lane %0d", wx_cap_beat, l
               ));
        if (written) begin
          `CHECK(
              wbuf.rd_data[l*8+:8] ==
                wx_cap_chunk.exp.txn.visit_data[wx_cap_chunk.exp.visit][ofs*8+:8],
              "write-buffer data");
          dram[base+AXI_ADDR_W'(ofs)] = wbuf.rd_data[l*8+:8];
        end
      end
      if (wx_cap_last) begin
        wx_cap_chunk.exp.txn.exec_left--;
        retire_write(wx_cap_chunk.exp.txn);
      end
    end
    wx_cap       = wx_req;
    wx_cap_last  = wx_req_last;
    wx_cap_beat  = wx_req_beat;
    wx_cap_chunk = wx_req_chunk;
    wx_req       = 1'b0;

    // Write executor, in acceptance order
    if (!wx_active && sched_wr.size() > 0 && (fast || $urandom_range(99) < 40)) begin
      wx        = sched_wr.pop_front();
      wx_active = 1'b1;
      wx_beat   = wx.exp.bl32 ? 0 : (wx.exp.ccol[0] ? 2 : 0);
      wx_end    = wx.exp.bl32 ? 3 : wx_beat + 1;
    end
    wbuf.rd_en      <= 1'b0;
    wbuf.rd_release <= 1'b0;
    if (wx_active && (fast || $urandom_range(99) < 80)) begin
      wbuf.rd_en      <= 1'b1;
      wbuf.rd_slot    <= wx.slot;
      wbuf.rd_beat    <= BEAT_W'(wx_beat);
      wbuf.rd_release <= (wx_beat == wx_end);
      wx_req       = 1'b1;
      wx_req_beat  = wx_beat;
      wx_req_chunk = wx;
      wx_req_last  = (wx_beat == wx_end);
      if (wx_beat == wx_end) wx_active = 1'b0;
      wx_beat++;
    end

    // Read executor, in any order behind older writes to the same block
    rret.valid <= 1'b0;
    if (!rx_active && sched_rd.size() > 0 && (fast || $urandom_range(99) < 50)) begin
      pick = fast ? 0 : $urandom_range(sched_rd.size() - 1);
      if (!read_blocked(sched_rd[pick])) begin
        rx = sched_rd[pick];
        sched_rd.delete(pick);
        rx_active = 1'b1;
        rx_beat   = rx.exp.bl32 ? 0 : (rx.exp.ccol[0] ? 2 : 0);
        rx_end    = rx.exp.bl32 ? 3 : rx_beat + 1;
        rx_delay  = fast ? 0 : $urandom_range(3);
        if (!fast && $urandom_range(99) < err_pct) begin
          rx.exp.txn.visit_err[rx.exp.visit] = 1'b1;
          slverr_chunks++;
        end
      end
    end
    if (rx_active && rx_delay > 0) begin
      rx_delay--;
    end else if (rx_active) begin
      bit [AXI_DATA_W-1:0] d;
      base = map_inv(rx.exp.bank, rx.exp.row, rx.exp.ccol & 6'h3e);
      for (int l = 0; l < BUS_BYTES; l++)
      d[l*8+:8] = dram_read(base + AXI_ADDR_W'(rx_beat * 16 + l));
      if (rx.exp.txn.visit_err[rx.exp.visit]) d = {$urandom, $urandom, $urandom, $urandom};
      rret.valid    <= 1'b1;
      rret.port_idx <= PORT_W'(PORT);
      rret.slot     <= rx.slot;
      rret.beat     <= BEAT_W'(rx_beat);
      rret.data     <= d;
      rret.err      <= rx.exp.txn.visit_err[rx.exp.visit];
      rret.last     <= (rx_beat == rx_end);
      if (rx_beat == rx_end) rx_active = 1'b0;
      rx_beat++;
    end else if (!fast && $urandom_range(99) < 10) begin
      // Beats of the other ports pass by and must be ignored
      rret.valid    <= 1'b1;
      rret.port_idx <= PORT_W'((PORT + 1 + $urandom_range(1)) % NUM_PORTS);
      rret.slot     <= SLOT_W'($urandom);
      rret.beat     <= BEAT_W'($urandom);
      rret.data     <= {$urandom, $urandom, $urandom, $urandom};
      rret.err      <= 1'b0;
      rret.last     <= 1'($urandom);
    end

    chunk.rd_ready <= fast || ($urandom_range(99) < rd_ready_pct);
    chunk.wr_ready <= fast || ($urandom_range(99) < wr_ready_pct);
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle checks
  // ---------------------------------------------------------------------------
  bit rst_prev;
  bit w_owed;
  int gen_kind_count     [4];
  int gen_size_count     [5];
  int zero_strb_bursts;
  int wrap_revisits;
  int long_bursts;
  int adm_stop_cycles;
  int first_cycle_offers;
  int w_during_stop;

  task automatic step_checks();
    // Outputs must be quiet in the first cycle after reset
    if (!rst_prev) begin
      if (awvalid || arvalid) first_cycle_offers++;
      `CHECK(!awready && !arready && !wready && !bvalid && !rvalid,
             "ready or valid in the first cycle after reset");
    end

    // Admission
    if (!seq.traffic_en || seq.adm_stop) begin
      `CHECK(!awready && !arready, "address accepted without admission");
      adm_stop_cycles++;
      if (wvalid && wready) w_during_stop++;
    end

    // busy_o covers owed W data, chunks not yet offered and reads not returned
    w_owed = 1'b0;
    foreach (w_q[i]) if (w_q[i].aw_done) w_owed = 1'b1;
    if (w_owed || exp_wr.size() > 0 || exp_rd.size() > 0 || sched_rd.size() > 0 || rx_active) begin
      `CHECK(busy_o, "busy_o low with work in the port");
    end
    `CHECK(req_o == (awvalid || arvalid || busy_o), "req_o");
    if (decerr_o) decerr_pulses++;
  endtask

  task automatic step_counters();
    if (!fast) return;
    if (wvalid && wready) begin
      if (w_seen) w_bubbles += w_gap;
      w_gap  = 0;
      w_seen = 1'b1;
      w_beats++;
    end else if (w_seen && w_q.size() > 0) begin
      w_gap++;
    end
    if (rvalid && rready) begin
      if (r_beats > 0) begin
        r_bubbles += r_gap;
        if (r_beats >= 64) r_steady_bubbles += r_gap;
      end
      r_gap = 0;
      r_beats++;
    end else if (r_beats > 0) begin
      r_gap++;
    end
    if (chunk.rd_valid && chunk.rd_ready) begin
      if (rd_chunks > 0) rd_chunk_bubbles += rd_gap;
      rd_gap = 0;
      rd_chunks++;
    end else if (rd_chunks > 0) begin
      rd_gap++;
    end
    if (chunk.wr_valid && chunk.wr_ready) begin
      if (wr_chunks > 0) wr_chunk_bubbles += wr_gap;
      wr_gap = 0;
      wr_chunks++;
    end else if (wr_chunks > 0) begin
      wr_gap++;
    end
  endtask

  int w_gap;
  int r_gap;
  int rd_gap;
  int wr_gap;

  function automatic void clear_counters();
    w_beats          = 0;
    w_bubbles        = 0;
    w_gap            = 0;
    w_seen           = 1'b0;
    r_beats          = 0;
    r_bubbles        = 0;
    r_steady_bubbles = 0;
    r_gap            = 0;
    rd_chunks        = 0;
    rd_chunk_bubbles = 0;
    rd_gap           = 0;
    wr_chunks        = 0;
    wr_chunk_bubbles = 0;
    wr_gap           = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Generation
  // ---------------------------------------------------------------------------
  bit gen_write_only;
  bit gen_read_only;

  function automatic axi_txn gen_long(bit write);
    axi_txn t;
    t       = gen_random(write);
    t.burst = INCR;
    t.len   = 8'd255;
    case ($urandom_range(
        2
    ))
      0:       t.size = 3'd4;
      1:       t.size = 3'd2;
      default: t.size = 3'd0;
    endcase
    t.addr = (t.addr & ~AXI_ADDR_W'(PAGE_BYTES - 1)) |
        ((t.size == 3'd4) ? '0 : AXI_ADDR_W'($urandom_range(PAGE_BYTES - 256 * (1 << t.size))));
    t.data = new[256];
    t.strb = new[256];
    for (int n = 0; n < 256; n++) begin
      t.data[n] = {$urandom, $urandom, $urandom, $urandom};
      t.strb[n] = ($urandom_range(9) == 0) ? AXI_STRB_W'($urandom) : '1;
    end
    return t;
  endfunction

  task automatic step_gen();
    axi_txn t;
    bit     write;
    if (gen_left == 0 || pend_w.size() + pend_r.size() >= 4) return;
    write = gen_write_only ? 1'b1 : gen_read_only ? 1'b0 : 1'($urandom_range(1));
    case (mode)
      MODE_WSTREAM, MODE_RSTREAM: t = gen_stream(write, stream_index++, 1'b0);
      MODE_FIXED: t = gen_stream(write, stream_index++, 1'b1);
      default: t = ($urandom_range(39) == 0) ? gen_long(write) : gen_random(write);
    endcase
    prepare(t);
    gen_kind_count[t.burst]++;
    gen_size_count[t.size]++;
    if (t.len == 8'd255) long_bursts++;
    if (t.write) begin
      bit zero;
      zero = 1'b1;
      foreach (t.visit_strb[v]) if (t.visit_strb[v] != 0) zero = 1'b0;
      if (zero) zero_strb_bursts++;
    end
    for (int v = 1; v < t.num_visits; v++) begin
      if (t.burst == WRAP && t.visit_block[v] == t.visit_block[0]) wrap_revisits++;
    end
    if (t.write) pend_w.push_back(t);
    else pend_r.push_back(t);
    gen_left--;
  endtask

  // ---------------------------------------------------------------------------
  // Main cycle process
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n && rst_prev) begin
      flush_all();
      awvalid         <= 1'b0;
      arvalid         <= 1'b0;
      wvalid          <= 1'b0;
      wbuf.rd_en      <= 1'b0;
      wbuf.rd_release <= 1'b0;
      rret.valid      <= 1'b0;
    end else begin
      if (rst_n) step_checks();
      step_counters();
      step_master();
      step_sched();
      step_gen();
      if (rst_n && !fast && adm_stop_left == 0 && $urandom_range(999) < 3) begin
        adm_stop_left = $urandom_range(60, 10);
      end
      if (adm_stop_left > 0) adm_stop_left--;
      seq.adm_stop <= (adm_stop_left > 0);
    end
    rst_prev = rst_n;
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  function automatic bit drained();
    bit empty;
    empty = gen_left == 0 && pend_w.size() == 0 && pend_r.size() == 0 && aw_txn == null &&
        ar_txn == null && w_q.size() == 0 && b_q.size() == 0 && live_w.size() == 0 &&
        live_r.size() == 0 && sched_rd.size() == 0 && sched_wr.size() == 0 && !wx_active &&
        !wx_cap && !wx_req && !rx_active;
    for (int i = 0; i < NUM_IDS; i++) if (r_q[i].size() != 0) empty = 1'b0;
    return empty;
  endfunction

  task automatic wait_drained(string name);
    longint start;
    start = cycle;
    while (!drained()) begin
      @(posedge clk);
      if (cycle - start > TIMEOUT_CYCLES / 8) begin
        $display(
            "%0t ERROR: phase %s hangs: pend %0d/%0d w_q %0d b_q %0d live %0d/%0d sched %0d/%0d",
            $time, name, pend_w.size(), pend_r.size(), w_q.size(), b_q.size(), live_w.size(),
            live_r.size(), sched_rd.size(), sched_wr.size());
        fail($sformatf("phase %s hangs", name));
        finish_test();
      end
    end
    repeat (8) @(posedge clk);
    `CHECK(!busy_o && !req_o, $sformatf("busy_o or req_o high after phase %s", name));
    $display("phase %-10s done at cycle %0d: writes %0d reads %0d errors %0d", name, cycle, done_w,
             done_r, errors);
  endtask

  task automatic run_phase(string name, mode_e m, int count, bit is_fast, bit brc, bit bank_xor,
                           int reset_after);
    map_brc = brc;
    map_xor = bank_xor;
    cfg.gcfg.map_brc <= brc;
    cfg.gcfg.map_xor <= bank_xor;
    mode     = m;
    fast     = is_fast;
    gen_left = count;
    clear_counters();
    @(posedge clk);
    if (reset_after > 0) begin
      repeat (reset_after) @(posedge clk);
      $display("phase %-10s reset at cycle %0d with %0d writes and %0d reads in flight", name,
               cycle, live_w.size(), live_r.size());
      rst_n <= 1'b0;
      repeat ($urandom_range(6, 1)) @(posedge clk);
      rst_n <= 1'b1;
    end
    wait_drained(name);
  endtask

  int seed;

  initial begin
    // The simulator seed, when given, also picks the stimulus
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = DEFAULT_SEED;
    void'($urandom(seed));
    $display("seed %0d", seed);
    rst_n           = 1'b0;
    rst_prev        = 1'b0;
    cycle           = 0;
    cfg.timing      = '0;
    cfg.gcfg        = '0;
    seq.traffic_en  = 1'b0;
    seq.adm_stop    = 1'b0;
    awvalid         = 1'b0;
    arvalid         = 1'b0;
    wvalid          = 1'b0;
    wlast           = 1'b0;
    bready          = 1'b0;
    rready          = 1'b0;
    chunk.rd_ready  = 1'b0;
    chunk.wr_ready  = 1'b0;
    wbuf.rd_en      = 1'b0;
    wbuf.rd_release = 1'b0;
    wbuf.rd_slot    = '0;
    wbuf.rd_beat    = '0;
    rret.valid      = 1'b0;
    rret.port_idx   = '0;
    rret.slot       = '0;
    rret.beat       = '0;
    rret.data       = '0;
    rret.err        = 1'b0;
    rret.last       = 1'b0;
    rd_ready_pct    = 70;
    wr_ready_pct    = 70;
    bready_pct      = 70;
    rready_pct      = 70;
    valid_pct       = 70;
    err_pct         = 3;
    mode            = MODE_RANDOM;
    fast            = 1'b0;
    gen_left        = 0;
    chunk_seq       = 0;

    // Addresses offered before admission opens are held off
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    gen_left = 6;
    repeat (40) @(posedge clk);
    `CHECK(accepted_aw == 0 && accepted_ar == 0, "address accepted before traffic_en");
    seq.traffic_en <= 1'b1;
    wait_drained("admission");

    // Random traffic with resets in mid-traffic and map changes while idle
    run_phase("random", MODE_RANDOM, RANDOM_TXNS, 1'b0, 1'b0, 1'b0, 20000);
    run_phase("few_ids", MODE_FEW_IDS, RANDOM_TXNS / 2, 1'b0, 1'b1, 1'b1, 0);
    run_phase("xor", MODE_RANDOM, RANDOM_TXNS / 2, 1'b0, 1'b0, 1'b1, 9000);

    // Backpressure-free streams for the throughput checks
    gen_write_only = 1'b1;
    run_phase("wstream", MODE_WSTREAM, STREAM_BURSTS, 1'b1, 1'b0, 1'b0, 0);
    $display("W stream: %0d beats, %0d bubbles", w_beats, w_bubbles);
    `CHECK(w_beats == STREAM_BURSTS * 16 && w_bubbles == 0, "W stream has bubbles");
    run_phase("wfixed", MODE_FIXED, 1, 1'b1, 1'b0, 1'b0, 0);
    $display("FIXED write: %0d chunks, %0d bubbles", wr_chunks, wr_chunk_bubbles);
    `CHECK(wr_chunks == 16 && wr_chunk_bubbles == 0, "write chunks have bubbles");
    gen_write_only = 1'b0;
    gen_read_only  = 1'b1;
    run_phase("rstream", MODE_RSTREAM, STREAM_BURSTS, 1'b1, 1'b0, 1'b0, 0);
    $display("R stream: %0d beats, %0d bubbles, %0d after the first 64 beats", r_beats, r_bubbles,
             r_steady_bubbles);
    `CHECK(r_beats == STREAM_BURSTS * 16 && r_steady_bubbles == 0, "R stream has bubbles");
    run_phase("rfixed", MODE_FIXED, 1, 1'b1, 1'b0, 1'b0, 0);
    $display("FIXED read: %0d chunks, %0d bubbles", rd_chunks, rd_chunk_bubbles);
    `CHECK(rd_chunks == 16 && rd_chunk_bubbles == 0, "read chunks have bubbles");
    gen_read_only = 1'b0;

    // Final image
    foreach (dram[a]) begin
      `CHECK(dram[a] == ref_read(a), $sformatf(
             "DRAM byte %h is %h, reference %h", a, dram[a], ref_read(a)));
    end
    foreach (touched[i]) begin
      `CHECK(dram_read(touched[i]) == ref_read(touched[i]), "written byte missing in DRAM");
    end

    $display("bursts: FIXED %0d INCR %0d WRAP %0d, sizes %0d/%0d/%0d/%0d/%0d, long %0d",
             gen_kind_count[0], gen_kind_count[1], gen_kind_count[2], gen_size_count[0],
             gen_size_count[1], gen_size_count[2], gen_size_count[3], gen_size_count[4],
             long_bursts);
    $display("zero-strobe writes %0d, wrap revisits %0d, DECERR bursts %0d (pulses %0d)",
             zero_strb_bursts, wrap_revisits, decerr_bursts, decerr_pulses);
    `CHECK(decerr_pulses > 0 && decerr_pulses <= decerr_bursts, "decerr_o pulse count");
    $display("SLVERR chunks %0d, admission-stop cycles %0d with %0d W beats taken", slverr_chunks,
             adm_stop_cycles, w_during_stop);
    $display("addresses offered in the first cycle after a reset: %0d", first_cycle_offers);
    `CHECK(
        decerr_bursts > 0 && slverr_chunks > 0 && zero_strb_bursts > 0 && wrap_revisits > 0 &&
          long_bursts > 0 && w_during_stop > 0 && first_cycle_offers > 0,
        "a stimulus class was never generated");
    finish_test();
  end

  initial begin
    #(2 * TIMEOUT_CYCLES);
    fail("timeout");
    finish_test();
  end

endmodule
