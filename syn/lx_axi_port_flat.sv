// =============================================================================
// lx_axi_port_flat.sv : lx_axi_port with flat ports for layout
// =============================================================================

module lx_axi_port_flat
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Configuration
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,

    // Sequencer
    input logic traffic_en,
    input logic adm_stop,

    // Chunks to the scheduler
    output logic      rd_valid,
    output lx_chunk_t rd_chunk,
    input  logic      rd_ready,
    output logic      wr_valid,
    output lx_chunk_t wr_chunk,
    input  logic      wr_ready,
    output logic      wbuf_full,

    // Write buffer reads
    input  logic                  wbuf_rd_en,
    input  logic [    SLOT_W-1:0] wbuf_rd_slot,
    input  logic [    BEAT_W-1:0] wbuf_rd_beat,
    input  logic                  wbuf_rd_release,
    output logic [AXI_DATA_W-1:0] wbuf_rd_data,
    output logic [AXI_STRB_W-1:0] wbuf_rd_mask,

    // Read return
    input logic                  rret_valid,
    input logic [    PORT_W-1:0] rret_port_idx,
    input logic [    SLOT_W-1:0] rret_slot,
    input logic [    BEAT_W-1:0] rret_beat,
    input logic [AXI_DATA_W-1:0] rret_data,
    input logic                  rret_err,
    input logic                  rret_last,

    output logic busy_o,
    output logic req_o,
    output logic decerr_o
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();
  lx_chunk_if chunk ();
  lx_wbuf_if wbuf ();
  lx_rret_if rret ();

  assign cfg.timing      = timing;
  assign cfg.gcfg        = gcfg;
  assign seq.traffic_en  = traffic_en;
  assign seq.adm_stop    = adm_stop;

  assign rd_valid        = chunk.rd_valid;
  assign rd_chunk        = chunk.rd_chunk;
  assign chunk.rd_ready  = rd_ready;
  assign wr_valid        = chunk.wr_valid;
  assign wr_chunk        = chunk.wr_chunk;
  assign chunk.wr_ready  = wr_ready;
  assign wbuf_full       = chunk.wbuf_full;

  assign wbuf.rd_en      = wbuf_rd_en;
  assign wbuf.rd_slot    = wbuf_rd_slot;
  assign wbuf.rd_beat    = wbuf_rd_beat;
  assign wbuf.rd_release = wbuf_rd_release;
  assign wbuf_rd_data    = wbuf.rd_data;
  assign wbuf_rd_mask    = wbuf.rd_mask;

  assign rret.valid      = rret_valid;
  assign rret.port_idx   = rret_port_idx;
  assign rret.slot       = rret_slot;
  assign rret.beat       = rret_beat;
  assign rret.data       = rret_data;
  assign rret.err        = rret_err;
  assign rret.last       = rret_last;

  lx_axi_port #(
      .PORT (0),
      .ROW_W(ROW_MAX_W)
  ) u_port (
      .clk     (clk),
      .rst_in_n(rst_n),
      .awid    (awid),
      .awaddr  (awaddr),
      .awlen   (awlen),
      .awsize  (awsize),
      .awburst (awburst),
      .awlock  (awlock),
      .awcache (awcache),
      .awprot  (awprot),
      .awqos   (awqos),
      .awvalid (awvalid),
      .awready (awready),
      .wdata   (wdata),
      .wstrb   (wstrb),
      .wlast   (wlast),
      .wvalid  (wvalid),
      .wready  (wready),
      .bid     (bid),
      .bresp   (bresp),
      .bvalid  (bvalid),
      .bready  (bready),
      .arid    (arid),
      .araddr  (araddr),
      .arlen   (arlen),
      .arsize  (arsize),
      .arburst (arburst),
      .arlock  (arlock),
      .arcache (arcache),
      .arprot  (arprot),
      .arqos   (arqos),
      .arvalid (arvalid),
      .arready (arready),
      .rid     (rid),
      .rdata   (rdata),
      .rresp   (rresp),
      .rlast   (rlast),
      .rvalid  (rvalid),
      .rready  (rready),
      .cfg     (cfg),
      .seq     (seq),
      .chunk   (chunk),
      .wbuf    (wbuf),
      .rret    (rret),
      .busy_o  (busy_o),
      .req_o   (req_o),
      .decerr_o(decerr_o)
  );

endmodule
