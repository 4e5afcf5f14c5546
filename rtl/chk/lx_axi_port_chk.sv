// =============================================================================
// lx_axi_port_chk.sv : assertions for the AXI port
// =============================================================================

module lx_axi_port_chk
  import lx_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int ROW_W = ROW_MAX_W,

    localparam int ROB_IDS = 1 << AXI_ID_W
) (
    input logic clk,
    input logic rst_in_n,
    input logic unit_rst_n,

    // AXI
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,

    // Admission
    input logic traffic_en,
    input logic adm_stop,

    // Chunks
    input logic      rd_valid,
    input lx_chunk_t rd_chunk,
    input logic      rd_ready,
    input logic      wr_valid,
    input lx_chunk_t wr_chunk,
    input logic      wr_ready,
    input logic      wbuf_full,

    // Write-buffer read
    input logic              wb_rd_en,
    input logic [SLOT_W-1:0] wb_rd_slot,
    input logic [BEAT_W-1:0] wb_rd_beat,
    input logic              wb_rd_release,

    // Read return
    input logic                  ret_valid,
    input logic [    PORT_W-1:0] ret_port,
    input logic [    SLOT_W-1:0] ret_slot,
    input logic [    BEAT_W-1:0] ret_beat,
    input logic [AXI_DATA_W-1:0] ret_data,
    input logic                  ret_err,
    input logic                  ret_last,

    // Slot state
    input logic                  wb_alloc,
    input logic [    SLOT_W-1:0] wb_alloc_slot,
    input logic [ NUM_SLOTS-1:0] wb_free_mask,
    input logic [ NUM_SLOTS-1:0] wb_busy,
    input logic                  wb_ram_wr,
    input logic [BUF_ADDR_W-1:0] wb_ram_wr_index,
    input logic                  rob_alloc,
    input logic [    SLOT_W-1:0] rob_alloc_slot,
    input logic [  AXI_ID_W-1:0] rob_alloc_id,
    input logic [           5:0] rob_alloc_start,
    input logic [           5:0] rob_alloc_end,
    input logic [           3:0] rob_alloc_size_mask,
    input logic [           5:0] rob_alloc_wrap_mask,
    input logic                  rob_alloc_last,
    input logic                  rob_alloc_decerr,
    input logic                  rob_pop,
    input logic [    SLOT_W-1:0] rob_pop_slot,
    input logic [ NUM_SLOTS-1:0] rob_used,
    input logic [ NUM_SLOTS-1:0] rob_ready,
    input logic                  rob_ram_rd,
    input logic [BUF_ADDR_W-1:0] rob_ram_rd_index,
    input logic                  rob_ram_wr,
    input logic [BUF_ADDR_W-1:0] rob_ram_wr_index,
    input logic [ NUM_SLOTS-1:0] rob_head,
    input logic [ NUM_SLOTS-1:0] rob_has_next,
    input logic [    SLOT_W-1:0] rob_next           [NUM_SLOTS],
    input logic [  AXI_ID_W-1:0] rob_id             [NUM_SLOTS],
    input logic [   ROB_IDS-1:0] rob_listed,
    input logic [    SLOT_W-1:0] rob_tail           [  ROB_IDS],
    input logic                  rob_active,
    input logic                  rob_in_burst,
    input logic [  AXI_ID_W-1:0] rob_cur_id,
    input logic                  rob_pick_valid,
    input logic [    SLOT_W-1:0] rob_pick_slot,
    input logic                  rob_read,
    input logic [           1:0] rob_out_count,

    // Status
    input logic busy_o,
    input logic req_o
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int CAP_W = ROW_W + 14;
  localparam int TRACK = 64;
  localparam int TRACK_W = $clog2(TRACK);
  localparam int CNT_W = 16;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic rd_fire;
  logic wr_fire;

  assign aw_fire = awvalid & awready;
  assign w_fire  = wvalid & wready;
  assign b_fire  = bvalid & bready;
  assign ar_fire = arvalid & arready;
  assign r_fire  = rvalid & rready;
  assign rd_fire = rd_valid & rd_ready;
  assign wr_fire = wr_valid & wr_ready;

  // ---------------------------------------------------------------------------
  // Reset and admission
  // ---------------------------------------------------------------------------
  logic out_of_reset_q;
  logic reset_seen_q;

  // Checker-only state starts known so that the first edge is not checked
  initial begin
    out_of_reset_q = 1'b1;
    reset_seen_q   = 1'b0;
  end

  always @(posedge clk) begin
    out_of_reset_q <= unit_rst_n;
    if (!unit_rst_n) reset_seen_q <= 1'b1;
  end

  a_axi_quiet_in_reset :
  assert property (@(posedge clk) !(unit_rst_n && out_of_reset_q) |->
      !awready && !wready && !arready && !bvalid && !rvalid);

  // Internal flops hold their reset value from the second edge in reset
  a_chunk_quiet_in_reset :
  assert property (@(posedge clk) reset_seen_q && !out_of_reset_q |-> !rd_valid && !wr_valid);

  a_aw_admission :
  assert property (@(posedge clk) awready |-> traffic_en && !adm_stop);

  a_ar_admission :
  assert property (@(posedge clk) arready |-> traffic_en && !adm_stop);

  a_req :
  assert property (@(posedge clk) disable iff (!rst_n) (awvalid || arvalid || busy_o) |-> req_o);

  // ---------------------------------------------------------------------------
  // AXI handshakes
  // ---------------------------------------------------------------------------
  // A master drops valid with the reset it sees, which reaches rst_in_n up to
  // one edge later. A drop is therefore excused when rst_in_n is low at the
  // same edge or the next.
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && !awready ##1 (rst_in_n && !(awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))) |=> !rst_in_n);

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid && !wready ##1 (rst_in_n && !(wvalid && $stable(
      {wdata, wstrb, wlast}
  ))) |=> !rst_in_n);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && !arready ##1 (rst_in_n && !(arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))) |=> !rst_in_n);

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> (bresp == 2'b00 || bresp == 2'b11));

  a_rresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> (rresp != 2'b01));

  // ---------------------------------------------------------------------------
  // Chunk requesters
  // ---------------------------------------------------------------------------
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=>
      rd_valid && $stable(
      rd_chunk
  ));

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=>
      wr_valid && $stable(
      wr_chunk
  ));

  a_rd_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |->
      !rd_chunk.write && !rd_chunk.masked && (rd_chunk.port == PORT[PORT_W-1:0]) &&
      !(rd_chunk.bl32 && rd_chunk.ccol[0]) && ((rd_chunk.row >> ROW_W) == '0));

  a_wr_fields :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |->
      wr_chunk.write && (wr_chunk.port == PORT[PORT_W-1:0]) &&
      !(wr_chunk.bl32 && (wr_chunk.ccol[0] || wr_chunk.masked)) && ((wr_chunk.row >> ROW_W) == '0));

  a_wbuf_full :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_full == (&wb_busy));

  // ---------------------------------------------------------------------------
  // Write-buffer slots
  // ---------------------------------------------------------------------------
  // Commands accepted from each slot and not yet released
  logic [          1:0] wb_cmds_q   [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] wb_free_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) wb_cmds_q[s] <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        wb_cmds_q[s] <= wb_cmds_q[s] + 2'(wr_fire && (wr_chunk.slot == s[SLOT_W-1:0])) -
            2'(wb_rd_en && wb_rd_release && (wb_rd_slot == s[SLOT_W-1:0]));
      end
    end
  end

  // A slot may be freed only once every accepted command has released it
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      wb_free_bad[s] = wb_free_mask[s] && (((wb_cmds_q[s] - 2'(wb_rd_en && wb_rd_release &&
          (wb_rd_slot == s[SLOT_W-1:0]))) != '0) || (wr_valid && (wr_chunk.slot == s[SLOT_W-1:0])));
    end
  end

  a_wb_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc |->
      !wb_busy[wb_alloc_slot] && (wb_cmds_q[wb_alloc_slot] == '0));

  a_wb_free_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_free_mask & ~wb_busy) == '0);

  a_wb_free_unreleased :
  assert property (@(posedge clk) disable iff (!rst_n) wb_free_bad == '0);

  a_wb_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rd_en && wb_rd_release |->
      wb_cmds_q[wb_rd_slot] != '0);

  a_wb_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wb_rd_en |-> wb_busy[wb_rd_slot]);

  a_wr_chunk_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wb_busy[wr_chunk.slot]);

  a_wb_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(wb_ram_wr && wb_rd_en &&
      (wb_ram_wr_index == {wb_rd_slot, wb_rd_beat})));

  // ---------------------------------------------------------------------------
  // Reorder-buffer slots
  // ---------------------------------------------------------------------------
  // Read chunks accepted and not yet answered, per slot
  logic [NUM_SLOTS-1:0] rob_out_q;
  logic                 ret_mine;

  assign ret_mine = ret_valid && (ret_port == PORT[PORT_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_out_q <= '0;
    end else begin
      if (ret_mine && ret_last) rob_out_q[ret_slot] <= 1'b0;
      if (rd_fire) rob_out_q[rd_chunk.slot] <= 1'b1;
    end
  end

  a_rob_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |->
      !rob_used[rob_alloc_slot] && !rob_out_q[rob_alloc_slot]);

  a_rob_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pop |->
      rob_used[rob_pop_slot] && rob_ready[rob_pop_slot] && !rob_out_q[rob_pop_slot]);

  a_rd_chunk_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |->
      rob_used[rd_chunk.slot] && !rob_ready[rd_chunk.slot] && !rob_out_q[rd_chunk.slot]);

  a_ret_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) ret_mine |-> rob_out_q[ret_slot]);

  a_rob_ram_collision :
  assert property (@(posedge clk) disable iff (!rst_n) !(rob_ram_wr && rob_ram_rd &&
      (rob_ram_wr_index == rob_ram_rd_index)));

  a_busy_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (|rob_out_q) || rd_valid || wr_valid |->
      busy_o);

  // ---------------------------------------------------------------------------
  // Reorder-buffer lists and return engine, as in the port proof
  // ---------------------------------------------------------------------------
  // The held slots of an ID form one list from its head to its tail. The
  // checker keeps each held slot's place in its list to rule out a cycle.
  logic [   SLOT_W-1:0] rob_rank_q   [NUM_SLOTS];
  logic [     SLOT_W:0] rob_id_count [  ROB_IDS];
  logic [NUM_SLOTS-1:0] rob_head_bad;
  logic [NUM_SLOTS-1:0] rob_rank_bad;
  logic [NUM_SLOTS-1:0] rob_link_bad;
  logic [  ROB_IDS-1:0] rob_tail_bad;

  always_comb begin
    for (int i = 0; i < ROB_IDS; i++) begin
      rob_id_count[i] = '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (rob_used[s] && (rob_id[s] == i[AXI_ID_W-1:0])) rob_id_count[i] += 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (rob_pop && rob_used[s] && (s[SLOT_W-1:0] != rob_pop_slot) &&
          (rob_id[s] == rob_id[rob_pop_slot])) begin
        rob_rank_q[s] <= rob_rank_q[s] - 1'b1;
      end
    end
    if (rob_alloc) begin
      rob_rank_q[rob_alloc_slot] <= SLOT_W'(rob_id_count[rob_alloc_id] -
          (SLOT_W + 1)'(rob_pop && (rob_id[rob_pop_slot] == rob_alloc_id)));
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rob_head_bad[s] = rob_used[s] && (rob_head[s] != (rob_rank_q[s] == '0));
      rob_rank_bad[s] = rob_used[s] &&
          (((SLOT_W + 1)'(rob_rank_q[s]) >= rob_id_count[rob_id[s]]) ||
           (rob_has_next[s] != ((SLOT_W + 1)'(rob_rank_q[s]) != rob_id_count[rob_id[s]] - 1'b1)));
      for (int t = 0; t < NUM_SLOTS; t++) begin
        if ((t != s) && rob_used[s] && rob_used[t] && (rob_id[t] == rob_id[s]) &&
            (rob_rank_q[t] == rob_rank_q[s])) begin
          rob_rank_bad[s] = 1'b1;
        end
      end
      rob_link_bad[s] = rob_has_next[s] && (!rob_used[rob_next[s]] ||
          (rob_id[rob_next[s]] != rob_id[s]) || (rob_rank_q[rob_next[s]] != rob_rank_q[s] + 1'b1));
    end
    for (int i = 0; i < ROB_IDS; i++) begin
      rob_tail_bad[i] = (rob_listed[i] != (rob_id_count[i] != '0)) || (rob_listed[i] &&
          (!rob_used[rob_tail[i]] || (rob_id[rob_tail[i]] != i[AXI_ID_W-1:0]) ||
           rob_has_next[rob_tail[i]]));
    end
  end

  a_rob_list_held :
  assert property (@(posedge clk) disable iff (!rst_n) ((rob_head | rob_has_next) & ~rob_used) == '0);

  a_rob_list_head :
  assert property (@(posedge clk) disable iff (!rst_n) rob_head_bad == '0);

  a_rob_list_rank :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rank_bad == '0);

  a_rob_list_link :
  assert property (@(posedge clk) disable iff (!rst_n) rob_link_bad == '0);

  a_rob_list_tail :
  assert property (@(posedge clk) disable iff (!rst_n) rob_tail_bad == '0);

  a_rob_active_head :
  assert property (@(posedge clk) disable iff (!rst_n) rob_active |->
      rob_used[rob_pop_slot] && rob_head[rob_pop_slot] && rob_ready[rob_pop_slot] &&
      (rob_cur_id == rob_id[rob_pop_slot]));

  a_rob_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pick_valid |->
      rob_used[rob_pick_slot] && rob_head[rob_pick_slot] && rob_ready[rob_pick_slot]);

  a_rob_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, rob_out_count} + {2'b0, rob_read} <= 3'd2);

  // The engine idles at most two cycles with a visit it may start, the second
  // while its one-cycle-old choice is loaded
  logic [NUM_SLOTS-1:0] rob_startable;
  logic                 rob_stalled;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      rob_startable[s] = rob_head[s] && rob_ready[s] && (!rob_in_burst || (rob_id[s] == rob_cur_id));
    end
  end

  assign rob_stalled = !rob_active && (rob_startable != '0);

  a_rob_progress :
  assert property (@(posedge clk) disable iff (!rst_n) rob_stalled ##1 rob_stalled |=> !rob_stalled);

  // ---------------------------------------------------------------------------
  // W and B order
  // ---------------------------------------------------------------------------
  logic [ AXI_ID_W-1:0] aw_ids_q      [TRACK];
  logic [  TRACK_W-1:0] aw_wr_q;
  logic [  TRACK_W-1:0] b_rd_q;
  logic [    CNT_W-1:0] aw_count_q;
  logic [    CNT_W-1:0] wlast_count_q;
  logic [    CNT_W-1:0] b_count_q;
  logic [AXI_LEN_W-1:0] w_beat_q;
  logic [AXI_LEN_W-1:0] w_len;
  logic [  TRACK_W-1:0] w_ptr_q;
  logic [AXI_LEN_W-1:0] aw_lens_q     [TRACK];
  logic [    TRACK-1:0] aw_decerr_q;

  assign w_len = aw_lens_q[w_ptr_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wr_q       <= '0;
      b_rd_q        <= '0;
      w_ptr_q       <= '0;
      aw_count_q    <= '0;
      wlast_count_q <= '0;
      b_count_q     <= '0;
      w_beat_q      <= '0;
    end else begin
      if (aw_fire) begin
        aw_ids_q[aw_wr_q]    <= awid;
        aw_lens_q[aw_wr_q]   <= awlen;
        aw_decerr_q[aw_wr_q] <= |awaddr[AXI_ADDR_W-1:CAP_W];
        aw_wr_q              <= aw_wr_q + 1'b1;
        aw_count_q           <= aw_count_q + 1'b1;
      end
      if (w_fire) begin
        if (w_beat_q == w_len) begin
          w_beat_q      <= '0;
          w_ptr_q       <= w_ptr_q + 1'b1;
          wlast_count_q <= wlast_count_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      if (b_fire) begin
        b_rd_q    <= b_rd_q + 1'b1;
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  a_wready_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) wready |-> aw_count_q != wlast_count_q);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> wlast == (w_beat_q == w_len));

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |->
      (b_count_q != wlast_count_q) && (bid == aw_ids_q[b_rd_q]) &&
      (bresp == (aw_decerr_q[b_rd_q] ? 2'b11 : 2'b00)));

  a_busy_writes :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count_q != wlast_count_q |-> busy_o);

  // ---------------------------------------------------------------------------
  // R order
  // ---------------------------------------------------------------------------
  // Outstanding ARs in arrival order. A burst answers the oldest of its ID.
  logic [ AXI_ID_W-1:0] ar_ids_q    [TRACK];
  logic [AXI_LEN_W-1:0] ar_lens_q   [TRACK];
  logic [    TRACK-1:0] ar_decerr_q;
  logic [    TRACK-1:0] ar_live_q;
  logic [  TRACK_W-1:0] ar_wr_q;
  logic                 r_busy_q;
  logic [ AXI_ID_W-1:0] r_id_q;
  logic [  TRACK_W-1:0] r_entry_q;
  logic [AXI_LEN_W-1:0] r_beat_q;
  logic                 r_found;
  logic [  TRACK_W-1:0] r_entry;
  logic [AXI_LEN_W-1:0] r_beat;
  logic [  TRACK_W-1:0] r_probe;

  always_comb begin
    r_found = r_busy_q;
    r_entry = r_entry_q;
    r_beat  = r_busy_q ? r_beat_q : '0;
    r_probe = '0;
    for (int k = TRACK - 1; k >= 0; k--) begin
      r_probe = ar_wr_q + k[TRACK_W-1:0];
      if (!r_busy_q && ar_live_q[r_probe] && (ar_ids_q[r_probe] == rid)) begin
        r_found = 1'b1;
        r_entry = r_probe;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_live_q <= '0;
      ar_wr_q   <= '0;
      r_busy_q  <= 1'b0;
      r_beat_q  <= '0;
    end else begin
      if (r_fire) begin
        r_busy_q  <= !rlast;
        r_id_q    <= rid;
        r_entry_q <= r_entry;
        r_beat_q  <= r_beat + 1'b1;
        if (rlast) ar_live_q[r_entry] <= 1'b0;
      end
      if (ar_fire) begin
        ar_ids_q[ar_wr_q]    <= arid;
        ar_lens_q[ar_wr_q]   <= arlen;
        ar_decerr_q[ar_wr_q] <= |araddr[AXI_ADDR_W-1:CAP_W];
        ar_live_q[ar_wr_q]   <= 1'b1;
        ar_wr_q              <= ar_wr_q + 1'b1;
      end
    end
  end

  a_ar_track :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_live_q[ar_wr_q]);

  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_busy_q |-> rid == r_id_q);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> r_found);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_found |->
      rlast == (r_beat == ar_lens_q[r_entry]));

  a_r_decerr :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && r_found |->
      ar_decerr_q[r_entry] == (rresp == 2'b11));

  // ---------------------------------------------------------------------------
  // Reorder-buffer visits, as in the port proof
  // ---------------------------------------------------------------------------
  // Every visit is kept from its slot allocation until its last beat leaves.
  // A beat must come from the oldest visit of its ID still owing beats, at
  // that visit's next address, with the words returned for its slot. Entries
  // are taken from a free list, because a visit of one ID can stay while many
  // of other IDs come and go.
  logic [ NUM_SLOTS-1:0]                     ret_live_q;
  logic [   TRACK_W-1:0]                     slot_visit_q    [NUM_SLOTS];
  logic [          31:0]                     visit_count_q;
  logic [          31:0]                     visit_seq_q     [    TRACK];
  logic [     TRACK-1:0]                     visit_live_q;
  logic [  AXI_ID_W-1:0]                     visit_id_q      [    TRACK];
  logic [           5:0]                     visit_addr_q    [    TRACK];
  logic [           5:0]                     visit_end_q     [    TRACK];
  logic [           3:0]                     visit_size_q    [    TRACK];
  logic [           5:0]                     visit_wrap_q    [    TRACK];
  logic [     TRACK-1:0]                     visit_last_q;
  logic [     TRACK-1:0]                     visit_decerr_q;
  logic [     TRACK-1:0]                     visit_err_q;
  logic [     TRACK-1:0][BEATS_PER_SLOT-1:0] visit_written_q;
  logic [AXI_DATA_W-1:0]                     visit_data_q    [    TRACK] [BEATS_PER_SLOT];

  logic                                      visit_free;
  logic [   TRACK_W-1:0]                     visit_new;
  logic                                      ret_take;
  logic [   TRACK_W-1:0]                     ret_visit;
  logic                                      v_found;
  logic [   TRACK_W-1:0]                     v_entry;
  logic [           5:0]                     v_addr;
  logic [           1:0]                     v_word;
  logic                                      v_final;
  logic                                      v_zero;
  logic [AXI_DATA_W-1:0]                     v_data;
  logic [           1:0]                     v_resp;

  assign ret_take  = ret_mine && ret_live_q[ret_slot];
  assign ret_visit = slot_visit_q[ret_slot];

  always_comb begin
    visit_free = 1'b0;
    visit_new  = '0;
    v_found    = 1'b0;
    v_entry    = '0;
    for (int k = TRACK - 1; k >= 0; k--) begin
      if (!visit_live_q[k]) begin
        visit_free = 1'b1;
        visit_new  = k[TRACK_W-1:0];
      end
    end
    for (int k = 0; k < TRACK; k++) begin
      if (visit_live_q[k] && (visit_id_q[k] == rid) &&
          (!v_found || (visit_seq_q[k] < visit_seq_q[v_entry]))) begin
        v_found = 1'b1;
        v_entry = k[TRACK_W-1:0];
      end
    end
    v_addr  = visit_addr_q[v_entry];
    v_word  = v_addr[5:4];
    v_final = (v_addr | {2'b0, visit_size_q[v_entry]}) == visit_end_q[v_entry];
    v_zero  = visit_decerr_q[v_entry] || visit_err_q[v_entry];
    v_data  = v_zero ? '0 : visit_data_q[v_entry][v_word];
    v_resp  = visit_decerr_q[v_entry] ? 2'b11 : (visit_err_q[v_entry] ? 2'b10 : 2'b00);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_live_q    <= '0;
      visit_count_q <= '0;
      visit_live_q  <= '0;
    end else begin
      if (ret_take && ret_last) ret_live_q[ret_slot] <= 1'b0;
      if (ret_take) begin
        visit_data_q[ret_visit][ret_beat]    <= ret_data;
        visit_written_q[ret_visit][ret_beat] <= 1'b1;
        if (ret_err) visit_err_q[ret_visit] <= 1'b1;
      end
      if (r_fire && v_found) begin
        visit_addr_q[v_entry] <= (v_addr & ~visit_wrap_q[v_entry]) |
            (((v_addr | {2'b0, visit_size_q[v_entry]}) + 6'd1) & visit_wrap_q[v_entry]);
        if (v_final) visit_live_q[v_entry] <= 1'b0;
      end
      if (rob_alloc) begin
        ret_live_q[rob_alloc_slot]   <= !rob_alloc_decerr;
        slot_visit_q[rob_alloc_slot] <= visit_new;
        visit_seq_q[visit_new]       <= visit_count_q;
        visit_live_q[visit_new]      <= 1'b1;
        visit_id_q[visit_new]        <= rob_alloc_id;
        visit_addr_q[visit_new]      <= rob_alloc_start;
        visit_end_q[visit_new]       <= rob_alloc_end;
        visit_size_q[visit_new]      <= rob_alloc_size_mask;
        visit_wrap_q[visit_new]      <= rob_alloc_wrap_mask;
        visit_last_q[visit_new]      <= rob_alloc_last;
        visit_decerr_q[visit_new]    <= rob_alloc_decerr;
        visit_err_q[visit_new]       <= 1'b0;
        visit_written_q[visit_new]   <= '0;
        visit_count_q                <= visit_count_q + 1'b1;
      end
    end
  end

  a_rob_visit_track :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |-> visit_free);

  a_rob_reuse_returned :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |-> !ret_live_q[rob_alloc_slot]);

  a_rob_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> v_found);

  a_rob_beat_written :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && v_found && !v_zero |->
      visit_written_q[v_entry][v_word]);

  a_rob_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && v_found |-> rdata == v_data);

  a_rob_beat_resp :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && v_found |-> rresp == v_resp);

  a_rob_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && v_found |->
      rlast == (v_final && visit_last_q[v_entry]));

