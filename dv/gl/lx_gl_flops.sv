// =============================================================================
// lx_gl_flops.sv : plain flop models missing from the platform's set
// =============================================================================

// The platform's flop models for Verilator cover the inverting flops only,
// while synthesis also places the non-inverting DFFHQx4.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
