// =============================================================================
// lx_fsc_pwr.sv : PMIC and clock-controller handshakes
// =============================================================================

module lx_fsc_pwr
  import lx_pkg::*;
#(
    parameter int TIMER_W = 20
) (
    input logic clk,
    input logic rst_n,

    // Step control
    input  logic               pmic_i,
    input  logic               run_i,
    input  logic               next_i,
    input  logic               undo_i,
    input  logic [        7:0] new_pmic_i,
    input  logic [        7:0] new_clk_i,
    input  logic [        7:0] old_pmic_i,
    input  logic [        7:0] old_clk_i,
    input  logic               clk_allow_i,
    input  logic [TIMER_W-1:0] timeout_i,
    output logic               ack_o,
    output logic               nack_o,
    output logic               expire_o,
    output logic               late_ack_o,
    output logic               late_none_o,

    // Devices, answers already synchronized
    output logic       pmic_req_o,
    output logic [7:0] pmic_vsel_o,
    input  logic       pmic_ack_i,
    input  logic       pmic_nack_i,
    output logic       clkc_req_o,
    output logic [7:0] clkc_sel_o,
    input  logic       clkc_ack_i,
    input  logic       clkc_nack_i
);

  localparam int DEVICE_CODE_W = 8;

  logic started;
  logic start;
  logic pmic_ready;
  logic pmic_ack;
  logic pmic_nack;
  logic pmic_expire;
  logic pmic_late_ack;
  logic pmic_late_none;
  logic clkc_ready;
  logic clkc_ack;
  logic clkc_nack;
  logic clkc_expire;
  logic clkc_late_ack;
  logic clkc_late_none;

  // One request per step. A clock request also waits for the DRAM's CKE gaps.
  assign start = run_i && !started && (pmic_i ? pmic_ready : (clkc_ready && clk_allow_i));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (!run_i || next_i) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  lx_fsc_hs #(
      .WIDTH  (DEVICE_CODE_W),
      .TIMER_W(TIMER_W)
  ) u_pmic (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_i     (undo_i ? old_pmic_i : new_pmic_i),
      .timeout_i  (timeout_i),
      .start_i    (start && pmic_i),
      .ready_o    (pmic_ready),
      .ack_o      (pmic_ack),
      .nack_o     (pmic_nack),
      .expire_o   (pmic_expire),
      .late_ack_o (pmic_late_ack),
      .late_none_o(pmic_late_none),
      .req_o      (pmic_req_o),
      .code_o     (pmic_vsel_o),
      .ack_i      (pmic_ack_i),
      .nack_i     (pmic_nack_i)
  );

  lx_fsc_hs #(
      .WIDTH  (DEVICE_CODE_W),
      .TIMER_W(TIMER_W)
  ) u_clkc (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_i     (undo_i ? old_clk_i : new_clk_i),
      .timeout_i  (timeout_i),
      .start_i    (start && !pmic_i),
      .ready_o    (clkc_ready),
      .ack_o      (clkc_ack),
      .nack_o     (clkc_nack),
      .expire_o   (clkc_expire),
      .late_ack_o (clkc_late_ack),
      .late_none_o(clkc_late_none),
      .req_o      (clkc_req_o),
      .code_o     (clkc_sel_o),
      .ack_i      (clkc_ack_i),
      .nack_i     (clkc_nack_i)
  );

  assign ack_o       = pmic_i ? pmic_ack : clkc_ack;
  assign nack_o      = pmic_i ? pmic_nack : clkc_nack;
  assign expire_o    = pmic_i ? pmic_expire : clkc_expire;
  assign late_ack_o  = pmic_i ? pmic_late_ack : clkc_late_ack;
  assign late_none_o = pmic_i ? pmic_late_none : clkc_late_none;

endmodule
