// =============================================================================
// lx_chk_arm.sv : checker reset, armed after a seen reset
// =============================================================================
module lx_chk_arm (
    input  logic clk,
    input  logic unit_rst_n,
    output logic rst_n
);

  // The unit's reset flop starts random, so a single low sample proves
  // nothing. Checking starts once it has been low at two edges in a row.
  logic low_seen = 1'b0;
  logic armed = 1'b0;

  always @(posedge clk) begin
    low_seen <= !unit_rst_n;
    if (!unit_rst_n && low_seen) armed <= 1'b1;
  end

  assign rst_n = unit_rst_n && armed;

endmodule
