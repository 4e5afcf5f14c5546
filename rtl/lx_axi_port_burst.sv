// =============================================================================
// lx_axi_port_burst.sv : burst size and wrap decode of an address
// =============================================================================

module lx_axi_port_burst (
    input  logic [3:0] len,
    input  logic [2:0] size,
    input  logic [1:0] burst,
    output logic [2:0] size_clamped,
    output logic [3:0] size_mask,
    output logic       wrap,
    output logic [7:0] wrap_mask
);

  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [2:0] SIZE_MAX = 3'd4;

  // Sizes above the bus width are served as full beats
  assign size_clamped = (size > SIZE_MAX) ? SIZE_MAX : size;
  assign size_mask    = 4'((5'd1 << size_clamped) - 5'd1);
  assign wrap         = (burst == BURST_WRAP);

  // A legal wrap length is 2^n - 1, so the container mask needs no adder
  assign wrap_mask    = ({4'b0, len} << size_clamped) | {4'b0, size_mask};

endmodule
