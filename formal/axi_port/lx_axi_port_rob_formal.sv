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
  localparam int NUM_IDS = 1 << ID_W;
  localparam int COUNT_W = $clog2(SLOTS + 1);
  localparam int OUT_W = DATA_W + ID_W + 2 + 1;
  localparam int FLIGHT = 3;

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
  // Visit shapes
  // ---------------------------------------------------------------------------
  function automatic logic [5:0] step(logic [5:0] addr, logic [3:0] size_mask,
                                      logic [5:0] wrap_mask);
    return (addr & ~wrap_mask) | (((addr | {2'b0, size_mask}) + 6'd1) & wrap_mask);
  endfunction

  function automatic logic [5:0] step_n(logic [5:0] addr, logic [3:0] size_mask,
                                        logic [5:0] wrap_mask, int unsigned count);
    logic [5:0] result;
    result = addr;
    for (int j = 0; j < FLIGHT; j++) begin
      if (j < count) result = step(result, size_mask, wrap_mask);
    end
    return result;
  endfunction

  function automatic logic legal(logic [5:0] start, logic [5:0] stop, logic [3:0] size_mask,
                                 logic [5:0] wrap_mask);
    return (size_mask inside {4'h0, 4'h1, 4'h3, 4'h7, 4'hf}) &&
        (wrap_mask inside {6'h00, 6'h01, 6'h03, 6'h07, 6'h0f, 6'h1f, 6'h3f}) &&
        ((wrap_mask & {2'b0, size_mask}) == {2'b0, size_mask}) &&
        ((stop & {2'b0, size_mask}) == {2'b0, size_mask}) &&
        ((stop & ~wrap_mask) == (start & ~wrap_mask));
  endfunction

  // Inside the wrap window, and between start and end for a forward burst
  function automatic logic on_path(logic [5:0] addr, logic [5:0] start, logic [5:0] stop,
                                   logic [5:0] wrap_mask);
    return ((addr & ~wrap_mask) == (start & ~wrap_mask)) &&
        (!wrap_mask[5] || (stop < start) || ((addr >= start) && (addr <= stop)));
  endfunction

  // Words a visit reads, or a superset of them
  function automatic logic [WORDS-1:0] needed(logic [5:0] start, logic [5:0] stop,
                                              logic [5:0] wrap_mask);
    if (wrap_mask[5]) begin
      if (stop >= start) return (WORDS'('1) << start[5:4]) & (WORDS'('1) >> (2'd3 - stop[5:4]));
      else return '1;
    end else if (wrap_mask[4]) begin
      return start[5] ? 4'b1100 : 4'b0011;
    end else begin
      return WORDS'(1) << start[5:4];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer state seen by the proof
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0]                        used;
  logic [  SLOTS-1:0]                        ready;
  logic [  SLOTS-1:0]                        err;
  logic [  SLOTS-1:0]                        decerr;
  logic [  SLOTS-1:0]                        head;
  logic [  SLOTS-1:0]                        has_next;
  logic [  SLOTS-1:0]                        last;
  logic [INDEX_W-1:0]                        next     [  SLOTS];
  logic [   ID_W-1:0]                        id       [  SLOTS];
  logic [        5:0]                        start    [  SLOTS];
  logic [        5:0]                        stop     [  SLOTS];
  logic [        3:0]                        size_mask[  SLOTS];
  logic [        5:0]                        wrap_mask[  SLOTS];
  logic [NUM_IDS-1:0]                        listed;
  logic [INDEX_W-1:0]                        tail     [NUM_IDS];
  logic [  SLOTS-1:0][WORDS-1:0][DATA_W-1:0] mem;
  logic                                      active;
  logic [INDEX_W-1:0]                        cur_slot;
  logic [        5:0]                        cur_addr;
  logic                                      pop;

  always_comb begin
    used     = u_rob.used_q;
    ready    = u_rob.ready_q;
    err      = u_rob.err_q;
    decerr   = u_rob.decerr_q;
    head     = u_rob.head_q;
    has_next = u_rob.has_next_q;
    last     = u_rob.last_q;
    listed   = u_rob.listed_q;
    for (int s = 0; s < SLOTS; s++) begin
      next[s]      = u_rob.next_q[s];
      id[s]        = u_rob.id_q[s];
      start[s]     = u_rob.start_q[s];
      stop[s]      = u_rob.end_q[s];
      size_mask[s] = u_rob.size_mask_q[s];
      wrap_mask[s] = u_rob.wrap_mask_q[s];
      for (int w = 0; w < WORDS; w++) mem[s][w] = u_rob.u_data_ram.g_flops.mem_q[s*WORDS+w];
    end
    for (int i = 0; i < NUM_IDS; i++) tail[i] = u_rob.tail_q[i];
  end

  assign active   = u_rob.active_q;
  assign cur_slot = u_rob.cur_slot_q;
  assign cur_addr = u_rob.cur_addr_q;
  assign pop      = u_rob.pop;

  // Visits per ID
  logic [COUNT_W-1:0] id_count[NUM_IDS];

  always_comb begin
    for (int i = 0; i < NUM_IDS; i++) begin
      id_count[i] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (used[s] && (id[s] == i[ID_W-1:0])) id_count[i] = id_count[i] + 1'b1;
      end
    end
  end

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
  logic               a_held_q;
  logic               b_held_q;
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

  // Held runs from allocation to the issue of the last beat, open to the
  // return of the last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_q         <= 1'b0;
      b_q         <= 1'b0;
      a_open_q    <= 1'b0;
      b_open_q    <= 1'b0;
      a_held_q    <= 1'b0;
      b_held_q    <= 1'b0;
      a_started_q <= 1'b0;
      a_done_q    <= 1'b0;
    end else begin
      if (ret_mine && ret_last && (ret_mark == MARK_A)) a_open_q <= 1'b0;
      if (ret_mine && ret_last && (ret_mark == MARK_B)) b_open_q <= 1'b0;
      if (pop && a_held_q && (cur_slot == a_slot_q)) a_held_q <= 1'b0;
      if (pop && b_held_q && (cur_slot == b_slot_q)) b_held_q <= 1'b0;
      if (tag_a) begin
        a_q           <= 1'b1;
        a_open_q      <= 1'b1;
        a_held_q      <= 1'b1;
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
        b_held_q <= 1'b1;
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
  // List positions
  // ---------------------------------------------------------------------------
  // Position of each held visit in the list of its ID, 0 at the head. Only
  // the proof keeps it, to rule out cycles and to order A before B.
  logic [INDEX_W-1:0] rank_q   [SLOTS];
  logic               pop_same;

  assign pop_same = pop && (id[cur_slot] == alloc_id);

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (pop && used[s] && (s[INDEX_W-1:0] != cur_slot) && (id[s] == id[cur_slot])) begin
        rank_q[s] <= rank_q[s] - 1'b1;
      end
    end
    if (alloc) rank_q[alloc_slot] <= INDEX_W'(id_count[alloc_id] - COUNT_W'(pop_same));
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic [SLOTS-1:0]            live_q;
  logic [SLOTS-1:0][WORDS-1:0] written_q;
  logic [SLOTS-1:0][WORDS-1:0] needed_q;

  // A slot is live from its allocation until its last beat returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (ret_mine && ret_last) live_q[ret_slot] <= 1'b0;
      if (alloc) begin
        live_q[alloc_slot]    <= !alloc_decerr;
        written_q[alloc_slot] <= '0;
        needed_q[alloc_slot]  <= needed(alloc_start, alloc_end, alloc_wrap_mask);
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
    assume (legal(alloc_start, alloc_end, alloc_size_mask, alloc_wrap_mask));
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

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // The engine may idle for two cycles with a visit it can start, the second
  // while its one-cycle-old choice is loaded
  logic [      1:0] stall_q;
  logic [SLOTS-1:0] startable;
  logic             stalled;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      startable[s] = head[s] && ready[s] && (!u_rob.in_burst_q || (id[s] == u_rob.cur_id_q));
    end
  end

  assign stalled = !active && (startable != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !stalled) stall_q <= '0;
    else if (stall_q != 2'd3) stall_q <= stall_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      assert (!(stalled && (stall_q == 2'd2)));
      cover (stalled && (stall_q == 2'd1));
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic [1:0] alloc_count_q[SLOTS];
  logic       all_reused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) alloc_count_q[s] <= '0;
    end else if (alloc && (alloc_count_q[alloc_slot] != 2'd2)) begin
      alloc_count_q[alloc_slot] <= alloc_count_q[alloc_slot] + 1'b1;
    end
  end

  always_comb begin
    all_reused = 1'b1;
    for (int s = 0; s < SLOTS; s++) all_reused &= alloc_count_q[s] == 2'd2;
  end

  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      cover (b_beat && rlast);
      cover (b_beat && all_reused);
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================
  // Beats in flight, oldest first: the output FIFO, then the RAM read
  logic [ OUT_W-1:0] fifo_entry   [     2];
  logic [ OUT_W-1:0] read_entry;
  logic [       1:0] fifo_count;
  logic [       1:0] flight_count;
  logic [FLIGHT-1:0] flight_valid;
  logic [ OUT_W-1:0] flight       [FLIGHT];
  logic [DATA_W-1:0] flight_data  [FLIGHT];
  logic [  ID_W-1:0] flight_id    [FLIGHT];
  logic [       1:0] flight_resp  [FLIGHT];
  logic [FLIGHT-1:0] flight_last;
  logic [       1:0] flight_word  [FLIGHT];
  logic [       5:0] flight_addr  [FLIGHT];
  logic [FLIGHT-1:0] flight_final;
  logic [FLIGHT-1:0] flight_a;
  logic [FLIGHT-1:0] flight_b;
  logic [       1:0] a_count;
  logic [       1:0] a_before     [FLIGHT];
  logic              a_active;
  logic              b_active;
  logic [       1:0] slot_mark    [ SLOTS];

  always_comb begin
    fifo_count = u_rob.u_out_fifo.count_q;
    fifo_entry[0] = u_rob.u_out_fifo.store_q[u_rob.u_out_fifo.rd_ptr_q];
    fifo_entry[1] = u_rob.u_out_fifo.store_q[~u_rob.u_out_fifo.rd_ptr_q];
    read_entry = {
      u_rob.read_zero_q ? DATA_W'(0) : u_rob.u_data_ram.g_flops.rd_data_q,
      u_rob.read_id_q,
      u_rob.read_resp_q,
      u_rob.read_last_q
    };
    flight_count = fifo_count + {1'b0, u_rob.read_q};
    for (int j = 0; j < FLIGHT; j++) begin
      flight_valid[j] = j < flight_count;
      flight[j] = (j < fifo_count) ? fifo_entry[j%2] : read_entry;
      {flight_data[j], flight_id[j], flight_resp[j], flight_last[j]} = flight[j];
      flight_word[j] = flight_data[j][1:0];
      flight_a[j] = flight_valid[j] && (flight_data[j][3:2] == MARK_A);
      flight_b[j] = flight_valid[j] && (flight_data[j][3:2] == MARK_B);
    end
    a_count = '0;
    for (int j = 0; j < FLIGHT; j++) begin
      a_before[j]     = a_count;
      a_count         = a_count + 2'(flight_a[j]);
      flight_addr[j]  = step_n(a_addr_q, a_size_mask_q, a_wrap_mask_q, a_before[j]);
      flight_final[j] = (flight_addr[j] | {2'b0, a_size_mask_q}) == a_end_q;
    end
    a_active = a_held_q && active && (cur_slot == a_slot_q);
    b_active = b_held_q && active && (cur_slot == b_slot_q);
    for (int s = 0; s < SLOTS; s++) begin
      slot_mark[s] = (a_held_q && (s[INDEX_W-1:0] == a_slot_q)) ? MARK_A :
          ((b_held_q && (s[INDEX_W-1:0] == b_slot_q)) ? MARK_B : MARK_NONE);
    end
  end

  always_comb begin
    if (!first) begin

      // Slots
      for (int s = 0; s < SLOTS; s++) begin
        assert (used[s] || (!head[s] && !has_next[s]));
        assert (live_q[s] == (used[s] && !ready[s]));
        if (used[s]) begin
          assert (legal(start[s], stop[s], size_mask[s], wrap_mask[s]));
          assert (needed_q[s] == needed(start[s], stop[s], wrap_mask[s]));
          assert (!decerr[s] || ready[s]);
          if (!decerr[s] && ready[s]) assert ((needed_q[s] & ~written_q[s]) == '0);
          for (int w = 0; w < WORDS; w++) begin
            if (!decerr[s] && written_q[s][w]) begin
              assert (mem[s][w] == {slot_mark[s], w[1:0]});
            end
          end
        end
      end

      // Lists
      for (int s = 0; s < SLOTS; s++) begin
        if (used[s]) begin
          assert (head[s] == (rank_q[s] == '0));
          assert (COUNT_W'(rank_q[s]) < id_count[id[s]]);
          assert (has_next[s] == (COUNT_W'(rank_q[s]) != id_count[id[s]] - 1'b1));
          for (int t = 0; t < SLOTS; t++) begin
            if ((t != s) && used[t] && (id[t] == id[s])) assert (rank_q[t] != rank_q[s]);
          end
        end
        if (has_next[s]) begin
          assert (used[next[s]]);
          assert (id[next[s]] == id[s]);
          assert (rank_q[next[s]] == rank_q[s] + 1'b1);
        end
      end
      for (int i = 0; i < NUM_IDS; i++) begin
        assert (listed[i] == (id_count[i] != '0));
        if (listed[i]) begin
          assert (used[tail[i]]);
          assert (id[tail[i]] == i[ID_W-1:0]);
          assert (!has_next[tail[i]]);
        end
      end

      // Return engine
      if (active) begin
        assert (used[cur_slot] && head[cur_slot] && ready[cur_slot]);
        assert (u_rob.cur_id_q == id[cur_slot]);
        assert (u_rob.cur_end_q == stop[cur_slot]);
        assert (u_rob.cur_size_mask_q == size_mask[cur_slot]);
        assert (u_rob.cur_wrap_mask_q == wrap_mask[cur_slot]);
        assert (u_rob.cur_last_q == last[cur_slot]);
        assert (u_rob.cur_zero_q == (decerr[cur_slot] || err[cur_slot]));
        assert (u_rob.cur_resp_q == (decerr[cur_slot] ? 2'b11 : (err[cur_slot] ? 2'b10 : 2'b00)));
        assert (on_path(cur_addr, start[cur_slot], stop[cur_slot], wrap_mask[cur_slot]));
      end
      if (u_rob.pick_valid_q) begin
        assert (used[u_rob.pick_slot_q] && head[u_rob.pick_slot_q] && ready[u_rob.pick_slot_q]);
      end
      assert ({1'b0, fifo_count} + {2'b0, u_rob.read_q} <= 3'd2);
      assert (u_rob.u_out_fifo.wr_ptr_q == (u_rob.u_out_fifo.rd_ptr_q ^ fifo_count[0]));

      // Tagged visits
      assert (!b_q || a_q);
      assert (!a_held_q || a_q);
      assert (!b_held_q || b_q);
      assert (!a_started_q || a_q);
      assert (!a_done_q || (a_q && !a_held_q));
      if (a_held_q) begin
        assert (used[a_slot_q] && !decerr[a_slot_q] && !err[a_slot_q]);
        assert (id[a_slot_q] == track_id_q);
        assert (a_end_q == stop[a_slot_q]);
        assert (a_size_mask_q == size_mask[a_slot_q]);
        assert (a_wrap_mask_q == wrap_mask[a_slot_q]);
        assert (a_last_q == last[a_slot_q]);
        assert (a_open_q == !ready[a_slot_q]);
      end else begin
        assert (!a_open_q);
      end
      if (b_held_q) begin
        assert (used[b_slot_q] && !decerr[b_slot_q]);
        assert (id[b_slot_q] == track_id_q);
        assert (b_open_q == !ready[b_slot_q]);
      end else begin
        assert (!b_open_q);
      end
      if (a_held_q && b_held_q) begin
        assert (a_slot_q != b_slot_q);
        assert (rank_q[a_slot_q] < rank_q[b_slot_q]);
      end

      // A in flight, as a run of its next beats
      assert (!(flight_a[0] && !flight_a[1] && flight_a[2]));
      for (int j = 0; j < FLIGHT; j++) begin
        if (flight_a[j]) begin
          assert (a_q && !a_done_q);
          assert (flight_word[j] == flight_addr[j][5:4]);
          assert (flight_id[j] == track_id_q);
          assert (flight_resp[j] == 2'b00);
          assert (flight_last[j] == (a_last_q && flight_final[j]));
          if (a_held_q || (a_before[j] + 1'b1 != a_count))
            assert (!flight_final[j]);
            else assert (flight_final[j]);
        end
        if (flight_b[j]) begin
          assert (a_q && !a_held_q);
          for (int l = j + 1; l < FLIGHT; l++) assert (!flight_a[l]);
        end
      end
      if (a_held_q && !a_active) begin
        assert (a_count == '0);
        assert (!a_started_q);
        assert (a_addr_q == start[a_slot_q]);
      end
      if (a_active) begin
        assert (cur_addr == step_n(a_addr_q, a_size_mask_q, a_wrap_mask_q, a_count));
        if (a_count != '0) assert (flight_a[flight_count-1]);
      end
      if (a_q && !a_held_q && !a_done_q) assert (a_count != '0);
      if (a_started_q && !a_done_q) begin
        assert (!flight_valid[0] || flight_a[0]);
        assert ((a_count != '0) || a_active);
      end
      if (b_active) assert (!a_held_q);
    end
  end

endmodule
