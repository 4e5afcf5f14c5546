// =============================================================================
// lx_sched_cov.sv : scheduler cover points
// =============================================================================

module lx_sched_cov
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_REQ-1:0] req_valid,
    input logic               queue_full,

    input logic              write_mode,
    input logic              to_write,
    input logic              to_read,
    input logic              read_ready,
    input logic              write_ready,
    input logic              wbuf_full_any,
    input logic [QCNT_W-1:0] write_count,
    input logic [QCNT_W-1:0] wm_high,
    input logic [QCNT_W-1:0] wm_low,

    input logic     [DEPTH-1:0] entry_valid,
    input logic     [DEPTH-1:0] entry_write,
    input lx_rank_t [DEPTH-1:0] rank,
    input logic     [DEPTH-1:0] wins
);

  // ---------------------------------------------------------------------------
  // Mode turns
  // ---------------------------------------------------------------------------
  logic above_high;
  logic below_low;

  assign above_high = write_count >= wm_high;
  assign below_low  = write_count <= wm_low;

  c_to_write_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) !write_mode && to_write && read_ready && above_high);

  c_to_write_wbuf_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      !write_mode && to_write && read_ready && !above_high && wbuf_full_any);

  c_to_write_no_read :
  cover property (@(posedge clk) disable iff (!rst_n) !write_mode && to_write && !read_ready);

  c_to_read_watermark :
  cover property (@(posedge clk) disable iff (!rst_n) write_mode && to_read && write_ready && below_low);

  c_to_read_no_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_mode && to_read && !write_ready);

  // ---------------------------------------------------------------------------
  // Issue against the mode
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] against;
  logic [DEPTH-1:0] urgent;
  logic [DEPTH-1:0] over_cap;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      against[i]  = wins[i] && (entry_write[i] != write_mode);
      urgent[i]   = rank[i].urgent;
      over_cap[i] = entry_valid[i] && rank[i].over_cap;
    end
  end

  c_age_cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n) |over_cap);

  c_read_in_write_mode_age :
  cover property (@(posedge clk) disable iff (!rst_n) |(against & over_cap & ~urgent & ~entry_write));

  c_write_in_read_mode_age :
  cover property (@(posedge clk) disable iff (!rst_n) |(against & over_cap & ~urgent & entry_write));

  c_read_in_write_mode_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) |(against & urgent & ~entry_write));

  c_write_in_read_mode_urgent :
  cover property (@(posedge clk) disable iff (!rst_n) |(against & urgent & entry_write));

  // ---------------------------------------------------------------------------
  // Queue full with a port waiting
  // ---------------------------------------------------------------------------
  c_queue_full_port0 :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && (req_valid[0] || req_valid[1]));

  c_queue_full_port1 :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && (req_valid[2] || req_valid[3]));

  c_queue_full_port2 :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full && (req_valid[4] || req_valid[5]));

endmodule

bind lx_sched lx_sched_cov #(
    .DEPTH(DEPTH)
) u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .queue_full   (u_admit.queue_full),
    .write_mode   (write_mode),
    .to_write     (u_mode.to_write),
    .to_read      (u_mode.to_read),
    .read_ready   (u_mode.read_ready),
    .write_ready  (u_mode.write_ready),
    .wbuf_full_any(u_mode.wbuf_full_any),
    .write_count  (u_mode.write_count),
    .wm_high      (wm_high),
    .wm_low       (wm_low),
    .entry_valid  (entry_valid),
    .entry_write  (entry_write),
    .rank         (rank),
    .wins         (u_rank.wins)
);
