// =============================================================================
// lx_axi_port_map.sv : byte address to bank and row
// =============================================================================

module lx_axi_port_map
  import lx_pkg::*;
#(
    parameter int ROW_W = ROW_MAX_W,

    localparam int CAP_W = ROW_W + 14
) (
    input logic              map_brc,
    input logic              map_xor,
    input logic [CAP_W-1:11] addr,

    output logic [   BANK_W-1:0] bank,
    output logic [ROW_MAX_W-1:0] row
);

  localparam int BANK_LSB_RBC = 11;
  localparam int ROW_LSB_RBC = 14;
  localparam int BANK_LSB_BRC = ROW_W + 11;
  localparam int ROW_LSB_BRC = 11;

  logic [BANK_W-1:0] bank_field;
  logic [ ROW_W-1:0] row_field;

  always_comb begin
    if (map_brc) begin
      bank_field = addr[BANK_LSB_BRC+:BANK_W];
      row_field  = addr[ROW_LSB_BRC+:ROW_W];
    end else begin
      bank_field = addr[BANK_LSB_RBC+:BANK_W];
      row_field  = addr[ROW_LSB_RBC+:ROW_W];
    end
  end

  assign bank = map_xor ? (bank_field ^ row_field[BANK_W-1:0]) : bank_field;

  always_comb begin
    row            = '0;
    row[ROW_W-1:0] = row_field;
  end

endmodule
