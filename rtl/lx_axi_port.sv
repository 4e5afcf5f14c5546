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

endmodule
