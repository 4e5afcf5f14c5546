// =============================================================================
// lx_traffic.svh : random AXI burst generator
// =============================================================================

class lx_traffic;

  // ---------------------------------------------------------------------------
  // Mix, in percent
  // ---------------------------------------------------------------------------
  int                 read_pct;
  int                 narrow_pct;
  int                 fixed_pct;
  int                 wrap_pct;
  int                 lock_pct;
  int                 beyond_pct;
  int                 zero_strobe_pct;
  int                 sparse_strobe_pct;
  int                 random_strobe_pct;
  int                 max_len;
  int                 long_pct;
  int                 id_count;
  bit                 block_64;

  // ---------------------------------------------------------------------------
  // Address window: rows x banks x 64-byte blocks of a page
  // ---------------------------------------------------------------------------
  bit                 map_brc;
  bit                 map_xor;
  int                 row_base;
  int                 row_count;
  bit [NUM_BANKS-1:0] bank_mask;
  int                 block_base;
  int                 block_count;

  function new();
    read_pct          = 50;
    narrow_pct        = 15;
    fixed_pct         = 10;
    wrap_pct          = 15;
    lock_pct          = 3;
    beyond_pct        = 2;
    zero_strobe_pct   = 0;
    sparse_strobe_pct = 0;
    random_strobe_pct = 20;
    max_len           = 15;
    long_pct          = 0;
    id_count          = AXI_IDS;
    block_64          = 1'b0;
    map_brc           = 1'b0;
    map_xor           = 1'b0;
    row_base          = 0;
    row_count         = 16;
    bank_mask         = '1;
    block_base        = 0;
    block_count       = 8;
  endfunction

  // Bank field for a wanted bank, undoing the XOR hash
  function bit [AXI_ADDR_W-1:0] block_address(int row, int bank, int block);
    bit [BANK_W-1:0] field;
    field = BANK_W'(bank);
    if (map_xor) field ^= BANK_W'(row);
    if (map_brc)
      return (AXI_ADDR_W'(field) << (ROW_MAX_W + 11)) | (AXI_ADDR_W'(row) << 11) |
             (AXI_ADDR_W'(block) << 6);
    return (AXI_ADDR_W'(row) << 14) | (AXI_ADDR_W'(field) << 11) | (AXI_ADDR_W'(block) << 6);
  endfunction

  function int pick_bank();
    int bank;
    do bank = $urandom_range(NUM_BANKS - 1); while (!bank_mask[bank]);
    return bank;
  endfunction

  function bit [AXI_ADDR_W-1:0] pick_block();
    return block_address(
        row_base + $urandom_range(
            row_count - 1
        ),
        pick_bank(),
        block_base + $urandom_range(
            block_count - 1)
    );
  endfunction

  function bit [AXI_DATA_W-1:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  function lx_axi_txn make(bit write);
    lx_axi_txn txn = new();
    int        room;
    txn.write = write;
    txn.id    = AXI_ID_W'($urandom_range(id_count - 1));
    txn.lock  = $urandom_range(99) < lock_pct;

    // Full 4 KiB bursts start on a page boundary
    if ($urandom_range(99) < long_pct) begin
      txn.addr  = pick_block() & ~AXI_ADDR_W'(4095);
      txn.size  = 3'd4;
      txn.len   = 8'd255;
      txn.burst = AXI_INCR;
    end else if (block_64) begin
      txn.addr  = pick_block();
      txn.size  = 3'd4;
      txn.len   = 8'd3;
      txn.burst = AXI_INCR;
    end else begin
      txn.size = ($urandom_range(99) < narrow_pct) ? 3'($urandom_range(3)) : 3'd4;
      txn.addr = pick_block() + AXI_ADDR_W'($urandom_range(63));
      if ($urandom_range(99) < fixed_pct) begin
        txn.burst = AXI_FIXED;
        txn.len   = 8'($urandom_range(max_len < 15 ? max_len : 15));
      end else if ($urandom_range(99) < wrap_pct) begin
        txn.burst = AXI_WRAP;
        txn.len   = 8'((2 << $urandom_range(3)) - 1);
        txn.addr  = (txn.addr >> txn.size) << txn.size;
      end else begin
        txn.burst = AXI_INCR;
        txn.len   = 8'($urandom_range(max_len));
        room      = (4096 - int'(((txn.addr >> txn.size) << txn.size) % 4096)) >> txn.size;
        if (int'(txn.len) + 1 > room) txn.len = 8'(room - 1);
      end
    end
    if ($urandom_range(99) < beyond_pct)
      txn.addr[AXI_ADDR_W-1:AXI_ADDR_W-2] = 2'($urandom_range(1, 3));
    if (write) fill(txn);
    return txn;
  endfunction

  // Strobes stay inside the beat's lanes as AXI requires
  function void fill(lx_axi_txn txn);
    int                  kind;
    bit [AXI_STRB_W-1:0] lanes;
    bit [AXI_STRB_W-1:0] strobe;
    kind = $urandom_range(99);
    txn.data.delete();
    txn.strb.delete();
    for (int n = 0; n < txn.beats(); n++) begin
      lanes = txn.lane_mask(n);
      if (kind < zero_strobe_pct) strobe = '0;
      else if (kind < zero_strobe_pct + sparse_strobe_pct) strobe = sparse_strobe();
      else if (kind < zero_strobe_pct + sparse_strobe_pct + random_strobe_pct)
        strobe = AXI_STRB_W'($urandom);
      else strobe = '1;
      txn.data.push_back(random_data());
      txn.strb.push_back(strobe & lanes);
    end
  endfunction

  // One lane, sometimes two
  function bit [AXI_STRB_W-1:0] sparse_strobe();
    bit [AXI_STRB_W-1:0] strobe;
    strobe                               = '0;
    strobe[$urandom_range(AXI_STRB_W-1)] = 1'b1;
    if ($urandom_range(3) == 0) strobe[$urandom_range(AXI_STRB_W-1)] = 1'b1;
    return strobe;
  endfunction

endclass