endmodule

bind lx_axi_port lx_axi_port_chk #(
    .PORT (PORT),
    .ROW_W(ROW_W)
) u_chk (
    .clk                (clk),
    .rst_in_n           (rst_in_n),
    .unit_rst_n         (rst_n),
    .awid               (awid),
    .awaddr             (awaddr),
    .awlen              (awlen),
    .awsize             (awsize),
    .awburst            (awburst),
    .awvalid            (awvalid),
    .awready            (awready),
    .wdata              (wdata),
    .wstrb              (wstrb),
    .wlast              (wlast),
    .wvalid             (wvalid),
    .wready             (wready),
    .bid                (bid),
    .bresp              (bresp),
    .bvalid             (bvalid),
    .bready             (bready),
    .arid               (arid),
    .araddr             (araddr),
    .arlen              (arlen),
    .arsize             (arsize),
    .arburst            (arburst),
    .arvalid            (arvalid),
    .arready            (arready),
    .rid                (rid),
    .rdata              (rdata),
    .rresp              (rresp),
    .rlast              (rlast),
    .rvalid             (rvalid),
    .rready             (rready),
    .traffic_en         (seq.traffic_en),
    .adm_stop           (seq.adm_stop),
    .rd_valid           (chunk.rd_valid),
    .rd_chunk           (chunk.rd_chunk),
    .rd_ready           (chunk.rd_ready),
    .wr_valid           (chunk.wr_valid),
    .wr_chunk           (chunk.wr_chunk),
    .wr_ready           (chunk.wr_ready),
    .wbuf_full          (chunk.wbuf_full),
    .wb_rd_en           (wbuf.rd_en),
    .wb_rd_slot         (wbuf.rd_slot),
    .wb_rd_beat         (wbuf.rd_beat),
    .wb_rd_release      (wbuf.rd_release),
    .ret_valid          (rret.valid),
    .ret_port           (rret.port_idx),
    .ret_slot           (rret.slot),
    .ret_beat           (rret.beat),
    .ret_data           (rret.data),
    .ret_err            (rret.err),
    .ret_last           (rret.last),
    .wb_alloc           (u_wr.alloc),
    .wb_alloc_slot      (u_wr.free_slot),
    .wb_free_mask       (u_wr.free_mask),
    .wb_busy            (u_wr.slot_busy_q),
    .wb_ram_wr          (|u_wr.ram_wr_en),
    .wb_ram_wr_index    (u_wr.beat_index),
    .rob_alloc          (rob_alloc),
    .rob_alloc_slot     (rob_alloc_slot),
    .rob_alloc_id       (rob_alloc_id),
    .rob_alloc_start    (rob_alloc_start),
    .rob_alloc_end      (rob_alloc_end),
    .rob_alloc_size_mask(rob_alloc_size_mask),
    .rob_alloc_wrap_mask(rob_alloc_wrap_mask),
    .rob_alloc_last     (rob_alloc_last),
    .rob_alloc_decerr   (rob_alloc_decerr),
    .rob_pop            (u_rob.pop),
    .rob_pop_slot       (u_rob.cur_slot_q),
    .rob_used           (u_rob.used_q),
    .rob_ready          (u_rob.ready_q),
    .rob_ram_rd         (u_rob.issue),
    .rob_ram_rd_index   ({u_rob.cur_slot_q, u_rob.cur_addr_q[5:4]}),
    .rob_ram_wr         (u_rob.ret_take),
    .rob_ram_wr_index   ({rret.slot, rret.beat}),
    .rob_head           (u_rob.head_q),
    .rob_has_next       (u_rob.has_next_q),
    .rob_next           (u_rob.next_q),
    .rob_id             (u_rob.id_q),
    .rob_listed         (u_rob.listed_q),
    .rob_tail           (u_rob.tail_q),
    .rob_active         (u_rob.active_q),
    .rob_in_burst       (u_rob.in_burst_q),
    .rob_cur_id         (u_rob.cur_id_q),
    .rob_pick_valid     (u_rob.pick_valid_q),
    .rob_pick_slot      (u_rob.pick_slot_q),
    .rob_read           (u_rob.read_q),
    .rob_out_count      (u_rob.out_count),
    .busy_o             (busy_o),
    .req_o              (req_o)
);
