// =============================================================================
// lx_sched_admit.sv : admission arbiter and entry allocation
// =============================================================================

module lx_sched_admit
  import lx_pkg::*;
#(
    parameter int DEPTH = QDEPTH
) (
    input logic clk,
    input logic rst_n,

    // Requesters, read and write of each port in turn
    input  logic      [NUM_REQ-1:0] req_valid,
    input  lx_chunk_t [NUM_REQ-1:0] req_chunk,
    output logic      [NUM_REQ-1:0] req_ready,

    input logic [NUM_PORTS-1:0] urgent,
    input logic [    DEPTH-1:0] entry_valid,

    // Chunk written into the queue in the next cycle
    output logic                  stage_valid,
    output lx_chunk_t             stage_chunk,
    output logic      [DEPTH-1:0] stage_onehot
);

  // ---------------------------------------------------------------------------
  // Free entry
  // ---------------------------------------------------------------------------
  logic [DEPTH-1:0] free;
  logic [DEPTH-1:0] free_below;
  logic [DEPTH-1:0] first_free;
  logic             queue_full;

  // Lowest free entry through a prefix OR, so the search is log deep
  always_comb begin
    free       = ~entry_valid & ~stage_onehot;

    free_below = free << 1;
    for (int shift = 1; shift < DEPTH; shift = shift * 2) begin
      free_below = free_below | (free_below << shift);
    end
    first_free = free & ~free_below;
  end

  assign queue_full = ~|free;

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------
  logic [NUM_REQ-1:0] urgent_req;
  logic [NUM_REQ-1:0] grant_urgent;
  logic [NUM_REQ-1:0] grant_any;
  logic [NUM_REQ-1:0] grant;
  logic [NUM_REQ-1:0] rr_mask_q;
  logic [NUM_REQ-1:0] above_grant;

  // First request at or above the pointer, wrapping, from a doubled vector.
  // Urgent and plain requests are searched side by side to keep the ready
  // path short.
  function automatic logic [NUM_REQ-1:0] round_robin(logic [NUM_REQ-1:0] request,
                                                     logic [NUM_REQ-1:0] mask);
    logic [2*NUM_REQ-1:0] twice;
    logic [2*NUM_REQ-1:0] below;
    logic [2*NUM_REQ-1:0] first;
    twice = {request, request & mask};
    below = twice << 1;
    for (int shift = 1; shift < 2 * NUM_REQ; shift = shift * 2) below = below | (below << shift);
    first = twice & ~below;
    return first[NUM_REQ-1:0] | first[2*NUM_REQ-1:NUM_REQ];
  endfunction

  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) urgent_req[r] = req_valid[r] && urgent[r/2];
    grant_urgent = round_robin(urgent_req, rr_mask_q);
    grant_any    = round_robin(req_valid, rr_mask_q);
    grant        = (|urgent_req) ? grant_urgent : grant_any;

    above_grant  = grant << 1;
    for (int shift = 1; shift < NUM_REQ; shift = shift * 2) begin
      above_grant = above_grant | (above_grant << shift);
    end
  end

  assign req_ready = (rst_n && !queue_full) ? grant : '0;

  // Round robin restarts above the last grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_mask_q <= '1;
    end else if (|req_ready) begin
      rr_mask_q <= above_grant;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  localparam int CHUNK_W = $bits(lx_chunk_t);

  lx_chunk_t                            granted;
  logic      [CHUNK_W-1:0][NUM_REQ-1:0] chunk_bits;
  logic      [NUM_REQ-1:0]              write_req;
  logic      [ PORT_W-1:0][NUM_REQ-1:0] port_bits;

  // The requester decides direction and port
  always_comb begin
    for (int r = 0; r < NUM_REQ; r++) begin
      for (int k = 0; k < CHUNK_W; k++) chunk_bits[k][r] = req_chunk[r][k];
      write_req[r] = r[0];
      for (int k = 0; k < PORT_W; k++) port_bits[k][r] = r[k+1];
    end

    for (int k = 0; k < CHUNK_W; k++) granted[k] = |(grant & chunk_bits[k]);
    granted.write = |(grant & write_req);
    for (int k = 0; k < PORT_W; k++) granted.port[k] = |(grant & port_bits[k]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      stage_onehot <= '0;
    end else begin
      stage_valid  <= |req_ready;
      stage_onehot <= (|req_ready) ? first_free : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|req_ready) stage_chunk <= granted;
  end

endmodule
