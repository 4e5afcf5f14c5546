// =============================================================================
// lx_apb_if.sv : APB4 bus to the register block
// =============================================================================

interface lx_apb_if
  import lx_pkg::*;
(
    input logic clk
);

  logic [  APB_ADDR_W-1:0] paddr;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

endinterface
