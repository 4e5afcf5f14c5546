// =============================================================================
// lx_axi_port.sv : AXI4 slave port with write and reorder buffers
// =============================================================================

module lx_axi_port
  import lx_pkg::*;
#(
    parameter int PORT  = 0,
    parameter int ROW_W = ROW_MAX_W
) (
    input logic clk,
    input logic rst_in_n,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic [           3:0] awqos,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [           3:0] arqos,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready,

    // Unit interfaces
    lx_cfg_if.dst    cfg,
    lx_seq_if.port   seq,
    lx_chunk_if.port chunk,
    lx_wbuf_if.port  wbuf,
    lx_rret_if.port  rret,

    // Status
    output logic busy_o,
    output logic req_o,
    output logic decerr_o
);

  // Reset is registered once more here, so its net stays within this unit.
  // The flop is kept because flat synthesis would otherwise merge it with the
  // identical reset flops of the other units into one.
  logic rst_n;

  (* keep *) always_ff @(posedge clk) rst_n <= rst_in_n;

  localparam int CAP_W = ROW_W + 14;
  localparam int BLK_W = CAP_W - 6;

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------
  // Nothing is accepted in reset or in the first cycle after it
  logic live_q;
  logic adm_open;

  always_ff @(posedge clk) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign adm_open = rst_n & live_q & seq.traffic_en & ~seq.adm_stop;

  // ---------------------------------------------------------------------------
  // Write path
  // ---------------------------------------------------------------------------
  logic                rec_push;
  logic [  SLOT_W-1:0] rec_slot;
  logic [   BLK_W-1:0] rec_block;
  logic                rec_all_lo;
  logic                rec_any_lo;
  logic                rec_all_hi;
  logic                rec_any_hi;
  logic                rec_last;
  logic                rec_decerr;
  logic [AXI_ID_W-1:0] rec_id;
  logic                rec_room;
  logic                cnt_set;
  logic [  SLOT_W-1:0] cnt_slot;
  logic [         1:0] cnt_value;
  logic                wr_busy;
  logic                wr_decerr;
  logic                wchunk_busy;

  lx_axi_port_wr #(
      .ROW_W(ROW_W)
  ) u_wr (
      .clk       (clk),
      .rst_n     (rst_n),
      .adm_open  (adm_open),
      .awid      (awid),
      .awaddr    (awaddr),
      .awlen     (awlen),
      .awsize    (awsize),
      .awburst   (awburst),
      .awvalid   (awvalid),
      .awready   (awready),
      .wdata     (wdata),
      .wstrb     (wstrb),
      .wvalid    (wvalid),
      .wready    (wready),
      .rec_push  (rec_push),
      .rec_slot  (rec_slot),
      .rec_block (rec_block),
      .rec_all_lo(rec_all_lo),
      .rec_any_lo(rec_any_lo),
      .rec_all_hi(rec_all_hi),
      .rec_any_hi(rec_any_hi),
      .rec_last  (rec_last),
      .rec_decerr(rec_decerr),
      .rec_id    (rec_id),
      .rec_room  (rec_room),
      .cnt_set   (cnt_set),
      .cnt_slot  (cnt_slot),
      .cnt_value (cnt_value),
      .wbuf      (wbuf),
      .wbuf_full (chunk.wbuf_full),
      .busy      (wr_busy),
      .decerr    (wr_decerr)
  );

  lx_axi_port_wchunk #(
      .PORT (PORT),
      .ROW_W(ROW_W)
  ) u_wchunk (
      .clk       (clk),
      .rst_n     (rst_n),
      .map_brc   (cfg.gcfg.map_brc),
      .map_xor   (cfg.gcfg.map_xor),
      .rec_push  (rec_push),
      .rec_slot  (rec_slot),
      .rec_block (rec_block),
      .rec_all_lo(rec_all_lo),
      .rec_any_lo(rec_any_lo),
      .rec_all_hi(rec_all_hi),
      .rec_any_hi(rec_any_hi),
      .rec_last  (rec_last),
      .rec_decerr(rec_decerr),
      .rec_id    (rec_id),
      .rec_room  (rec_room),
      .cnt_set   (cnt_set),
      .cnt_slot  (cnt_slot),
      .cnt_value (cnt_value),
      .wr_valid  (chunk.wr_valid),
      .wr_chunk  (chunk.wr_chunk),
      .wr_ready  (chunk.wr_ready),
      .bid       (bid),
      .bresp     (bresp),
      .bvalid    (bvalid),
      .bready    (bready),
      .busy      (wchunk_busy)
  );

  // ---------------------------------------------------------------------------
  // Read path
  // ---------------------------------------------------------------------------
  logic                rob_alloc_ready;
  logic [  SLOT_W-1:0] rob_alloc_slot;
  logic                rob_alloc;
  logic [AXI_ID_W-1:0] rob_alloc_id;
  logic [         5:0] rob_alloc_start;
  logic [         5:0] rob_alloc_end;
  logic [         3:0] rob_alloc_size_mask;
  logic [         5:0] rob_alloc_wrap_mask;
  logic                rob_alloc_last;
  logic                rob_alloc_decerr;
  logic                rsplit_busy;
  logic                rd_decerr;
  logic                rob_busy;

  lx_axi_port_rsplit #(
      .PORT (PORT),
      .ROW_W(ROW_W)
  ) u_rsplit (
      .clk            (clk),
      .rst_n          (rst_n),
      .adm_open       (adm_open),
      .map_brc        (cfg.gcfg.map_brc),
      .map_xor        (cfg.gcfg.map_xor),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .arsize         (arsize),
      .arburst        (arburst),
      .arvalid        (arvalid),
      .arready        (arready),
      .alloc_ready    (rob_alloc_ready),
      .alloc_slot     (rob_alloc_slot),
      .alloc          (rob_alloc),
      .alloc_id       (rob_alloc_id),
      .alloc_start    (rob_alloc_start),
      .alloc_end      (rob_alloc_end),
      .alloc_size_mask(rob_alloc_size_mask),
      .alloc_wrap_mask(rob_alloc_wrap_mask),
      .alloc_last     (rob_alloc_last),
      .alloc_decerr   (rob_alloc_decerr),
      .rd_valid       (chunk.rd_valid),
      .rd_chunk       (chunk.rd_chunk),
      .rd_ready       (chunk.rd_ready),
      .busy           (rsplit_busy),
      .decerr         (rd_decerr)
  );

  lx_axi_port_rob #(
      .PORT(PORT)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_ready    (rob_alloc_ready),
      .alloc_slot     (rob_alloc_slot),
      .alloc          (rob_alloc),
      .alloc_id       (rob_alloc_id),
      .alloc_start    (rob_alloc_start),
      .alloc_end      (rob_alloc_end),
      .alloc_size_mask(rob_alloc_size_mask),
      .alloc_wrap_mask(rob_alloc_wrap_mask),
      .alloc_last     (rob_alloc_last),
      .alloc_decerr   (rob_alloc_decerr),
      .rret           (rret),
      .rid            (rid),
      .rdata          (rdata),
      .rresp          (rresp),
      .rlast          (rlast),
      .rvalid         (rvalid),
      .rready         (rready),
      .busy           (rob_busy)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // AxLOCK, AxCACHE, AxPROT and AxQOS are ignored, and WLAST is implied by AWLEN
  logic unused_inputs;

  assign unused_inputs = ^{awlock, awcache, awprot, awqos, wlast, arlock, arcache, arprot, arqos};

  assign busy_o        = wr_busy | wchunk_busy | rsplit_busy | rob_busy;
  assign req_o         = awvalid | arvalid | busy_o;
  assign decerr_o      = wr_decerr | rd_decerr;

endmodule
