// =============================================================================
// fsc_device.sv : PMIC or clock-controller model
// =============================================================================

module fsc_device (
    input  logic       clk,
    input  logic       req,
    input  logic [7:0] code,
    output logic       ack,
    output logic       nack
);

  typedef enum int {
    ANSWER_ACK,
    ANSWER_NACK,
    ANSWER_NONE
  } answer_e;

  typedef enum int {
    DEV_IDLE,
    DEV_WAIT,
    DEV_ANSWER,
    DEV_SILENT
  } dev_state_e;

  // ---------------------------------------------------------------------------
  // Knobs and observations
  // ---------------------------------------------------------------------------
  answer_e           answers           [$];
  int unsigned       delays            [$];
  int unsigned       default_delay = 6;
  string             name = "device";
  logic        [7:0] value = '0;
  string             log               [$];
  longint            intervals = 0;
  int                errors = 0;

  // ---------------------------------------------------------------------------
  // Four-phase responder, not reset by the controller
  // ---------------------------------------------------------------------------
  dev_state_e        state = DEV_IDLE;
  answer_e           answer;
  int unsigned       wait_left;
  logic              req_q = 1'b0;

  initial begin
    ack  = 1'b0;
    nack = 1'b0;
  end

  // Acknowledge or nack, held until the request falls
  task automatic give_answer();
    if (answer == ANSWER_ACK) begin
      ack   <= 1'b1;
      value <= code;
    end else begin
      nack <= 1'b1;
    end
    state <= DEV_ANSWER;
  endtask

  always @(posedge clk) begin
    req_q <= req;
    if (req && !req_q) log.push_back($sformatf("%s %02h", name, code));
    if (ack || nack) begin
      if (req && !req_q) begin
        errors++;
        $display("ERROR %0t %s: request raised while answering", $time, name);
      end
    end
    case (state)
      // A delay of zero answers at the first edge that sees the request
      DEV_IDLE: begin
        if (req && !ack && !nack) begin
          answer    = (answers.size() != 0) ? answers.pop_front() : ANSWER_ACK;
          wait_left = (delays.size() != 0) ? delays.pop_front() : default_delay;
          if (answer == ANSWER_NONE) begin
            state <= DEV_SILENT;
          end else if (wait_left == 0) begin
            intervals++;
            give_answer();
          end else begin
            state <= DEV_WAIT;
          end
        end
      end

      // The device commits only while it still sees the request
      DEV_WAIT: begin
        intervals++;
        if (wait_left > 1) begin
          wait_left--;
        end else if (req) begin
          give_answer();
        end else begin
          state <= DEV_IDLE;
        end
      end

      DEV_ANSWER: begin
        if (!req) begin
          ack   <= 1'b0;
          nack  <= 1'b0;
          state <= DEV_IDLE;
        end
      end

      DEV_SILENT: begin
        if (!req) state <= DEV_IDLE;
      end

      default: state <= DEV_IDLE;
    endcase
  end

endmodule
