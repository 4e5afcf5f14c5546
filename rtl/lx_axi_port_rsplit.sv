// =============================================================================
// lx_axi_port_rsplit.sv : read burst splitter and read requester
// =============================================================================

module lx_axi_port_rsplit
  import lx_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int ROW_W = ROW_MAX_W,

    localparam int CAP_W = ROW_W + 14
) (
    input logic clk,
    input logic rst_n,
    input logic adm_open,
    input logic map_brc,
    input logic map_xor,

    // AXI read address
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arvalid,
    output logic                  arready,

    // Slot allocation in the reorder buffer
    input  logic                alloc_ready,
    input  logic [  SLOT_W-1:0] alloc_slot,
    output logic                alloc,
    output logic [AXI_ID_W-1:0] alloc_id,
    output logic [         5:0] alloc_start,
    output logic [         5:0] alloc_end,
    output logic [         3:0] alloc_size_mask,
    output logic [         5:0] alloc_wrap_mask,
    output logic                alloc_last,
    output logic                alloc_decerr,

    // Read requester
    output logic      rd_valid,
    output lx_chunk_t rd_chunk,
    input  logic      rd_ready,

    output logic busy,
    output logic decerr
);

  localparam int AR_W = AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + 3 + 2;
  localparam int AR_DEPTH = 2;
  localparam int PAGE_W = 12;
  localparam logic [1:0] BURST_FIXED = 2'd0;

  // ---------------------------------------------------------------------------
  // AR skid buffer
  // ---------------------------------------------------------------------------
  logic [           1:0] ar_count;
  logic                  ar_pop;
  logic                  ar_valid;
  logic [      AR_W-1:0] ar_head;
  logic [  AXI_ID_W-1:0] ar_id;
  logic [AXI_ADDR_W-1:0] ar_addr;
  logic [ AXI_LEN_W-1:0] ar_len;
  logic [           2:0] ar_size;
  logic [           1:0] ar_burst;

  assign arready = adm_open & (ar_count != AR_DEPTH[1:0]);

  lx_axi_port_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_DEPTH)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (arvalid & arready),
      .push_data({arid, araddr, arlen, arsize, arburst}),
      .pop      (ar_pop),
      .head     (ar_head),
      .not_empty(ar_valid),
      .count    (ar_count)
  );

  assign {ar_id, ar_addr, ar_len, ar_size, ar_burst} = ar_head;

  // ---------------------------------------------------------------------------
  // Burst decode of the AR at the head
  // ---------------------------------------------------------------------------
  logic [       2:0] load_size;
  logic [       3:0] load_size_mask;
  logic [       7:0] load_wrap_mask;
  logic              load_wrap;
  logic [PAGE_W-1:0] load_aligned;
  logic [PAGE_W-1:0] load_span;
  logic [PAGE_W-1:0] load_sum;
  logic [PAGE_W-1:0] load_last;

  lx_axi_port_burst u_burst (
      .len         (ar_len[3:0]),
      .size        (ar_size),
      .burst       (ar_burst),
      .size_clamped(load_size),
      .size_mask   (load_size_mask),
      .wrap        (load_wrap),
      .wrap_mask   (load_wrap_mask)
  );

  always_comb begin
    load_aligned = ar_addr[PAGE_W-1:0] & ~PAGE_W'(load_size_mask);
    load_span    = {4'b0, ar_len} << load_size;
    load_sum     = load_aligned + load_span;

    // Address of the last beat. A wrap ends just below its start.
    if (load_wrap) begin
      load_last = (load_aligned & ~PAGE_W'(load_wrap_mask)) | (load_sum & PAGE_W'(load_wrap_mask));
    end else begin
      load_last = load_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Visit generation, one block visit a cycle
  // ---------------------------------------------------------------------------
  logic                  sp_active_q;
  logic [    PAGE_W-1:0] sp_addr_q;
  logic [CAP_W-1:PAGE_W] sp_page_q;
  logic [ AXI_LEN_W-1:0] sp_left_q;
  logic [           3:0] sp_size_mask_q;
  logic                  sp_fixed_q;
  logic                  sp_wrap_q;
  logic                  sp_wrap_small_q;
  logic [           7:0] sp_wrap_mask_q;
  logic [    PAGE_W-1:0] sp_last_q;
  logic                  sp_first_q;
  logic [  AXI_ID_W-1:0] sp_id_q;
  logic                  sp_decerr_q;
  logic                  decerr_q;

  logic                  final_visit;
  logic [           5:0] size_mask6;
  logic [           5:0] visit_end;
  logic                  touch_lo;
  logic                  touch_hi;
  logic [    PAGE_W-1:0] step_mask;
  logic [    PAGE_W-1:0] next_addr;
  logic                  out_adv;
  logic                  fire;
  logic                  sp_load;

  assign size_mask6 = {2'b0, sp_size_mask_q};

  always_comb begin
    if (sp_fixed_q) begin
      final_visit = (sp_left_q == '0);
    end else if (sp_wrap_small_q) begin
      final_visit = 1'b1;
    end else begin
      // A wrap that starts inside a block comes back to it at the end
      final_visit = (sp_addr_q[PAGE_W-1:6] == sp_last_q[PAGE_W-1:6]) &
          ~(sp_first_q & sp_wrap_q & (sp_addr_q[5:0] != 6'd0));
    end

    if (sp_fixed_q) visit_end = sp_addr_q[5:0] | size_mask6;
    else if (final_visit) visit_end = sp_last_q[5:0] | size_mask6;
    else visit_end = 6'h3f;

    // Halves touched. A small wrap covers its whole container.
    if (sp_wrap_small_q) begin
      touch_lo = ~(sp_addr_q[5] & ~sp_wrap_mask_q[5]);
      touch_hi = sp_addr_q[5] | sp_wrap_mask_q[5];
    end else begin
      touch_lo = ~sp_addr_q[5];
      touch_hi = visit_end[5];
    end

    step_mask = sp_wrap_q ? {4'b0, sp_wrap_mask_q} : '1;
    next_addr = sp_fixed_q ? sp_addr_q :
        ((sp_addr_q & ~step_mask) | ({sp_addr_q[PAGE_W-1:6] + 1'b1, 6'b0} & step_mask));
  end

  assign out_adv = ~rd_valid | rd_ready;
  assign fire    = sp_active_q & alloc_ready & (sp_decerr_q | out_adv);
  assign sp_load = ar_valid & (~sp_active_q | (fire & final_visit));
  assign ar_pop  = sp_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sp_active_q <= 1'b0;
      sp_first_q  <= 1'b0;
      decerr_q    <= 1'b0;
    end else begin
      decerr_q <= sp_load & (|ar_addr[AXI_ADDR_W-1:CAP_W]);
      if (sp_load) begin
        sp_active_q <= 1'b1;
        sp_first_q  <= 1'b1;
      end else if (fire) begin
        sp_active_q <= ~final_visit;
        sp_first_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sp_load) begin
      sp_addr_q       <= ar_addr[PAGE_W-1:0];
      sp_page_q       <= ar_addr[CAP_W-1:PAGE_W];
      sp_left_q       <= ar_len;
      sp_size_mask_q  <= load_size_mask;
      sp_fixed_q      <= (ar_burst == BURST_FIXED);
      sp_wrap_q       <= load_wrap;
      sp_wrap_small_q <= load_wrap & (load_wrap_mask[7:6] == 2'b00);
      sp_wrap_mask_q  <= load_wrap_mask;
      sp_last_q       <= load_last;
      sp_id_q         <= ar_id;
      sp_decerr_q     <= |ar_addr[AXI_ADDR_W-1:CAP_W];
    end else if (fire) begin
      sp_addr_q <= next_addr;
      sp_left_q <= sp_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reorder-buffer slot
  // ---------------------------------------------------------------------------
  assign alloc           = fire;
  assign alloc_id        = sp_id_q;
  assign alloc_start     = sp_addr_q[5:0];
  assign alloc_end       = visit_end;
  assign alloc_size_mask = sp_size_mask_q;
  assign alloc_wrap_mask = sp_wrap_small_q ? sp_wrap_mask_q[5:0] : 6'h3f;
  assign alloc_last      = final_visit;
  assign alloc_decerr    = sp_decerr_q;

  // ---------------------------------------------------------------------------
  // Read requester
  // ---------------------------------------------------------------------------
  logic                      out_valid_q;
  lx_chunk_t                 out_chunk_q;
  logic      [   BANK_W-1:0] map_bank;
  logic      [ROW_MAX_W-1:0] map_row;

  lx_axi_port_map #(
      .ROW_W(ROW_W)
  ) u_map (
      .map_brc(map_brc),
      .map_xor(map_xor),
      .addr   ({sp_page_q, sp_addr_q[PAGE_W-1:11]}),
      .bank   (map_bank),
      .row    (map_row)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_adv) begin
      out_valid_q <= fire & ~sp_decerr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fire && !sp_decerr_q) begin
      out_chunk_q.write  <= 1'b0;
      out_chunk_q.bank   <= map_bank;
      out_chunk_q.row    <= map_row;
      out_chunk_q.ccol   <= {sp_addr_q[10:6], touch_hi & ~touch_lo};
      out_chunk_q.bl32   <= touch_lo & touch_hi;
      out_chunk_q.masked <= 1'b0;
      out_chunk_q.port   <= PORT[PORT_W-1:0];
      out_chunk_q.slot   <= alloc_slot;
    end
  end

  assign rd_valid = out_valid_q;
  assign rd_chunk = out_chunk_q;

  assign busy     = ar_valid | sp_active_q | out_valid_q;
  assign decerr   = decerr_q;

endmodule
