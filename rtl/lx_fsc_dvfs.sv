// =============================================================================
// lx_fsc_dvfs.sv : DVFS request handshake and rejection
// =============================================================================

module lx_fsc_dvfs
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Synchronized request
    input  logic               req_i,
    input  logic [POINT_W-1:0] point_i,
    output logic               ack_o,
    output logic [        5:0] status_o,

    // Sequencer side
    input  logic                          follower_i,
    input  logic                          fatal_i,
    input  logic                          init_done_i,
    output logic                          pending_o,
    output logic            [POINT_W-1:0] point_o,
    input  logic                          take_i,
    input  logic                          respond_i,
    input  lx_dvfs_result_e               result_i,
    input  lx_cause_e                     cause_i,
    output logic                          reject_o,
    output lx_cause_e                     reject_cause_o
);

  typedef enum logic [2:0] {
    DV_IDLE,
    DV_SAMPLE,
    DV_WAIT,
    DV_BUSY,
    DV_ACK
  } dv_state_e;

  dv_state_e               state;
  logic      [POINT_W-1:0] point;
  logic                    ack;
  logic      [        5:0] status;
  logic                    reject;
  lx_cause_e               reject_cause;

  always_comb begin
    reject       = 1'b1;
    reject_cause = CAUSE_NONE;
    if (follower_i) begin
      reject_cause = CAUSE_FOLLOWER;
    end else if (fatal_i) begin
      reject_cause = CAUSE_FATAL;
    end else if (!init_done_i) begin
      reject_cause = CAUSE_UNINIT;
    end else begin
      reject = 1'b0;
    end
  end

  // The point is taken a cycle after the request, so both synchronizers have
  // settled even when they resolved a cycle apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= DV_IDLE;
      point  <= '0;
      ack    <= 1'b0;
      status <= '0;
    end else begin
      case (state)
        DV_IDLE: begin
          if (req_i) begin
            state <= DV_SAMPLE;
          end
        end

        DV_SAMPLE: begin
          point <= point_i;
          if (reject) begin
            state  <= DV_ACK;
            ack    <= 1'b1;
            status <= {reject_cause, DVFS_REJECTED};
          end else begin
            state <= take_i ? DV_BUSY : DV_WAIT;
          end
        end

        DV_WAIT: begin
          if (take_i) begin
            state <= DV_BUSY;
          end
        end

        DV_BUSY: begin
          if (respond_i) begin
            state  <= DV_ACK;
            ack    <= 1'b1;
            status <= {cause_i, result_i};
          end
        end

        DV_ACK: begin
          if (!req_i) begin
            state  <= DV_IDLE;
            ack    <= 1'b0;
            status <= '0;
          end
        end

        default: state <= DV_IDLE;
      endcase
    end
  end

  assign ack_o          = ack;
  assign status_o       = status;
  assign pending_o      = ((state == DV_SAMPLE) && !reject) || (state == DV_WAIT);
  assign point_o        = (state == DV_SAMPLE) ? point_i : point;
  assign reject_o       = (state == DV_SAMPLE) && reject;
  assign reject_cause_o = reject_cause;

endmodule
