// =============================================================================
// lx_optab_dly.sv : delay-code load and firmware access
// =============================================================================

module lx_optab_dly
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Load of a table's codes
    input  logic                           load_i,
    input  logic [POINT_W-1:0]             load_point_i,
    output logic [POINT_W-1:0]             code_point_o,
    input  logic [NUM_DLY-1:0][CODE_W-1:0] codes_i,
    output logic                           ca_done_o,
    output logic                           load_done_o,

    // Reload after a training window: the CA pair, then the other six codes
    input logic reload_ca_i,
    input logic reload_rest_i,

    // Firmware access
    input  logic                 fw_hold_i,
    input  logic                 fw_go_i,
    input  logic                 fw_write_i,
    input  logic [DLY_IDX_W-1:0] fw_idx_i,
    input  logic [   CODE_W-1:0] fw_wdata_i,
    output logic                 fw_busy_o,
    output logic [   CODE_W-1:0] fw_rdata_o,

    // PHY delay-code port
    output logic                 dly_req_o,
    output logic                 dly_we_o,
    output logic [DLY_IDX_W-1:0] dly_idx_o,
    output logic [   CODE_W-1:0] dly_wdata_o,
    input  logic                 dly_ack_i,
    input  logic [   CODE_W-1:0] dly_rdata_i
);

  typedef enum logic [1:0] {
    DLY_IDLE,
    DLY_LOAD,
    DLY_FW
  } dly_state_e;

  localparam logic [DLY_IDX_W-1:0] LAST_STEP = DLY_IDX_W'(NUM_DLY - 1);

  // The CA codes of both lanes are written first, so that the sequencer can
  // leave self-refresh at the new point while the data-lane codes follow
  localparam int NUM_CA = 2;
  localparam logic [DLY_IDX_W-1:0] CA_LAST_STEP = DLY_IDX_W'(NUM_CA - 1);
  localparam logic [DLY_IDX_W-1:0] REST_STEP = DLY_IDX_W'(NUM_CA);
  localparam logic [DLY_IDX_W-1:0] LOAD_ORDER[NUM_DLY] = '{
      DLY_IDX_W'(0),
      DLY_IDX_W'(4),
      DLY_IDX_W'(1),
      DLY_IDX_W'(2),
      DLY_IDX_W'(3),
      DLY_IDX_W'(5),
      DLY_IDX_W'(6),
      DLY_IDX_W'(7)
  };

  dly_state_e                 state;
  logic                       load_pending;
  logic                       ca_pending;
  logic                       rest_pending;
  logic                       ca_only;
  logic                       fw_pending;
  logic       [  POINT_W-1:0] code_point;
  logic                       req;
  logic                       we;
  logic       [DLY_IDX_W-1:0] idx;
  logic       [DLY_IDX_W-1:0] step;
  logic       [   CODE_W-1:0] wdata;
  logic       [   CODE_W-1:0] rdata;
  logic                       load_start;
  logic                       ca_start;
  logic                       rest_start;
  logic                       fw_start;
  logic                       ca_ack;
  logic                       last_ack;
  logic                       next_req;
  logic       [DLY_IDX_W-1:0] next_step;
  logic       [DLY_IDX_W-1:0] next_idx;
  logic       [   CODE_W-1:0] next_wdata;

  // The load wins over a waiting firmware access, never over one in flight.
  // A reload part starts at its own step and takes the point as a load does.
  assign load_start = (state == DLY_IDLE) && (load_i || load_pending);
  assign ca_start = (state == DLY_IDLE) && !load_start && (reload_ca_i || ca_pending);
  assign rest_start   = (state == DLY_IDLE) && !load_start && !ca_start &&
      (reload_rest_i || rest_pending);
  assign fw_start     = (state == DLY_IDLE) && !load_start && !ca_start && !rest_start &&
      fw_pending && !fw_hold_i;
  assign ca_ack = (state == DLY_LOAD) && dly_ack_i && (step == CA_LAST_STEP);
  assign last_ack = (state == DLY_LOAD) && dly_ack_i && (step == LAST_STEP);
  assign code_point_o = (load_i || reload_ca_i) ? load_point_i : code_point;

  // In the ack cycle the port already shows the next request, so the PHY
  // interface register can present it without a gap
  always_comb begin
    next_req   = req;
    next_step  = step;
    next_idx   = idx;
    next_wdata = wdata;
    if (dly_ack_i && state == DLY_LOAD) begin
      next_req   = !last_ack && !(ca_ack && ca_only);
      next_step  = step + 1'b1;
      next_idx   = LOAD_ORDER[next_step];
      next_wdata = codes_i[next_idx];
    end
    if (dly_ack_i && state == DLY_FW) begin
      next_req = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= DLY_IDLE;
      load_pending <= 1'b0;
      ca_pending   <= 1'b0;
      rest_pending <= 1'b0;
      ca_only      <= 1'b0;
      fw_pending   <= 1'b0;
      code_point   <= '0;
      req          <= 1'b0;
      we           <= 1'b0;
      idx          <= '0;
      step         <= '0;
      wdata        <= '0;
      rdata        <= '0;
    end else begin
      if (load_i || reload_ca_i) begin
        code_point <= load_point_i;
      end
      if (fw_go_i) begin
        fw_pending <= 1'b1;
      end

      // Request start
      if (load_start) begin
        state        <= DLY_LOAD;
        load_pending <= 1'b0;
        ca_only      <= 1'b0;
        req          <= 1'b1;
        we           <= 1'b1;
        step         <= '0;
        idx          <= LOAD_ORDER[0];
        wdata        <= codes_i[LOAD_ORDER[0]];
      end else if (load_i) begin
        load_pending <= 1'b1;
      end
      if (ca_start) begin
        state      <= DLY_LOAD;
        ca_pending <= 1'b0;
        ca_only    <= 1'b1;
        req        <= 1'b1;
        we         <= 1'b1;
        step       <= '0;
        idx        <= LOAD_ORDER[0];
        wdata      <= codes_i[LOAD_ORDER[0]];
      end else if (reload_ca_i) begin
        ca_pending <= 1'b1;
      end
      if (rest_start) begin
        state        <= DLY_LOAD;
        rest_pending <= 1'b0;
        ca_only      <= 1'b0;
        req          <= 1'b1;
        we           <= 1'b1;
        step         <= REST_STEP;
        idx          <= LOAD_ORDER[REST_STEP];
        wdata        <= codes_i[LOAD_ORDER[REST_STEP]];
      end else if (reload_rest_i) begin
        rest_pending <= 1'b1;
      end
      if (fw_start) begin
        state      <= DLY_FW;
        fw_pending <= 1'b0;
        req        <= 1'b1;
        we         <= fw_write_i;
        idx        <= fw_idx_i;
        wdata      <= fw_wdata_i;
      end

      // Acknowledge
      if (state == DLY_LOAD && dly_ack_i) begin
        req   <= next_req;
        step  <= next_step;
        idx   <= next_idx;
        wdata <= next_wdata;
        if (last_ack || (ca_ack && ca_only)) begin
          state <= DLY_IDLE;
        end
      end
      if (state == DLY_FW && dly_ack_i) begin
        state <= DLY_IDLE;
        req   <= 1'b0;
        if (!we) begin
          rdata <= dly_rdata_i;
        end
      end
    end
  end

  assign ca_done_o   = ca_ack;
  assign load_done_o = last_ack;
  assign fw_busy_o   = fw_pending || (state == DLY_FW);
  assign fw_rdata_o  = rdata;
  assign dly_req_o   = next_req;
  assign dly_we_o    = we;
  assign dly_idx_o   = next_idx;
  assign dly_wdata_o = next_wdata;

endmodule
