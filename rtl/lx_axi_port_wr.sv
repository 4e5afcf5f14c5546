// =============================================================================
// lx_axi_port_wr.sv : write data intake and write buffer
// =============================================================================

module lx_axi_port_wr
  import lx_pkg::*;
#(
    parameter int ROW_W = ROW_MAX_W,

    localparam int CAP_W = ROW_W + 14,
    localparam int BLK_W = CAP_W - 6
) (
    input logic clk,
    input logic rst_n,
    input logic adm_open,

    // AXI write address and data
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wvalid,
    output logic                  wready,

    // Finished blocks to the chunk stage
    output logic                rec_push,
    output logic [  SLOT_W-1:0] rec_slot,
    output logic [   BLK_W-1:0] rec_block,
    output logic                rec_all_lo,
    output logic                rec_any_lo,
    output logic                rec_all_hi,
    output logic                rec_any_hi,
    output logic                rec_last,
    output logic                rec_decerr,
    output logic [AXI_ID_W-1:0] rec_id,
    input  logic                rec_room,

    // Command count of a slot, set when its first chunk leaves
    input logic              cnt_set,
    input logic [SLOT_W-1:0] cnt_slot,
    input logic [       1:0] cnt_value,

    // Write-buffer read
    lx_wbuf_if.port wbuf,

    // Status
    output logic wbuf_full,
    output logic busy,
    output logic decerr
);

  localparam int AW_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2;
  localparam int AW_DEPTH = 2;
  localparam int PAGE_W = 12;
  localparam int LANE_W = 8;
  localparam int WORD_BYTES = AXI_STRB_W;
  localparam int BLOCK_BYTES = BEATS_PER_SLOT * WORD_BYTES;
  localparam int HALF_BYTES = BLOCK_BYTES / 2;
  localparam logic [1:0] BURST_FIXED = 2'd0;

  // ---------------------------------------------------------------------------
  // AW skid buffer
  // ---------------------------------------------------------------------------
  logic [           1:0] aw_count;
  logic                  aw_pop;
  logic                  aw_valid;
  logic [      AW_W-1:0] aw_head;
  logic [  AXI_ID_W-1:0] aw_id;
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [ AXI_LEN_W-1:0] aw_len;
  logic [           2:0] aw_size;
  logic [           1:0] aw_burst;

  assign awready = adm_open & (aw_count != AW_DEPTH[1:0]);

  lx_axi_port_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (awvalid & awready),
      .push_data({awid, awaddr, awlen, awsize, awburst}),
      .pop      (aw_pop),
      .head     (aw_head),
      .not_empty(aw_valid),
      .count    (aw_count)
  );

  assign {aw_id, aw_addr, aw_len, aw_size, aw_burst} = aw_head;

  // ---------------------------------------------------------------------------
  // Burst decode of the AW at the head
  // ---------------------------------------------------------------------------
  logic [2:0] unused_size;
  logic [3:0] load_size_mask;
  logic [7:0] load_wrap_mask;
  logic       load_wrap;

  lx_axi_port_burst u_burst (
      .len         (aw_len[3:0]),
      .size        (aw_size),
      .burst       (aw_burst),
      .size_clamped(unused_size),
      .size_mask   (load_size_mask),
      .wrap        (load_wrap),
      .wrap_mask   (load_wrap_mask)
  );

  // ---------------------------------------------------------------------------
  // Beat engine
  // ---------------------------------------------------------------------------
  logic                   eng_active_q;
  logic [     PAGE_W-1:0] eng_addr_q;
  logic [ CAP_W-1:PAGE_W] eng_page_q;
  logic [  AXI_LEN_W-1:0] eng_left_q;
  logic [            3:0] eng_size_mask_q;
  logic                   eng_fixed_q;
  logic                   eng_wrap_q;
  logic                   eng_wrap_small_q;
  logic [            7:0] eng_wrap_mask_q;
  logic [   AXI_ID_W-1:0] eng_id_q;
  logic                   eng_decerr_q;
  logic                   eng_first_q;
  logic [     SLOT_W-1:0] eng_slot_q;
  logic [BLOCK_BYTES-1:0] eng_strb_q;
  logic                   decerr_q;

  logic                   w_fire;
  logic                   last_beat;
  logic                   visit_end;
  logic                   eng_load;
  logic [     SLOT_W-1:0] beat_slot;
  logic [            1:0] beat_word;
  logic [ WORD_BYTES-1:0] beat_lanes;
  logic [ WORD_BYTES-1:0] beat_strb;
  logic [BLOCK_BYTES-1:0] visit_strb;
  logic [     PAGE_W-1:0] step_mask;
  logic [     PAGE_W-1:0] beat_top;
  logic [     PAGE_W-1:0] next_addr;
  logic                   free_any;
  logic [     SLOT_W-1:0] free_slot;

  assign wready    = rst_n & eng_active_q & rec_room & (eng_decerr_q | ~eng_first_q | free_any);
  assign w_fire    = wvalid & wready;
  assign last_beat = (eng_left_q == '0);
  assign beat_word = eng_addr_q[5:4];
  assign beat_slot = eng_first_q ? free_slot : eng_slot_q;
  assign beat_top  = eng_addr_q | PAGE_W'(eng_size_mask_q);

  // Bytes of the beat, from its address to the end of its size container
  always_comb begin
    for (int i = 0; i < WORD_BYTES; i++) begin
      beat_lanes[i] = ((i[3:0] & ~eng_size_mask_q) == (eng_addr_q[3:0] & ~eng_size_mask_q)) &&
          (i[3:0] >= eng_addr_q[3:0]);
    end
  end

  assign beat_strb = wstrb & beat_lanes;

  always_comb begin
    visit_strb = eng_first_q ? '0 : eng_strb_q;
    for (int w = 0; w < BEATS_PER_SLOT; w++) begin
      if (w[1:0] == beat_word) begin
        visit_strb[w*WORD_BYTES+:WORD_BYTES] = visit_strb[w*WORD_BYTES+:WORD_BYTES] | beat_strb;
      end
    end
  end

  // A visit ends at a block boundary, at the last beat, or after every beat of
  // a FIXED burst. A wrap inside one block stays one visit.
  assign visit_end = eng_fixed_q | last_beat | (~eng_wrap_small_q & (&beat_top[5:0]));

  // Next beat address inside the 4 KB page
  assign step_mask = eng_wrap_q ? {4'b0, eng_wrap_mask_q} : '1;
  assign next_addr = eng_fixed_q ? eng_addr_q :
      ((eng_addr_q & ~step_mask) | ((beat_top + 1'b1) & step_mask));

  assign eng_load = aw_valid & (~eng_active_q | (w_fire & last_beat));
  assign aw_pop = eng_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_active_q <= 1'b0;
      eng_first_q  <= 1'b0;
      eng_decerr_q <= 1'b0;
      decerr_q     <= 1'b0;
    end else begin
      decerr_q <= eng_load & (|aw_addr[AXI_ADDR_W-1:CAP_W]);
      if (eng_load) begin
        eng_active_q <= 1'b1;
        eng_first_q  <= 1'b1;
        eng_decerr_q <= |aw_addr[AXI_ADDR_W-1:CAP_W];
      end else if (w_fire) begin
        eng_active_q <= ~last_beat;
        eng_first_q  <= visit_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eng_load) begin
      eng_addr_q       <= aw_addr[PAGE_W-1:0];
      eng_page_q       <= aw_addr[CAP_W-1:PAGE_W];
      eng_left_q       <= aw_len;
      eng_size_mask_q  <= load_size_mask;
      eng_fixed_q      <= (aw_burst == BURST_FIXED);
      eng_wrap_q       <= load_wrap;
      eng_wrap_small_q <= load_wrap & (load_wrap_mask[7:6] == 2'b00);
      eng_wrap_mask_q  <= load_wrap_mask;
      eng_id_q         <= aw_id;
    end else if (w_fire) begin
      eng_addr_q <= next_addr;
      eng_left_q <= eng_left_q - 1'b1;
      eng_slot_q <= beat_slot;
      eng_strb_q <= visit_strb;
    end
  end

  // ---------------------------------------------------------------------------
  // Finished visit record
  // ---------------------------------------------------------------------------
  assign rec_push   = w_fire & visit_end & (~eng_decerr_q | last_beat);
  assign rec_slot   = beat_slot;
  assign rec_block  = {eng_page_q, eng_addr_q[PAGE_W-1:6]};
  assign rec_all_lo = &visit_strb[HALF_BYTES-1:0];
  assign rec_any_lo = |visit_strb[HALF_BYTES-1:0];
  assign rec_all_hi = &visit_strb[BLOCK_BYTES-1:HALF_BYTES];
  assign rec_any_hi = |visit_strb[BLOCK_BYTES-1:HALF_BYTES];
  assign rec_last   = last_beat;
  assign rec_decerr = eng_decerr_q;
  assign rec_id     = eng_id_q;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] slot_busy_q;
  logic [          1:0] cmd_count_q  [NUM_SLOTS];
  logic                 release_fire;
  logic                 alloc;
  logic [NUM_SLOTS-1:0] free_mask;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        free_any  = 1'b1;
        free_slot = s[SLOT_W-1:0];
      end
    end
  end

  assign alloc        = w_fire & eng_first_q & ~eng_decerr_q;
  assign release_fire = wbuf.rd_en & wbuf.rd_release;

  // A slot is freed when its chunk makes no command or when its last command
  // has read its data
  always_comb begin
    free_mask = '0;
    if (cnt_set && (cnt_value == 2'd0)) free_mask[cnt_slot] = 1'b1;
    if (release_fire && (cmd_count_q[wbuf.rd_slot] == 2'd1)) free_mask[wbuf.rd_slot] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) cmd_count_q[s] <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~free_mask) | (alloc ? (NUM_SLOTS'(1) << free_slot) : '0);
      if (release_fire) cmd_count_q[wbuf.rd_slot] <= cmd_count_q[wbuf.rd_slot] - 1'b1;
      if (cnt_set) cmd_count_q[cnt_slot] <= cnt_value;
    end
  end

  assign wbuf_full = &slot_busy_q;

  // ---------------------------------------------------------------------------
  // Data RAM and written-byte flags
  // ---------------------------------------------------------------------------
  logic [   AXI_STRB_W-1:0] written_q    [NUM_SLOTS*BEATS_PER_SLOT];
  logic [   AXI_STRB_W-1:0] ram_wr_en;
  logic [   AXI_STRB_W-1:0] rd_mask_q;
  logic [SLOT_W+BEAT_W-1:0] beat_index;
  logic [   AXI_STRB_W-1:0] beat_written;

  assign ram_wr_en    = (w_fire & ~eng_decerr_q) ? beat_strb : '0;
  assign beat_index   = {beat_slot, beat_word};
  assign beat_written = (eng_first_q ? '0 : written_q[beat_index]) | beat_strb;

  lx_ram_1r1w #(
      .DEPTH (NUM_SLOTS * BEATS_PER_SLOT),
      .WIDTH (AXI_DATA_W),
      .LANE_W(LANE_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(beat_index),
      .wr_data(wdata),
      .rd_en  (wbuf.rd_en),
      .rd_addr({wbuf.rd_slot, wbuf.rd_beat}),
      .rd_data(wbuf.rd_data)
  );

  // The first beat of a visit clears the flags of the other words of its slot
  always_ff @(posedge clk) begin
    if (w_fire && !eng_decerr_q) begin
      for (int w = 0; w < BEATS_PER_SLOT; w++) begin
        if (w[1:0] == beat_word) written_q[beat_index] <= beat_written;
        else if (eng_first_q) written_q[{beat_slot, w[1:0]}] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wbuf.rd_en) rd_mask_q <= ~written_q[{wbuf.rd_slot, wbuf.rd_beat}];
  end

  assign wbuf.rd_mask = rd_mask_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign busy         = aw_valid | eng_active_q;
  assign decerr       = decerr_q;

endmodule
