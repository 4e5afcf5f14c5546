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

    input logic [    DEPTH-1:0]            entry_valid,
    input logic [    DEPTH-1:0]            entry_write,
    input logic [    DEPTH-1:0]            live_dep,
    input logic [    DEPTH-1:0][DEPTH-1:0] age,
    input logic [    DEPTH-1:0][AGE_W-1:0] wait_count,
    input logic [    AGE_W-1:0]            age_cap,
    input logic [NUM_PORTS-1:0]            wbuf_full,
    input logic [   QCNT_W-1:0]            wm_high,
    input logic [   QCNT_W-1:0]            wm_low,

    output logic write_mode,
    output logic aged_read,
    output logic aged_write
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
  // Oldest aged entry
  // ---------------------------------------------------------------------------
  // The oldest ready entry over the age cap sets the mode until it issues,
  // unless a port's write buffer is full. A column command of the other direction never finds a turnaround gap
  // while the current direction streams on the other banks, so without this
  // turn an aged entry could wait for as long as the stream lasts.
  logic [DEPTH-1:0] aged;
  logic [DEPTH-1:0] oldest_aged;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      aged[i] = entry_valid[i] && !live_dep[i] && (wait_count[i] >= age_cap);
    end
    for (int i = 0; i < DEPTH; i++) begin
      oldest_aged[i] = aged[i] && !(|(age[i] & aged));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_read  <= 1'b0;
      aged_write <= 1'b0;
    end else begin
      aged_read  <= |(oldest_aged & ~entry_write);
      aged_write <= |(oldest_aged & entry_write);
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

  assign to_write = write_ready && (aged_write || wbuf_full_any ||
      (!aged_read && ((write_count >= wm_high) || !read_ready)));
  assign to_read = read_ready && (!write_ready ||
      (!wbuf_full_any && (aged_read || (!aged_write && (write_count <= wm_low)))));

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
