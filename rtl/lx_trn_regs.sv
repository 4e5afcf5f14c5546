// =============================================================================
// lx_trn_regs.sv : engine registers, tables and interrupt
// =============================================================================

module lx_trn_regs
  import lx_pkg::*;
  import lx_trn_pkg::*;
(
    input logic clk,
    input logic rst_in_n,

    // APB4 slave
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic irq_o,

    lx_trn_cfg_if.regs  cfg,
    lx_trn_stat_if.regs stat
);

  // Body written by the unit's designer

endmodule
