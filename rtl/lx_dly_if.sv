// =============================================================================
// lx_dly_if.sv : delay-code register access
// =============================================================================

interface lx_dly_if;
  import lx_pkg::*;

  // Request held until the one-cycle acknowledge
  logic                 req;
  logic                 we;
  logic [DLY_IDX_W-1:0] idx;
  logic [   CODE_W-1:0] wdata;
  logic                 ack;
  logic [   CODE_W-1:0] rdata;

  modport optab(output req, output we, output idx, output wdata, input ack, input rdata);

  modport phyif(input req, input we, input idx, input wdata, output ack, output rdata);
endinterface
