// =============================================================================
// lx_fsc_hs.sv : four-phase handshake with timeout
// =============================================================================

module lx_fsc_hs
  import lx_pkg::*;
#(
    parameter int WIDTH   = 8,
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Sequencer side
    input  logic [  WIDTH-1:0] code_i,
    input  logic [TIMER_W-1:0] timeout_i,
    input  logic               start_i,
    output logic               ready_o,
    output logic               ack_o,
    output logic               nack_o,
    output logic               expire_o,
    output logic               late_ack_o,
    output logic               late_none_o,

    // Device side, answers already synchronized
    output logic             req_o,
    output logic [WIDTH-1:0] code_o,
    input  logic             ack_i,
    input  logic             nack_i
);

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_REQ,
    HS_LATE,
    HS_RELEASE
  } hs_state_e;

  hs_state_e               state;
  logic                    req;
  logic      [TIMER_W-1:0] timer;
  logic                    timer_on;
  logic                    expired;
  logic      [  WIDTH-1:0] code;

  // A timeout of zero waits without limit
  assign expired = timer_on && (timer == '0);
  assign ready_o = (state == HS_IDLE) && !ack_i && !nack_i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= HS_IDLE;
      req      <= 1'b0;
      timer    <= '0;
      timer_on <= 1'b0;
      code     <= '0;
    end else begin
      if (timer_on && timer != '0) begin
        timer <= timer - 1'b1;
      end
      case (state)
        HS_IDLE: begin
          if (start_i && ready_o) begin
            state    <= HS_REQ;
            req      <= 1'b1;
            code     <= code_i;
            timer    <= timeout_i;
            timer_on <= timeout_i != '0;
          end
        end

        // An answer in the expiry cycle still counts as in time
        HS_REQ: begin
          if (ack_i || nack_i) begin
            state    <= HS_RELEASE;
            req      <= 1'b0;
            timer_on <= 1'b0;
          end else if (expired) begin
            state <= HS_LATE;
            req   <= 1'b0;
            timer <= timeout_i;
          end
        end

        // Request withdrawn, an answer is still taken
        HS_LATE: begin
          if (ack_i || nack_i || expired) begin
            state    <= HS_RELEASE;
            timer_on <= 1'b0;
          end
        end

        HS_RELEASE: begin
          if (!ack_i && !nack_i) begin
            state <= HS_IDLE;
          end
        end

        default: state <= HS_IDLE;
      endcase
    end
  end

  // The request goes straight from a flop to an asynchronous device
  assign req_o       = req;
  assign code_o      = code;
  assign ack_o       = (state == HS_REQ) && ack_i;
  assign nack_o      = (state == HS_REQ) && !ack_i && nack_i;
  assign expire_o    = (state == HS_REQ) && !ack_i && !nack_i && expired;
  assign late_ack_o  = (state == HS_LATE) && ack_i;
  assign late_none_o = (state == HS_LATE) && !ack_i && (nack_i || expired);

endmodule
