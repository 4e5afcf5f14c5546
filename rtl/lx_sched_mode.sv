// =============================================================================
// lx_sched_mode.sv : read and write batching mode
// =============================================================================

module lx_sched_mode
  import lx_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic [    DEPTH-1:0] entry_valid,
    input logic [    DEPTH-1:0] entry_write,
    input logic [    DEPTH-1:0] live_dep,
    input logic [NUM_PORTS-1:0] wbuf_full,
    input logic [   QCNT_W-1:0] wm_high,
    input logic [   QCNT_W-1:0] wm_low,

    output logic write_mode
);

  // ---------------------------------------------------------------------------
  // Queue summary
  // ---------------------------------------------------------------------------
  // Writes are counted in groups of eight and summed a cycle later to keep the
  // adder short. The watermarks see the count two cycles late.
  localparam int GROUP = 8;
  localparam int GROUPS = (DEPTH + GROUP - 1) / GROUP;
  localparam int GROUP_W = $clog2(GROUP + 1);

  logic [GROUPS-1:0][GROUP_W-1:0] group_count;
  logic [GROUPS-1:0][GROUP_W-1:0] group_count_q;
  logic [QCNT_W-1:0]              write_sum;
  logic                           read_ready;
  logic                           write_ready;
  logic [QCNT_W-1:0]              write_count;
  logic                           wbuf_full_any;

  always_comb begin
    group_count = '0;
    for (int i = 0; i < DEPTH; i++) begin
      group_count[i/GROUP] = group_count[i/GROUP] + GROUP_W'(entry_valid[i] && entry_write[i]);
    end

    write_sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      write_sum = write_sum + QCNT_W'(group_count_q[g]);
    end
  end

  assign read_ready  = |(entry_valid & ~entry_write & ~live_dep);
  assign write_ready = |(entry_valid & entry_write & ~live_dep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count_q <= '0;
      write_count   <= '0;
      wbuf_full_any <= 1'b0;
    end else begin
      group_count_q <= group_count;
      write_count   <= write_sum;
      wbuf_full_any <= |wbuf_full;
    end
  end

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  // A turn needs an entry that can issue in the new direction, and a full
  // write buffer holds write mode below the low watermark. Without either rule
  // the mode could flip every cycle.
  logic to_write;
  logic to_read;

  assign to_write = write_ready && ((write_count >= wm_high) || wbuf_full_any || !read_ready);
  assign to_read  = read_ready && (!write_ready || ((write_count <= wm_low) && !wbuf_full_any));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_mode <= 1'b0;
    end else if (write_mode) begin
      write_mode <= !to_read;
    end else begin
      write_mode <= to_write;
    end
  end

endmodule
