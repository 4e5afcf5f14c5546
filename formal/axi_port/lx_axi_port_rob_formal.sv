// =============================================================================
// lx_axi_port_rob_formal.sv : proof top for the port reorder buffer
// =============================================================================

module lx_axi_port_rob_formal
  import lx_pkg::*;
#(
    parameter int SLOTS  = 4,
    parameter int ID_W   = 1,
    parameter int DATA_W = 4,

    localparam int INDEX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Visits from the splitter
    input logic            alloc,
    input logic [ID_W-1:0] alloc_id,
    input logic [     5:0] alloc_start,
    input logic [     5:0] alloc_end,
    input logic [     3:0] alloc_size_mask,
    input logic [     5:0] alloc_wrap_mask,
    input logic            alloc_last,
    input logic            alloc_decerr,

    // Returned beats
    input logic               ret_valid,
    input logic [ PORT_W-1:0] ret_port,
    input logic [INDEX_W-1:0] ret_slot,
    input logic [ BEAT_W-1:0] ret_beat,
    input logic [ DATA_W-1:0] ret_data,
    input logic               ret_err,
    input logic               ret_last,

    input logic rready,

    // Tracked ID and the visit picked for tracking
    input logic [ID_W-1:0] track_id,
    input logic            pick
);

  localparam int PORT = 0;
  localparam int WORDS = BEATS_PER_SLOT;

  // ---------------------------------------------------------------------------
  // Reorder buffer
  // ---------------------------------------------------------------------------
  lx_rret_if rret ();

  logic               alloc_ready;
  logic [INDEX_W-1:0] alloc_slot;
  logic [   ID_W-1:0] rid;
  logic [ DATA_W-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
  logic               rvalid;
  logic               busy;

  assign rret.valid    = ret_valid;
  assign rret.port_idx = ret_port;
  assign rret.slot     = SLOT_W'(ret_slot);
  assign rret.beat     = ret_beat;
  assign rret.data     = AXI_DATA_W'(ret_data);
  assign rret.err      = ret_err;
  assign rret.last     = ret_last;

  lx_axi_port_rob #(
      .PORT  (PORT),
      .SLOTS (SLOTS),
      .ID_W  (ID_W),
      .DATA_W(DATA_W)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_ready    (alloc_ready),
      .alloc_slot     (alloc_slot),
      .alloc          (alloc),
      .alloc_id       (alloc_id),
      .alloc_start    (alloc_start),
      .alloc_end      (alloc_end),
      .alloc_size_mask(alloc_size_mask),
      .alloc_wrap_mask(alloc_wrap_mask),
      .alloc_last     (alloc_last),
      .alloc_decerr   (alloc_decerr),
      .rret           (rret),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .busy           (busy)
  );

  // ---------------------------------------------------------------------------
  // Beat stepping
  // ---------------------------------------------------------------------------
  function automatic logic [5:0] step(logic [5:0] addr, logic [3:0] size_mask,
                                      logic [5:0] wrap_mask);
    return (addr & ~wrap_mask) | (((addr | {2'b0, size_mask}) + 6'd1) & wrap_mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Tagged visits
  // ---------------------------------------------------------------------------
  // Visit A and a later visit B of the tracked ID are tagged when allocated.
  // Their returned words carry a mark and the word index, so that each beat
  // on the R channel names its visit and word.
  localparam logic [1:0] MARK_NONE = 2'b00;
  localparam logic [1:0] MARK_A = 2'b01;
  localparam logic [1:0] MARK_B = 2'b10;

  logic               first = 1'b1;
  logic [   ID_W-1:0] track_id_q;
  logic               tag_a;
  logic               tag_b;
  logic               a_q;
  logic               b_q;
  logic               a_open_q;
  logic               b_open_q;
  logic [INDEX_W-1:0] a_slot_q;
  logic [INDEX_W-1:0] b_slot_q;
  logic               a_started_q;
  logic               a_done_q;
  logic [        5:0] a_addr_q;
  logic [        5:0] a_end_q;
  logic [        3:0] a_size_mask_q;
  logic [        5:0] a_wrap_mask_q;
  logic               a_last_q;

  logic               ret_mine;
  logic [  WORDS-1:0] ret_word;
  logic [        1:0] ret_mark;
  logic               track_alloc;
  logic               track_fire;
  logic [        1:0] out_mark;
  logic               a_beat;
  logic               b_beat;
  logic               a_final;

  assign ret_mine = ret_valid && (ret_port == PORT[PORT_W-1:0]);
  assign ret_word = WORDS'(1) << ret_beat;
  assign ret_mark    = (a_open_q && (ret_slot == a_slot_q)) ? MARK_A :
      ((b_open_q && (ret_slot == b_slot_q)) ? MARK_B : MARK_NONE);
  assign track_alloc = alloc && (alloc_id == track_id);
  assign tag_a = track_alloc && pick && !alloc_decerr && !a_q;
  assign tag_b = track_alloc && pick && !alloc_decerr && a_q && !b_q;
  assign track_fire = rvalid && rready && (rid == track_id);
  assign out_mark = rdata[3:2];
  assign a_beat = track_fire && (out_mark == MARK_A);
  assign b_beat = track_fire && (out_mark == MARK_B);
  assign a_final = (a_addr_q | {2'b0, a_size_mask_q}) == a_end_q;

  always_ff @(posedge clk) begin
    first      <= 1'b0;
    track_id_q <= track_id;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_q         <= 1'b0;
      b_q         <= 1'b0;
      a_open_q    <= 1'b0;
      b_open_q    <= 1'b0;
      a_started_q <= 1'b0;
      a_done_q    <= 1'b0;
    end else begin
      if (ret_mine && ret_last && (ret_mark == MARK_A)) a_open_q <= 1'b0;
      if (ret_mine && ret_last && (ret_mark == MARK_B)) b_open_q <= 1'b0;
      if (tag_a) begin
        a_q           <= 1'b1;
        a_open_q      <= 1'b1;
        a_slot_q      <= alloc_slot;
        a_addr_q      <= alloc_start;
        a_end_q       <= alloc_end;
        a_size_mask_q <= alloc_size_mask;
        a_wrap_mask_q <= alloc_wrap_mask;
        a_last_q      <= alloc_last;
      end
      if (tag_b) begin
        b_q      <= 1'b1;
        b_open_q <= 1'b1;
        b_slot_q <= alloc_slot;
      end
      if (a_beat) begin
        a_started_q <= 1'b1;
        a_addr_q    <= step(a_addr_q, a_size_mask_q, a_wrap_mask_q);
        if (a_final) a_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]            live_q;
  logic [SLOTS-1:0][WORDS-1:0] written_q;
  logic [SLOTS-1:0][WORDS-1:0] needed_q;
  logic [WORDS-1:0]            alloc_needed;

  // Words a visit reads, or a superset of them
  always_comb begin
    if (alloc_wrap_mask[5]) begin
      if (alloc_end >= alloc_start) begin
        alloc_needed = (WORDS'('1) << alloc_start[5:4]) & (WORDS'('1) >> (2'd3 - alloc_end[5:4]));
      end else begin
        alloc_needed = '1;
      end
    end else if (alloc_wrap_mask[4]) begin
      alloc_needed = alloc_start[5] ? 4'b1100 : 4'b0011;
    end else begin
      alloc_needed = WORDS'(1) << alloc_start[5:4];
    end
  end

  // A slot is live from its allocation until its last beat returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (ret_mine && ret_last) live_q[ret_slot] <= 1'b0;
      if (alloc) begin
        live_q[alloc_slot]    <= !alloc_decerr;
        written_q[alloc_slot] <= '0;
        needed_q[alloc_slot]  <= alloc_needed;
      end
      if (ret_mine) written_q[ret_slot] <= written_q[ret_slot] | ret_word;
    end
  end

  // Visits are legal, a slot returns every word its visit reads before its
  // last beat, and the tagged visits return no error
  always_comb begin
    if (first) assume (!rst_n);
    if (!first) assume (track_id == track_id_q);
    assume (!alloc || alloc_ready);
    assume (alloc_size_mask inside {4'h0, 4'h1, 4'h3, 4'h7, 4'hf});
    assume (alloc_wrap_mask inside {6'h00, 6'h01, 6'h03, 6'h07, 6'h0f, 6'h1f, 6'h3f});
    assume ((alloc_wrap_mask & {2'b0, alloc_size_mask}) == {2'b0, alloc_size_mask});
    assume ((alloc_end & {2'b0, alloc_size_mask}) == {2'b0, alloc_size_mask});
    assume ((alloc_end & ~alloc_wrap_mask) == (alloc_start & ~alloc_wrap_mask));
    assume (!ret_mine || live_q[ret_slot]);
    assume (!(ret_mine && ret_last) ||
            (((written_q[ret_slot] | ret_word) & needed_q[ret_slot]) == needed_q[ret_slot]));
    assume (!ret_mine || (ret_data == {ret_mark, ret_beat}));
    assume (!ret_mine || (ret_mark == MARK_NONE) || !ret_err);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      // A slot is reused only once its data has all returned
      assert (!alloc || !live_q[alloc_slot]);

      // A leaves once, as one run of its own beats, in address order
      assert (!a_beat || !a_done_q);
      assert (!(track_fire && a_started_q && !a_done_q) || a_beat);
      if (a_beat) begin
        assert (rdata[1:0] == a_addr_q[5:4]);
        assert (rresp == 2'b00);
        assert (rlast == (a_final && a_last_q));
      end

      // Nothing of B leaves before the whole of A
      assert (!b_beat || a_done_q);
    end
  end

endmodule
