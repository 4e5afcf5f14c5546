// =============================================================================
// lx_ref_model.svh : memory image with the port ordering rules
// =============================================================================

// One write of one byte as seen at the ports. Times are in ps.
typedef struct {
  longint unsigned uid;
  byte unsigned    value;
  bit              known;
  longint          accept_time;
  longint          done_time;
  longint          superseded_time;
} lx_byte_rec_t;

class lx_ref_model;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  int              inst;
  longint unsigned capacity;
  lx_byte_rec_t    image[longint unsigned][$];
  int              live_reads[longint];
  bit              slverr_allowed;
  bit              initial_zero;
  longint          writes_accepted;

  // Statistics
  longint          reads_checked;
  longint          writes_checked;
  longint          beats_checked;
  longint          bytes_checked;
  longint          bytes_unknown;
  longint          decerr_reads;
  longint          decerr_writes;
  longint          slverr_beats;
  longint          mismatches;

  function new(int inst, longint unsigned capacity);
    this.inst     = inst;
    this.capacity = capacity;
    initial_zero  = 1'b1;
    clear();
  endfunction

  // The channel starts out zero. Writes in flight at a reset may or may not
  // have landed, so after a reset that followed writes nothing is assumed.
  function void clear();
    if (writes_accepted != 0) initial_zero = 1'b0;
    image.delete();
    live_reads.delete();
  endfunction

  function bit beyond(lx_axi_txn txn);
    longint unsigned first;
    longint unsigned last;
    txn.byte_range(first, last);
    return last >= capacity;
  endfunction

  function bit [1:0] expected_resp(lx_axi_txn txn);
    return beyond(txn) ? AXI_DECERR : AXI_OKAY;
  endfunction

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  function void write_accepted(lx_axi_txn txn, longint now);
    lx_byte_rec_t    rec;
    longint unsigned base;
    int              low;
    int              high;
    txn.accept_time = now;
    txn.expect_resp = expected_resp(txn);
    if (txn.expect_resp != AXI_OKAY) return;
    writes_accepted++;
    rec.uid             = txn.uid;
    rec.known           = 1'b1;
    rec.accept_time     = now;
    rec.done_time       = NEVER;
    rec.superseded_time = NEVER;
    for (int n = 0; n < txn.beats(); n++) begin
      txn.beat_lanes(n, low, high);
      base = longint'(txn.beat_addr(n)) & ~longint'(AXI_STRB_W - 1);
      for (int lane = low; lane <= high; lane++) begin
        if (!txn.strb[n][lane]) continue;
        rec.value = txn.data[n][8*lane+:8];
        if (!image.exists(base + lane)) add_unknown(base + lane);
        image[base+lane].push_back(rec);
      end
    end
  endfunction

  function void write_done(lx_axi_txn txn, bit [1:0] resp, longint now);
    longint unsigned base;
    longint unsigned address;
    int              low;
    int              high;
    writes_checked++;
    txn.done_time = now;
    if (resp != txn.expect_resp) begin
      lx_error($sformatf("BRESP %0d, expected %0d: %s", resp, txn.expect_resp, txn.describe()));
    end
    if (txn.expect_resp != AXI_OKAY) begin
      decerr_writes++;
      return;
    end
    for (int n = 0; n < txn.beats(); n++) begin
      txn.beat_lanes(n, low, high);
      base = longint'(txn.beat_addr(n)) & ~longint'(AXI_STRB_W - 1);
      for (int lane = low; lane <= high; lane++) begin
        if (!txn.strb[n][lane]) continue;
        address = base + lane;
        foreach (image[address][i]) begin
          if (image[address][i].uid == txn.uid) image[address][i].done_time = now;
        end
        foreach (image[address][i]) begin
          if (image[address][i].done_time < txn.accept_time &&
              image[address][i].superseded_time > now)
            image[address][i].superseded_time = now;
        end
        prune(address);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  function void read_accepted(lx_axi_txn txn, longint now);
    txn.accept_time = now;
    txn.expect_resp = expected_resp(txn);
    if (live_reads.exists(now)) live_reads[now]++;
    else live_reads[now] = 1;
  endfunction

  function void read_done(lx_axi_txn txn, longint now);
    txn.done_time = now;
    reads_checked++;
    if (txn.expect_resp == AXI_DECERR) decerr_reads++;
    if (live_reads.exists(txn.accept_time)) begin
      live_reads[txn.accept_time]--;
      if (live_reads[txn.accept_time] == 0) live_reads.delete(txn.accept_time);
    end
  endfunction

  // Checks beat n of a read, returned at time now
  function void check_beat(lx_axi_txn txn, int n, bit [AXI_DATA_W-1:0] rdata, bit [1:0] resp,
                           longint now);
    longint unsigned base;
    int              low;
    int              high;
    beats_checked++;
    txn.beat_lanes(n, low, high);
    base = longint'(txn.beat_addr(n)) & ~longint'(AXI_STRB_W - 1);

    // Error responses carry zero data
    if (resp == AXI_DECERR || resp == AXI_SLVERR) begin
      if (resp == AXI_SLVERR) slverr_beats++;
      if (resp == AXI_SLVERR) txn.slverr_beats++;
      if (resp != txn.expect_resp && !(resp == AXI_SLVERR && slverr_allowed &&
                                       txn.expect_resp == AXI_OKAY))
        lx_error($sformatf(
                 "RRESP %0d beat %0d, expected %0d: %s", resp, n, txn.expect_resp, txn.describe()));
      if (rdata != '0)
        lx_error($sformatf("RRESP %0d beat %0d with data %032h: %s", resp, n, rdata, txn.describe()
                 ));
      return;
    end
    if (resp != txn.expect_resp) begin
      lx_error($sformatf(
               "RRESP %0d beat %0d, expected %0d: %s", resp, n, txn.expect_resp, txn.describe()));
      return;
    end

    for (int lane = low; lane <= high; lane++) begin
      check_byte(txn, base + lane, rdata[8*lane+:8], now);
    end
  endfunction

  // A byte may hold every write that is not ordered after the read and not
  // overwritten by a write ordered before the read.
  function void check_byte(lx_axi_txn txn, longint unsigned address, byte unsigned value,
                           longint now);
    int    hit;
    int    hits;
    bit    any_value;
    string allowed;
    bytes_checked++;
    if (!image.exists(address)) begin
      if (!initial_zero) bytes_unknown++;
      else if (value != 0) begin
        mismatches++;
        lx_error($sformatf("byte %08h unwritten, read %02h: %s", address, value, txn.describe()));
      end
      return;
    end
    hits      = 0;
    hit       = -1;
    any_value = 1'b0;
    allowed   = "";
    foreach (image[address][i]) begin
      if (image[address][i].accept_time > now) continue;
      if (image[address][i].superseded_time < txn.accept_time) continue;
      if (!image[address][i].known) begin
        any_value = 1'b1;
        continue;
      end
      allowed = {allowed, $sformatf(" %02h", image[address][i].value)};
      if (image[address][i].value == value) begin
        hits++;
        hit = i;
      end
    end
    if (any_value && hits == 0) begin
      bytes_unknown++;
      return;
    end
    if (hits == 0) begin
      mismatches++;
      lx_error($sformatf(
               "byte %08h read %02h, allowed%s: %s", address, value, allowed, txn.describe()));
      return;
    end

    // A unique hit shows that its write was queued ahead of this read, so
    // every write ordered before it is gone for reads accepted from now on.
    if (hits == 1) begin
      longint accepted = image[address][hit].accept_time;
      foreach (image[address][i]) begin
        if (image[address][i].done_time < accepted && image[address][i].superseded_time > now)
          image[address][i].superseded_time = now;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Image upkeep
  // ---------------------------------------------------------------------------
  function void add_unknown(longint unsigned address);
    lx_byte_rec_t rec;
    rec.uid             = 0;
    rec.value           = 0;
    rec.known           = initial_zero;
    rec.accept_time     = -1;
    rec.done_time       = -1;
    rec.superseded_time = NEVER;
    image[address].push_back(rec);
  endfunction

  function longint oldest_live_read(longint now);
    longint oldest;
    if (live_reads.first(oldest)) return oldest;
    return now;
  endfunction

  // Drops records that no current or later read can return
  function void prune(longint unsigned address);
    longint horizon;
    int     i;
    horizon = oldest_live_read(lx_now());
    i       = 0;
    while (i < image[address].size()) begin
      if (image[address][i].superseded_time < horizon) image[address].delete(i);
      else i++;
    end
  endfunction

endclass
