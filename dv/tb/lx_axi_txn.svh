// =============================================================================
// lx_axi_txn.svh : one AXI4 burst and its byte lanes
// =============================================================================

class lx_axi_txn;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  bit                                      write;
  int                                      inst;
  int                                      port;
  bit                     [  AXI_ID_W-1:0] id;
  bit                     [AXI_ADDR_W-1:0] addr;
  bit                     [ AXI_LEN_W-1:0] len;
  bit                     [           2:0] size;
  bit                     [           1:0] burst;
  bit                                      lock;
  bit                     [AXI_DATA_W-1:0] data           [$];
  bit                     [AXI_STRB_W-1:0] strb           [$];

  // ---------------------------------------------------------------------------
  // Progress, times in ps of the shared clock
  // ---------------------------------------------------------------------------
  longint unsigned                         uid;
  bit                     [           1:0] expect_resp;
  longint                                  present_time;
  longint                                  accept_time;
  longint                                  last_data_time;
  longint                                  done_time;
  int                                      beats_done;
  int                                      slverr_beats;
  bit                                      tracked;

  static longint unsigned                  next_uid            = 1;

  function new();
    uid            = next_uid++;
    present_time   = -1;
    accept_time    = -1;
    last_data_time = -1;
    done_time      = -1;
  endfunction

  function int beats();
    return int'(len) + 1;
  endfunction

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  // Address of beat n by the AXI burst rules
  function bit [AXI_ADDR_W-1:0] beat_addr(int n);
    bit [AXI_ADDR_W-1:0] aligned;
    bit [AXI_ADDR_W-1:0] span;
    bit [AXI_ADDR_W-1:0] lower;
    bit [AXI_ADDR_W-1:0] offset;
    aligned = (addr >> size) << size;
    case (burst)
      AXI_FIXED: return addr;
      AXI_WRAP: begin
        span   = (AXI_ADDR_W'(len) + 1) << size;
        lower  = (addr / span) * span;
        offset = (addr - lower + (AXI_ADDR_W'(n) << size)) % span;
        return lower + offset;
      end
      default:   return (n == 0) ? addr : aligned + (AXI_ADDR_W'(n) << size);
    endcase
  endfunction

  // Lowest and highest byte lane that beat n uses
  function void beat_lanes(int n, output int low, output int high);
    bit [AXI_ADDR_W-1:0] address;
    bit [AXI_ADDR_W-1:0] aligned;
    address = beat_addr(n);
    aligned = (address >> size) << size;
    low     = int'(address % AXI_STRB_W);
    high    = int'(aligned % AXI_STRB_W) + bytes_per_beat() - 1;
  endfunction

  function bit [AXI_STRB_W-1:0] lane_mask(int n);
    int                  low;
    int                  high;
    bit [AXI_STRB_W-1:0] mask;
    beat_lanes(n, low, high);
    mask = '0;
    for (int lane = low; lane <= high; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  // First and last byte address the burst touches
  function void byte_range(output longint unsigned first, output longint unsigned last);
    longint unsigned address;
    int              low;
    int              high;
    first = '1;
    last  = 0;
    for (int n = 0; n < beats(); n++) begin
      beat_lanes(n, low, high);
      address = longint'(beat_addr(n)) & ~longint'(AXI_STRB_W - 1);
      if (address + low < first) first = address + low;
      if (address + high > last) last = address + high;
    end
  endfunction

  function string describe();
    return $sformatf(
        "%s i%0d p%0d id%0h addr %08h len %0d size %0d burst %0d uid %0d",
        write ? "WR" : "RD",
        inst,
        port,
        id,
        addr,
        len,
        size,
        burst,
        uid
    );
  endfunction

endclass
