// =============================================================================
// lx_axi_port_wchunk.sv : write chunks and write responses
// =============================================================================

module lx_axi_port_wchunk
  import lx_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int ROW_W = ROW_MAX_W,

    localparam int CAP_W = ROW_W + 14,
    localparam int BLK_W = CAP_W - 6
) (
    input logic clk,
    input logic rst_n,
    input logic map_brc,
    input logic map_xor,

    // Finished blocks from the write intake
    input  logic                rec_push,
    input  logic [  SLOT_W-1:0] rec_slot,
    input  logic [   BLK_W-1:0] rec_block,
    input  logic                rec_all_lo,
    input  logic                rec_any_lo,
    input  logic                rec_all_hi,
    input  logic                rec_any_hi,
    input  logic                rec_last,
    input  logic                rec_decerr,
    input  logic [AXI_ID_W-1:0] rec_id,
    output logic                rec_room,

    // Command count of a slot
    output logic              cnt_set,
    output logic [SLOT_W-1:0] cnt_slot,
    output logic [       1:0] cnt_value,

    // Write requester
    output logic      wr_valid,
    output lx_chunk_t wr_chunk,
    input  logic      wr_ready,

    // AXI write response
    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,

    output logic busy
);

  localparam int REC_W = SLOT_W + BLK_W + 6 + AXI_ID_W;
  localparam int REC_DEPTH = 2;
  localparam int B_W = AXI_ID_W + 2;
  localparam int B_DEPTH = 4;
  localparam int B_CNT_W = $clog2(B_DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  logic [         1:0] rec_count;
  logic                rec_pop;
  logic                head_valid;
  logic [   REC_W-1:0] head;
  logic [  SLOT_W-1:0] head_slot;
  logic [   BLK_W-1:0] head_block;
  logic                head_all_lo;
  logic                head_any_lo;
  logic                head_all_hi;
  logic                head_any_hi;
  logic                head_last;
  logic                head_decerr;
  logic [AXI_ID_W-1:0] head_id;

  lx_axi_port_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rec_push),
      .push_data({
        rec_slot,
        rec_block,
        rec_all_lo,
        rec_any_lo,
        rec_all_hi,
        rec_any_hi,
        rec_last,
        rec_decerr,
        rec_id
      }),
      .pop(rec_pop),
      .head(head),
      .not_empty(head_valid),
      .count(rec_count)
  );

  assign rec_room = (rec_count != REC_DEPTH[1:0]);
  assign {head_slot, head_block, head_all_lo, head_any_lo, head_all_hi, head_any_hi, head_last,
          head_decerr, head_id} = head;

  // ---------------------------------------------------------------------------
  // Chunk choice
  // ---------------------------------------------------------------------------
  logic                      lo_done_q;
  logic                      out_valid_q;
  lx_chunk_t                 out_chunk_q;
  logic                      out_b_q;
  logic      [ AXI_ID_W-1:0] out_bid_q;
  logic      [  B_CNT_W-1:0] b_count;
  logic                      b_room;
  logic                      out_adv;
  logic                      no_chunk;
  logic                      bl32;
  logic                      emit_hi;
  logic                      final_chunk;
  logic                      emit;
  logic                      skip;
  logic                      b_push;
  logic      [          1:0] b_push_resp;
  logic      [   BANK_W-1:0] map_bank;
  logic      [ROW_MAX_W-1:0] map_row;

  assign b_room      = (b_count + B_CNT_W'(out_valid_q & out_b_q)) < B_DEPTH[B_CNT_W-1:0];
  assign out_adv     = ~out_valid_q | wr_ready;
  assign no_chunk    = head_decerr | (~head_any_lo & ~head_any_hi);
  assign bl32        = head_all_lo & head_all_hi;
  assign emit_hi     = ~bl32 & (~head_any_lo | lo_done_q);
  assign final_chunk = bl32 | emit_hi | ~head_any_hi;

  // A record without a command that closes its burst waits for the output
  // register to drain, so that its response stays behind the burst's chunks
  assign skip        = head_valid & no_chunk & (~head_last | (~out_valid_q & b_room));
  assign emit        = head_valid & ~no_chunk & out_adv & (~(final_chunk & head_last) | b_room);
  assign rec_pop     = skip | (emit & final_chunk);

  always_comb begin
    cnt_set   = (skip & ~head_decerr) | (emit & ~lo_done_q);
    cnt_slot  = head_slot;
    cnt_value = no_chunk ? 2'd0 : (bl32 ? 2'd1 : 2'(head_any_lo) + 2'(head_any_hi));
  end

  lx_axi_port_map #(
      .ROW_W(ROW_W)
  ) u_map (
      .map_brc(map_brc),
      .map_xor(map_xor),
      .addr   (head_block[BLK_W-1:5]),
      .bank   (map_bank),
      .row    (map_row)
  );

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo_done_q   <= 1'b0;
      out_valid_q <= 1'b0;
      out_b_q     <= 1'b0;
    end else begin
      if (emit) lo_done_q <= ~final_chunk;
      if (out_adv) begin
        out_valid_q <= emit;
        out_b_q     <= emit & final_chunk & head_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_chunk_q.write  <= 1'b1;
      out_chunk_q.bank   <= map_bank;
      out_chunk_q.row    <= map_row;
      out_chunk_q.ccol   <= {head_block[BLOCK_W-1:0], emit_hi};
      out_chunk_q.bl32   <= bl32;
      out_chunk_q.masked <= emit_hi ? ~head_all_hi : ~head_all_lo;
      out_chunk_q.port   <= PORT[PORT_W-1:0];
      out_chunk_q.slot   <= head_slot;
      out_bid_q          <= head_id;
    end
  end

  assign wr_valid = out_valid_q;
  assign wr_chunk = out_chunk_q;

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------
  logic           b_valid;
  logic [B_W-1:0] b_head;

  assign b_push      = (out_valid_q & wr_ready & out_b_q) | (skip & head_last);
  assign b_push_resp = (skip & head_decerr) ? RESP_DECERR : RESP_OKAY;

  lx_axi_port_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_DEPTH)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_push),
      .push_data({out_valid_q ? out_bid_q : head_id, b_push_resp}),
      .pop      (bvalid & bready),
      .head     (b_head),
      .not_empty(b_valid),
      .count    (b_count)
  );

  assign bvalid       = rst_n & b_valid;
  assign {bid, bresp} = b_head;

  assign busy         = head_valid | out_valid_q;

endmodule
