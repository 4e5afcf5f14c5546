// =============================================================================
// lx_axi_master.svh : AXI4 master with checks on B and R
// =============================================================================

class lx_axi_master;

  localparam int ACCEPT_LOG = 4096;

  virtual lx_axi_if vif;
  int               inst;
  int               port;
  lx_ref_model      model;

  // ---------------------------------------------------------------------------
  // Knobs, in percent per cycle
  // ---------------------------------------------------------------------------
  int               bready_pct;
  int               rready_pct;
  int               aw_idle_pct;
  int               w_idle_pct;
  int               ar_idle_pct;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  lx_axi_txn        aw_queue          [      $];
  lx_axi_txn        ar_queue          [      $];
  lx_axi_txn        w_queue           [      $];
  lx_axi_txn        write_open        [AXI_IDS] [$];
  lx_axi_txn        read_open         [AXI_IDS] [$];
  lx_axi_txn        read_current;
  lx_axi_txn        aw_current;
  lx_axi_txn        ar_current;
  int               w_beat;
  bit               w_driven;
  bit               enabled;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  int               writes_open;
  int               reads_open;
  longint           writes_done;
  longint           reads_done;
  longint           read_beats;
  longint           aw_accepts;
  longint           ar_accepts;
  longint           first_accept_time;
  longint           last_accept_time;
  longint           address_stalls;
  longint           accept_log        [      $];

  function new(virtual lx_axi_if vif, int inst, int port, lx_ref_model model);
    this.vif    = vif;
    this.inst   = inst;
    this.port   = port;
    this.model  = model;
    bready_pct  = 100;
    rready_pct  = 100;
    aw_idle_pct = 0;
    w_idle_pct  = 0;
    ar_idle_pct = 0;
    flush();
  endfunction

  // Everything in flight is dropped, as the design does on reset
  function void flush();
    aw_queue.delete();
    ar_queue.delete();
    w_queue.delete();
    for (int id = 0; id < AXI_IDS; id++) begin
      write_open[id].delete();
      read_open[id].delete();
    end
    read_current      = null;
    aw_current        = null;
    ar_current        = null;
    w_beat            = 0;
    w_driven          = 1'b0;
    writes_open       = 0;
    reads_open        = 0;
    first_accept_time = -1;
    last_accept_time  = -1;
    accept_log.delete();
  endfunction

  function void push(lx_axi_txn txn);
    txn.inst = inst;
    txn.port = port;
    if (txn.write) begin
      aw_queue.push_back(txn);
      writes_open++;
    end else begin
      ar_queue.push_back(txn);
      reads_open++;
    end
  endfunction

  function int pending();
    return writes_open + reads_open;
  endfunction

  function bit idle();
    return pending() == 0;
  endfunction

  // Bursts whose address was taken and whose response is still due
  function int accepted_count(bit write);
    int total = 0;
    for (int id = 0; id < AXI_IDS; id++)
    total += write ? write_open[id].size() : read_open[id].size();
    return total;
  endfunction

  function bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge: sample the handshakes, then drive the next values
  // ---------------------------------------------------------------------------
  task step(longint now);
    bit aw_taken;
    bit w_taken;
    bit ar_taken;

    if (!enabled) begin
      drive_idle();
      return;
    end

    aw_taken = vif.awvalid && vif.awready;
    w_taken  = vif.wvalid && vif.wready;
    ar_taken = vif.arvalid && vif.arready;
    if (vif.awvalid && !vif.awready) address_stalls++;
    if (vif.bvalid && !vif.bready) lx_cover("b_backpressure");
    if (vif.rvalid && !vif.rready) lx_cover("r_backpressure");
    if (aw_taken) accept_aw(now);
    if (w_taken) accept_w(now);
    if (vif.bvalid && vif.bready) take_b(now);
    if (ar_taken) accept_ar(now);
    if (vif.rvalid && vif.rready) take_r(now);

    if (!vif.awvalid || aw_taken) drive_aw(now);
    if (!vif.wvalid || w_taken) drive_w();
    if (!vif.arvalid || ar_taken) drive_ar(now);
    vif.bready <= chance(bready_pct);
    vif.rready <= chance(rready_pct);
  endtask

  task drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rready  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Address and data channels
  // ---------------------------------------------------------------------------
  task drive_aw(longint now);
    lx_axi_txn txn;
    vif.awvalid <= 1'b0;
    aw_current = null;
    if (aw_queue.size() == 0 || chance(aw_idle_pct)) return;
    txn              = aw_queue.pop_front();
    txn.present_time = now;
    aw_current       = txn;
    vif.awvalid <= 1'b1;
    vif.awid    <= txn.id;
    vif.awaddr  <= txn.addr;
    vif.awlen   <= txn.len;
    vif.awsize  <= txn.size;
    vif.awburst <= txn.burst;
    vif.awlock  <= txn.lock;
    vif.awcache <= 4'($urandom_range(15));
    vif.awprot  <= 3'($urandom_range(7));
    vif.awqos   <= 4'($urandom_range(15));
    w_queue.push_back(txn);
  endtask

  // Data may lead its address: the port must hold it until the AW is taken
  task drive_w();
    lx_axi_txn txn;
    vif.wvalid <= 1'b0;
    if (w_queue.size() == 0 || chance(w_idle_pct)) return;
    txn = w_queue[0];
    vif.wvalid <= 1'b1;
    vif.wdata  <= txn.data[w_beat];
    vif.wstrb  <= txn.strb[w_beat];
    vif.wlast  <= (w_beat == int'(txn.len));
  endtask

  task drive_ar(longint now);
    lx_axi_txn txn;
    vif.arvalid <= 1'b0;
    ar_current = null;
    if (ar_queue.size() == 0 || chance(ar_idle_pct)) return;
    txn              = ar_queue.pop_front();
    txn.present_time = now;
    ar_current       = txn;
    vif.arvalid <= 1'b1;
    vif.arid    <= txn.id;
    vif.araddr  <= txn.addr;
    vif.arlen   <= txn.len;
    vif.arsize  <= txn.size;
    vif.arburst <= txn.burst;
    vif.arlock  <= txn.lock;
    vif.arcache <= 4'($urandom_range(15));
    vif.arprot  <= 3'($urandom_range(7));
    vif.arqos   <= 4'($urandom_range(15));
  endtask

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  function void note_accept(longint now);
    if (first_accept_time < 0) first_accept_time = now;
    last_accept_time = now;
    accept_log.push_back(now);
    if (accept_log.size() > ACCEPT_LOG) void'(accept_log.pop_front());
  endfunction

  // Earliest address handshake after a time, of those still kept
  function longint first_accept_after(longint after);
    foreach (accept_log[i]) if (accept_log[i] > after) return accept_log[i];
    return -1;
  endfunction

  function void cover_burst(lx_axi_txn txn);
    int strobes = 0;
    lx_cover(txn.write ? "write" : "read");
    if (txn.size != 3'd4) lx_cover("narrow");
    if (txn.burst == AXI_FIXED) lx_cover("burst_fixed");
    if (txn.burst == AXI_WRAP) lx_cover("burst_wrap");
    if (txn.len == 8'd255) lx_cover("burst_256");
    if (txn.lock) lx_cover("exclusive");
    if (model.beyond(txn)) lx_cover(txn.write ? "decerr_write" : "decerr_read");
    if (!txn.write) return;
    foreach (txn.strb[n]) strobes += $countones(txn.strb[n]);
    if (strobes == 0) lx_cover("strobe_zero");
    else if (strobes < txn.beats() * txn.bytes_per_beat() / 4) lx_cover("strobe_sparse");
  endfunction

  function void accept_aw(longint now);
    lx_axi_txn txn = aw_current;
    if (txn == null) begin
      lx_error($sformatf("i%0d p%0d AW handshake with nothing presented", inst, port));
      return;
    end
    aw_accepts++;
    note_accept(now);
    cover_burst(txn);
    model.write_accepted(txn, now);
    write_open[txn.id].push_back(txn);
  endfunction

  function void accept_w(longint now);
    lx_axi_txn txn;
    if (w_queue.size() == 0) begin
      lx_error($sformatf("i%0d p%0d W handshake with nothing presented", inst, port));
      return;
    end
    txn = w_queue[0];
    if (txn.accept_time < 0) lx_error($sformatf("W beat taken before its AW: %s", txn.describe()));
    if (w_beat == int'(txn.len)) begin
      txn.last_data_time = now;
      void'(w_queue.pop_front());
      w_beat = 0;
    end else begin
      w_beat++;
    end
  endfunction

  function void take_b(longint now);
    lx_axi_txn                txn;
    bit        [AXI_ID_W-1:0] id = vif.bid;
    if (write_open[id].size() == 0) begin
      lx_error($sformatf("i%0d p%0d B for ID %0h with no write open", inst, port, id));
      return;
    end
    txn = write_open[id].pop_front();
    if (txn.last_data_time < 0 || txn.last_data_time >= now)
      lx_error($sformatf("B before the last data beat: %s", txn.describe()));
    model.write_done(txn, vif.bresp, now);
    writes_done++;
    writes_open--;
  endfunction

  function void accept_ar(longint now);
    lx_axi_txn txn = ar_current;
    if (txn == null) begin
      lx_error($sformatf("i%0d p%0d AR handshake with nothing presented", inst, port));
      return;
    end
    ar_accepts++;
    note_accept(now);
    cover_burst(txn);
    model.read_accepted(txn, now);
    read_open[txn.id].push_back(txn);
  endfunction

  function void take_r(longint now);
    lx_axi_txn                txn;
    bit        [AXI_ID_W-1:0] id = vif.rid;
    bit                       last;
    if (read_current != null) begin
      txn = read_current;
      if (id != txn.id) begin
        lx_error($sformatf("R ID %0h interleaved into %s", id, txn.describe()));
        return;
      end
    end else begin
      if (read_open[id].size() == 0) begin
        lx_error($sformatf("i%0d p%0d R for ID %0h with no read open", inst, port, id));
        return;
      end
      txn = read_open[id][0];
    end
    last = (txn.beats_done == int'(txn.len));
    if (vif.rlast != last)
      lx_error($sformatf("RLAST %0b on beat %0d: %s", vif.rlast, txn.beats_done, txn.describe()));
    model.check_beat(txn, txn.beats_done, vif.rdata, vif.rresp, now);
    if (vif.rresp == AXI_SLVERR) lx_cover("slverr_beat");
    read_beats++;
    txn.beats_done++;
    if (last) begin
      void'(read_open[id].pop_front());
      read_current = null;
      model.read_done(txn, now);
      reads_done++;
      reads_open--;
    end else begin
      read_current = txn;
    end
  endfunction

endclass
