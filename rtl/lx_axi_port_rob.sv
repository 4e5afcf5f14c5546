// =============================================================================
// lx_axi_port_rob.sv : read reorder buffer and R channel
// =============================================================================

module lx_axi_port_rob
  import lx_pkg::*;
#(
    parameter int PORT   = 0,
    parameter int SLOTS  = NUM_SLOTS,
    parameter int ID_W   = AXI_ID_W,
    parameter int DATA_W = AXI_DATA_W,

    localparam int INDEX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // Slot allocation from the splitter
    output logic               alloc_ready,
    output logic [INDEX_W-1:0] alloc_slot,
    input  logic               alloc,
    input  logic [   ID_W-1:0] alloc_id,
    input  logic [        5:0] alloc_start,
    input  logic [        5:0] alloc_end,
    input  logic [        3:0] alloc_size_mask,
    input  logic [        5:0] alloc_wrap_mask,
    input  logic               alloc_last,
    input  logic               alloc_decerr,

    // Returned read beats
    lx_rret_if.port rret,

    // AXI read data
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready,

    output logic busy
);

  localparam int NUM_IDS = 1 << ID_W;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_W = DATA_W + ID_W + 2 + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  logic [  SLOTS-1:0] used_q;
  logic [  SLOTS-1:0] ready_q;
  logic [  SLOTS-1:0] err_q;
  logic [  SLOTS-1:0] decerr_q;
  logic [  SLOTS-1:0] head_q;
  logic [  SLOTS-1:0] has_next_q;
  logic [  SLOTS-1:0] last_q;
  logic [INDEX_W-1:0] next_q     [  SLOTS];
  logic [   ID_W-1:0] id_q       [  SLOTS];
  logic [        5:0] start_q    [  SLOTS];
  logic [        5:0] end_q      [  SLOTS];
  logic [        3:0] size_mask_q[  SLOTS];
  logic [        5:0] wrap_mask_q[  SLOTS];

  // Per-ID list of slots in AR order
  logic [NUM_IDS-1:0] listed_q;
  logic [INDEX_W-1:0] tail_q     [NUM_IDS];

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  always_comb begin
    alloc_ready = 1'b0;
    alloc_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!used_q[s]) begin
        alloc_ready = 1'b1;
        alloc_slot  = s[INDEX_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Returned beats
  // ---------------------------------------------------------------------------
  logic               ret_take;
  logic [INDEX_W-1:0] ret_slot;
  logic [ DATA_W-1:0] ret_data;

  assign ret_slot = rret.slot[INDEX_W-1:0];
  assign ret_data = rret.data[DATA_W-1:0];
  assign ret_take = rret.valid & (rret.port_idx == PORT[PORT_W-1:0]) & used_q[ret_slot] &
      ~ready_q[ret_slot] & ~decerr_q[ret_slot];

  // ---------------------------------------------------------------------------
  // Return engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [5:0]      start;
    logic [5:0]      stop;
    logic [3:0]      size_mask;
    logic [5:0]      wrap_mask;
    logic [ID_W-1:0] id;
    logic            last;
    logic            zero;
    logic [1:0]      resp;
  } visit_t;

  logic                 active_q;
  logic                 in_burst_q;
  logic   [INDEX_W-1:0] cur_slot_q;
  logic   [        5:0] cur_addr_q;
  logic   [        5:0] cur_end_q;
  logic   [        3:0] cur_size_mask_q;
  logic   [        5:0] cur_wrap_mask_q;
  logic   [   ID_W-1:0] cur_id_q;
  logic                 cur_last_q;
  logic                 cur_zero_q;
  logic   [        1:0] cur_resp_q;
  logic                 pick_valid_q;
  logic   [INDEX_W-1:0] pick_slot_q;

  logic                 out_pop;
  logic   [        1:0] out_count;
  logic                 read_q;
  logic                 space;
  logic                 issue;
  logic                 beat_last;
  logic   [        5:0] beat_top;
  logic                 pop;
  logic   [INDEX_W-1:0] succ;
  logic                 succ_ok;
  logic   [  SLOTS-1:0] id_match;
  logic   [  SLOTS-1:0] wait_hit;
  logic                 wait_any;
  logic   [INDEX_W-1:0] wait_slot;
  logic                 load;
  logic   [INDEX_W-1:0] load_slot;
  logic                 end_idle;
  logic                 end_wait;
  visit_t               visit           [SLOTS];
  visit_t               succ_visit;
  visit_t               pick_visit;
  visit_t               wait_visit;
  visit_t               load_visit;

  // One beat a cycle while the output FIFO, counting the read in flight, has room
  assign space     = ({1'b0, out_count} + {2'b0, read_q}) < OUT_DEPTH[2:0] | out_pop;
  assign issue     = active_q & space;
  assign beat_top  = cur_addr_q | {2'b0, cur_size_mask_q};
  assign beat_last = (beat_top == cur_end_q);
  assign pop       = issue & beat_last;

  assign succ      = next_q[cur_slot_q];
  assign succ_ok   = has_next_q[cur_slot_q] & ready_q[succ];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      visit[s].start     = start_q[s];
      visit[s].stop      = end_q[s];
      visit[s].size_mask = size_mask_q[s];
      visit[s].wrap_mask = wrap_mask_q[s];
      visit[s].id        = id_q[s];
      visit[s].last      = last_q[s];
      visit[s].zero      = decerr_q[s] | err_q[s];
      visit[s].resp      = decerr_q[s] ? RESP_DECERR : (err_q[s] ? RESP_SLVERR : RESP_OKAY);
    end
  end

  // At most one head per ID, so the waiting burst's slot is one-hot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) id_match[s] = (id_q[s] == cur_id_q);
    wait_hit   = head_q & ready_q & id_match;
    wait_any   = |wait_hit;
    wait_slot  = '0;
    wait_visit = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (wait_hit[s]) begin
        wait_slot  = wait_slot | s[INDEX_W-1:0];
        wait_visit = wait_visit | visit[s];
      end
    end
  end

  // The fields of every source are selected in parallel with the choice
  assign succ_visit = visit[succ];
  assign pick_visit = visit[pick_slot_q];

  // Next slot: the rest of the burst, another ID's burst, or this ID's next one
  always_comb begin
    load       = 1'b0;
    load_slot  = succ;
    load_visit = succ_visit;
    end_idle   = 1'b0;
    end_wait   = 1'b0;
    if (pop) begin
      if (!cur_last_q) begin
        load     = succ_ok;
        end_wait = ~succ_ok;
      end else if (pick_valid_q && (pick_slot_q != cur_slot_q)) begin
        load       = 1'b1;
        load_slot  = pick_slot_q;
        load_visit = pick_visit;
      end else begin
        load     = succ_ok;
        end_idle = ~succ_ok;
      end
    end else if (!active_q) begin
      if (in_burst_q) begin
        load       = wait_any;
        load_slot  = wait_slot;
        load_visit = wait_visit;
      end else begin
        load       = pick_valid_q;
        load_slot  = pick_slot_q;
        load_visit = pick_visit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      in_burst_q <= 1'b0;
      cur_slot_q <= '0;
    end else begin
      if (load) begin
        active_q   <= 1'b1;
        in_burst_q <= 1'b1;
        cur_slot_q <= load_slot;
      end else if (end_wait) begin
        active_q <= 1'b0;
      end else if (end_idle) begin
        active_q   <= 1'b0;
        in_burst_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_addr_q      <= load_visit.start;
      cur_end_q       <= load_visit.stop;
      cur_size_mask_q <= load_visit.size_mask;
      cur_wrap_mask_q <= load_visit.wrap_mask;
      cur_id_q        <= load_visit.id;
      cur_last_q      <= load_visit.last;
      cur_zero_q      <= load_visit.zero;
      cur_resp_q      <= load_visit.resp;
    end else if (issue) begin
      cur_addr_q <= (cur_addr_q & ~cur_wrap_mask_q) | ((beat_top + 1'b1) & cur_wrap_mask_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Burst choice for the next idle moment
  // ---------------------------------------------------------------------------
  // Round robin from the last slot loaded. The choice is one cycle old, so a
  // slot loaded in the meantime is caught by the check against cur_slot_q.
  logic [  SLOTS-1:0] cand;
  logic [  SLOTS-1:0] cand_above;
  logic [  SLOTS-1:0] above_mask;
  logic [INDEX_W-1:0] first_any;
  logic [INDEX_W-1:0] first_above;

  always_comb begin
    cand        = head_q & ready_q & ((active_q | in_burst_q) ? ~id_match : '1);
    above_mask  = ~((SLOTS'(2'b10) << cur_slot_q) - 1'b1);
    cand_above  = cand & above_mask;
    first_any   = '0;
    first_above = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (cand[s]) first_any = s[INDEX_W-1:0];
      if (cand_above[s]) first_above = s[INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else begin
      pick_valid_q <= |cand;
      pick_slot_q  <= (|cand_above) ? first_above : first_any;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot and list updates
  // ---------------------------------------------------------------------------
  logic alloc_first;

  assign alloc_first = ~listed_q[alloc_id] |
      (pop & (id_q[cur_slot_q] == alloc_id) & ~has_next_q[cur_slot_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q     <= '0;
      ready_q    <= '0;
      err_q      <= '0;
      head_q     <= '0;
      has_next_q <= '0;
      listed_q   <= '0;
    end else begin
      if (ret_take) begin
        if (rret.err) err_q[ret_slot] <= 1'b1;
        if (rret.last) ready_q[ret_slot] <= 1'b1;
      end

      if (pop) begin
        used_q[cur_slot_q]     <= 1'b0;
        head_q[cur_slot_q]     <= 1'b0;
        has_next_q[cur_slot_q] <= 1'b0;
        if (has_next_q[cur_slot_q]) head_q[succ] <= 1'b1;
        else listed_q[id_q[cur_slot_q]] <= 1'b0;
      end

      if (alloc) begin
        used_q[alloc_slot]  <= 1'b1;
        ready_q[alloc_slot] <= alloc_decerr;
        err_q[alloc_slot]   <= 1'b0;
        head_q[alloc_slot]  <= alloc_first;
        listed_q[alloc_id]  <= 1'b1;
        if (!alloc_first) begin
          has_next_q[tail_q[alloc_id]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      id_q[alloc_slot]        <= alloc_id;
      start_q[alloc_slot]     <= alloc_start;
      end_q[alloc_slot]       <= alloc_end;
      size_mask_q[alloc_slot] <= alloc_size_mask;
      wrap_mask_q[alloc_slot] <= alloc_wrap_mask;
      last_q[alloc_slot]      <= alloc_last;
      decerr_q[alloc_slot]    <= alloc_decerr;
      tail_q[alloc_id]        <= alloc_slot;
      if (!alloc_first) next_q[tail_q[alloc_id]] <= alloc_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Data RAM and output FIFO
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] ram_data;
  logic [  ID_W-1:0] read_id_q;
  logic [       1:0] read_resp_q;
  logic              read_last_q;
  logic              read_zero_q;
  logic              out_valid;
  logic [ OUT_W-1:0] out_head;

  lx_ram_1r1w #(
      .DEPTH(SLOTS * BEATS_PER_SLOT),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (ret_take),
      .wr_addr({ret_slot, rret.beat}),
      .wr_data(ret_data),
      .rd_en  (issue),
      .rd_addr({cur_slot_q, cur_addr_q[5:4]}),
      .rd_data(ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) read_q <= 1'b0;
    else read_q <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_id_q   <= cur_id_q;
      read_resp_q <= cur_resp_q;
      read_last_q <= beat_last & cur_last_q;
      read_zero_q <= cur_zero_q;
    end
  end

  lx_axi_port_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_q),
      .push_data({read_zero_q ? '0 : ram_data, read_id_q, read_resp_q, read_last_q}),
      .pop      (out_pop),
      .head     (out_head),
      .not_empty(out_valid),
      .count    (out_count)
  );

  assign rvalid                     = rst_n & out_valid;
  assign out_pop                    = rvalid & rready;
  assign {rdata, rid, rresp, rlast} = out_head;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign busy                       = |(used_q & ~ready_q);

endmodule
