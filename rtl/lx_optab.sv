// =============================================================================
// lx_optab.sv : operating point tables and registers
// =============================================================================

module lx_optab
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    input  logic    [1:0] role_i,
    input  lx_evt_t       evt_i,
    output logic          irq_event_o,
    output logic          irq_error_o,

    lx_cfg_if.src   cfg,
    lx_seq_if.optab seq,
    lx_dly_if.optab dly
);

endmodule
