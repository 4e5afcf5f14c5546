// =============================================================================
// lx_fsc_cmd.sv : sequence command register and set-point descriptor
// =============================================================================

module lx_fsc_cmd
  import lx_pkg::*;
  import lx_fsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Next command, taken on load_i
    input logic                          load_i,
    input lx_fsc_kind_e                  kind_i,
    input logic         [LIST_IDX_W-1:0] index_i,
    input logic                          wr_sel_i,
    input logic                          op_sel_i,
    input logic                          op_now_i,

    // Sources of MR writes
    input lx_mr_pair_t [PRE_MR_MAX-1:0] pre_list_i,
    input lx_mr_pair_t [ SW_MR_MAX-1:0] sw_list_i,
    input logic        [      MR_W-1:0] sp_addr_i,
    input logic        [           2:0] sp_wr_bit_i,
    input logic        [           2:0] sp_op_bit_i,
    input logic                         fw_read_i,
    input logic        [      MR_W-1:0] fw_addr_i,
    input logic        [      MR_W-1:0] fw_data_i,

    // Slot arbiter
    input  logic               drained_i,
    output logic               cmd_req_o,
    output lx_cmd_e            cmd_o,
    output logic    [MR_W-1:0] cmd_mr_addr_o,
    output logic    [MR_W-1:0] cmd_mr_data_o,
    output logic               cmd_switch_o,
    input  logic               cmd_ack_i,
    output logic               acked_o,

    // Value of the last MRW issued to the descriptor, select bits included
    output logic [MR_W-1:0] desc_sent_o
);

  function automatic logic [MR_W-1:0] with_selects(logic [MR_W-1:0] value, logic [2:0] wr_bit,
                                                   logic [2:0] op_bit, logic wr, logic op);
    logic [MR_W-1:0] result;
    result         = value;
    result[wr_bit] = wr;
    result[op_bit] = op;
    return result;
  endfunction

  logic               req;
  lx_cmd_e            cmd;
  logic    [MR_W-1:0] addr;
  logic    [MR_W-1:0] raw;
  logic    [MR_W-1:0] data;
  logic               switch;
  logic    [MR_W-1:0] desc_value;
  logic    [MR_W-1:0] desc_next;
  logic    [MR_W-1:0] desc_sent;
  logic               replay;
  logic               next_req;
  lx_cmd_e            next_cmd;
  logic    [MR_W-1:0] next_addr;
  logic    [MR_W-1:0] next_raw;
  logic               acked;

  // ---------------------------------------------------------------------------
  // Next command
  // ---------------------------------------------------------------------------
  always_comb begin
    next_req  = kind_i != KIND_NONE;
    next_cmd  = CMD_MRW;
    next_addr = sp_addr_i;
    next_raw  = desc_next;
    case (kind_i)
      KIND_NONE:     next_cmd = CMD_NOP;
      KIND_PREA:     next_cmd = CMD_PREA;
      KIND_SRE:      next_cmd = CMD_SRE;
      KIND_PDE:      next_cmd = CMD_PDE;
      KIND_PDX:      next_cmd = CMD_PDX;
      KIND_SRX:      next_cmd = CMD_SRX;
      KIND_DESC:     next_cmd = CMD_MRW;
      KIND_PRE_LIST: {next_addr, next_raw} = pre_list_i[index_i];
      KIND_SW_LIST:  {next_addr, next_raw} = sw_list_i[index_i[SW_IDX_W-1:0]];
      KIND_FIRMWARE: begin
        next_cmd  = fw_read_i ? CMD_MRR : CMD_MRW;
        next_addr = fw_addr_i;
        next_raw  = fw_data_i;
      end
      KIND_REPLAY:   next_raw = desc_sent;
      default:       next_cmd = CMD_NOP;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Command register
  // ---------------------------------------------------------------------------
  // The descriptor keeps the last value written to its register, before the
  // select bits are replaced. A descriptor write that follows a list entry to
  // the same register takes the entry's value in the cycle of its acknowledge.
  assign desc_next = (acked && cmd == CMD_MRW && addr == sp_addr_i) ? raw : desc_value;

  // A replay sends the value last sent, so it keeps the selects it carried
  assign replay    = kind_i == KIND_REPLAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req        <= 1'b0;
      cmd        <= CMD_NOP;
      addr       <= '0;
      raw        <= '0;
      data       <= '0;
      switch     <= 1'b0;
      desc_value <= '0;
      desc_sent  <= '0;
    end else begin
      desc_value <= desc_next;
      if (acked && cmd == CMD_MRW && addr == sp_addr_i) desc_sent <= data;
      if (load_i) begin
        req <= next_req;
        cmd <= next_cmd;
        addr <= next_addr;
        raw <= next_raw;
        data <= (next_cmd == CMD_MRW && next_addr == sp_addr_i && !replay) ? with_selects(
            next_raw, sp_wr_bit_i, sp_op_bit_i, wr_sel_i, op_sel_i
        ) : next_raw;
        switch <= next_cmd == CMD_MRW && next_addr == sp_addr_i && !replay && op_sel_i != op_now_i;
      end
    end
  end

  // SRE is withheld whenever the drain flags drop, so self-refresh is never
  // entered with work in flight even if a unit reports late
  assign cmd_req_o     = req && ((cmd != CMD_SRE) || drained_i);
  assign acked         = cmd_req_o && cmd_ack_i;
  assign acked_o       = acked;
  assign cmd_o         = cmd;
  assign cmd_mr_addr_o = addr;
  assign cmd_mr_data_o = data;
  assign cmd_switch_o  = switch;
  assign desc_sent_o   = desc_sent;

endmodule
