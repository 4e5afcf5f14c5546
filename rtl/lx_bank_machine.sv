// =============================================================================
// lx_bank_machine.sv : open row, idle timer and proposal of one bank
// =============================================================================

module lx_bank_machine
  import lx_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic clk,
    input logic rst_n,

    // Registered candidate of this bank
    input logic     cand_valid,
    input lx_cand_t best,
    input logic     row_hit_pending,

    // Column commands decided in the last two cycles
    input logic [1:0]             recent_valid,
    input logic [1:0][QIDX_W-1:0] recent_qidx,

    input logic [15:0] page_idle,

    // Reasons to close the row, and the ACT block
    input logic close_urgent,
    input logic close_seq,
    input logic close_refresh,
    input logic close_power,
    input logic hold_act,

    // Commands decided for this bank
    input logic                 issue_act,
    input logic                 issue_col,
    input logic                 issue_close,
    input logic [ROW_MAX_W-1:0] issue_row,

    output logic                 open,
    output logic [ROW_MAX_W-1:0] open_row,

    // Proposal
    output logic                 want_long,
    output logic                 want_pre,
    output lx_cmd_t              long_cmd,
    output logic    [QIDX_W-1:0] long_qidx,
    output logic    [       5:0] pre_reason
);

  localparam logic [3:0] COL_LOW_ZERO = 4'b0000;

  // PRE reasons, most urgent first
  localparam int WHY_URGENT = 5;
  localparam int WHY_SEQ = 4;
  localparam int WHY_CAND = 3;
  localparam int WHY_REFRESH = 2;
  localparam int WHY_IDLE = 1;
  localparam int WHY_POWER = 0;

  localparam int RANK_URGENT = 4;
  localparam int RANK_AGED = 3;

  // ---------------------------------------------------------------------------
  // Row state and idle time
  // ---------------------------------------------------------------------------
  logic [15:0] idle_count;
  logic        idle_expired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open       <= 1'b0;
      open_row   <= '0;
      idle_count <= '0;
    end else begin
      if (issue_act) begin
        open     <= 1'b1;
        open_row <= issue_row;
      end else if (issue_close) begin
        open <= 1'b0;
      end

      if (!open || issue_act || issue_col) idle_count <= '0;
      else if (idle_count != '1) idle_count <= idle_count + 16'd1;
    end
  end

  assign idle_expired = (page_idle != '0) && (idle_count >= page_idle);

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------
  // A candidate whose column command was decided in the last two cycles is a
  // stale copy from the scheduler pipeline and is ignored.
  logic cand_ok;
  logic row_hit;
  logic close_for_cand;

  assign cand_ok = cand_valid
                   && !(recent_valid[0] && recent_qidx[0] == best.qidx)
                   && !(recent_valid[1] && recent_qidx[1] == best.qidx);

  assign row_hit = open_row == best.row;

  // A miss closes the row early once no queued entry hits it. An urgent or
  // aged candidate closes it anyway, so no entry waits on row hits that are
  // not eligible.
  assign close_for_cand = cand_ok && !row_hit
                          && (!row_hit_pending || best.rank[RANK_URGENT] || best.rank[RANK_AGED]);

  // ---------------------------------------------------------------------------
  // Proposal
  // ---------------------------------------------------------------------------
  always_comb begin
    want_long     = 1'b0;
    want_pre      = 1'b0;
    pre_reason    = '0;

    long_cmd      = '0;
    long_cmd.bank = BANK_W'(BANK);
    long_qidx     = best.qidx;

    if (open) begin
      if (close_urgent) begin
        want_pre               = 1'b1;
        pre_reason[WHY_URGENT] = 1'b1;
      end else if (close_seq) begin
        want_pre            = 1'b1;
        pre_reason[WHY_SEQ] = 1'b1;
      end else if (cand_ok && row_hit) begin
        want_long       = 1'b1;
        long_cmd.cmd    = best.write ? CMD_WR : CMD_RD;
        long_cmd.addr   = ROW_MAX_W'({best.ccol, COL_LOW_ZERO});
        long_cmd.bl32   = best.bl32;
        long_cmd.masked = best.masked;
        long_cmd.port   = best.port;
        long_cmd.slot   = best.slot;
      end else if (close_for_cand) begin
        want_pre             = 1'b1;
        pre_reason[WHY_CAND] = 1'b1;
      end else if (close_refresh) begin
        want_pre                = 1'b1;
        pre_reason[WHY_REFRESH] = 1'b1;
      end else if (idle_expired) begin
        want_pre             = 1'b1;
        pre_reason[WHY_IDLE] = 1'b1;
      end else if (close_power) begin
        want_pre              = 1'b1;
        pre_reason[WHY_POWER] = 1'b1;
      end
    end else if (cand_ok && !hold_act) begin
      want_long     = 1'b1;
      long_cmd.cmd  = CMD_ACT;
      long_cmd.addr = best.row;
    end
  end

endmodule
