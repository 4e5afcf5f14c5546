// =============================================================================
// lx_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module lx_ram_1r1w #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 128,
    parameter int LANE_W = WIDTH,

    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LANES  = WIDTH / LANE_W
) (
    input logic clk,

    // Write port, one enable per lane
    input logic [ LANES-1:0] wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,

    // Read port, data registered
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int FLOP_BITS_MAX = 4096;

  logic [WIDTH-1:0] bit_en;

  for (genvar i = 0; i < WIDTH; i++) begin : g_bit_en
    assign bit_en[i] = wr_en[i/LANE_W];
  end

  if (DEPTH == MACRO_DEPTH && WIDTH == 2 * MACRO_WIDTH) begin : g_macro

    // ---------------------------------------------------------------------------
    // Two register-file macros side by side
    // ---------------------------------------------------------------------------
    for (genvar m = 0; m < 2; m++) begin : g_half
      fakeregfile_64x64 u_regfile (
          .wclk     (clk),
          .wen_in   (|wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (bit_en[m*MACRO_WIDTH+:MACRO_WIDTH]),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data[m*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

  end else if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // ---------------------------------------------------------------------------
    // Flop array
    // ---------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      for (int i = 0; i < WIDTH; i++) begin
        if (bit_en[i]) mem_q[wr_addr][i] <= wr_data[i];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data_q <= mem_q[rd_addr];
    end

    assign rd_data = rd_data_q;

  end else begin : g_unsupported
    $error("lx_ram_1r1w: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
