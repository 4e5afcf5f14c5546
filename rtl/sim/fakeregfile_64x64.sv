// =============================================================================
// fakeregfile_64x64.sv : simulation model of the 64 x 64 register file
// =============================================================================

module fakeregfile_64x64 (
    input logic        wclk,
    input logic        wen_in,
    input logic [ 5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,

    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem     [64];
  logic [63:0] rdata_q;

  // Write, bit mask set means written
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read, data after the clock edge. A read of the row being written returns
  // X because the macro does not define it.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in) && (|wmask_in)) rdata_q <= 'x;
      else rdata_q <= mem[raddr_in];
    end
  end

  assign rdata_out = rdata_q;

endmodule
