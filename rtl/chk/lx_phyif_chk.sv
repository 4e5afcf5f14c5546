// =============================================================================
// lx_phyif_chk.sv : PHY data path and delay-code port assertions
// =============================================================================

module lx_phyif_chk
  import lx_pkg::*;
#(
    parameter int WL_MIN  = 4,
    parameter int WL_MAX  = 61,
    parameter int TAG_AW  = 6,
    parameter int MARK_AW = 2
) (
    input logic clk,
    input logic unit_rst_n,

    input lx_cmd_t [NUM_PHASES-1:0] slot,
    input logic    [     TIM_W-1:0] wl,

    input logic [NUM_PHASES-1:0][             3:0] phy_cmd,
    input logic [NUM_PHASES-1:0]                   phy_cmd_bl32,
    input logic [NUM_PHASES-1:0]                   phy_cmd_masked,
    input logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    input logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,

    input logic [NUM_PORTS-1:0] wbuf_en,
    input logic [NUM_PORTS-1:0] wbuf_release,
    input logic [   SLOT_W-1:0] wbuf_slot,
    input logic [   BEAT_W-1:0] wbuf_beat,

    input logic                  rret_valid,
    input logic [    PORT_W-1:0] rret_port,
    input logic [    SLOT_W-1:0] rret_slot,
    input logic [    BEAT_W-1:0] rret_beat,
    input logic [AXI_DATA_W-1:0] rret_data,
    input logic                  rret_err,
    input logic                  rret_last,
    input logic                  mrr_valid,
    input logic                  phy_busy,

    input logic             tag_push,
    input logic             tag_fill,
    input logic             tag_empty,
    input logic [ TAG_AW:0] tag_wr,
    input logic [ TAG_AW:0] tag_rd,
    input logic             mark_push,
    input logic [MARK_AW:0] mark_wr,
    input logic [MARK_AW:0] mark_rd,
    input logic             job_start,
    input logic             job_busy,

    input logic                 dly_req,
    input logic                 dly_we,
    input logic [DLY_IDX_W-1:0] dly_idx,
    input logic [   CODE_W-1:0] dly_wdata,
    input logic                 dly_ack,
    input logic                 phy_dly_req,
    input logic                 phy_dly_we,
    input logic [DLY_IDX_W-1:0] phy_dly_idx,
    input logic [   CODE_W-1:0] phy_dly_wdata,
    input logic                 phy_dly_ack
);

  // Checker reset
  logic rst_n;

  lx_chk_arm u_arm (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int WINDOW = 128;
  localparam int JOB_DEPTH = 32;
  localparam int JOB_AW = $clog2(JOB_DEPTH);
  localparam int CNT_W = 8;
  localparam logic [PORT_W-1:0] PORT_LIMIT = PORT_W'(unsigned'(NUM_PORTS));

  // ---------------------------------------------------------------------------
  // Write-data enables from the pins
  // ---------------------------------------------------------------------------
  // Bit k of the window is phase k counted from phase 0 of this cycle.
  logic [WINDOW-1:0] expect_en_q;
  logic [WINDOW-1:0] expect_mask_q;
  logic [WINDOW-1:0] issued_en;
  logic [WINDOW-1:0] issued_mask;

  always_comb begin
    issued_en   = '0;
    issued_mask = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (phy_cmd[p] == CMD_WR) begin
        for (int k = 0; k < 16; k++) begin
          if (k < (phy_cmd_bl32[p] ? 16 : 8)) begin
            issued_en[8+p+int'(wl)+k]   = 1'b1;
            issued_mask[8+p+int'(wl)+k] = phy_cmd_masked[p];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_en_q   <= '0;
      expect_mask_q <= '0;
    end else begin
      expect_en_q   <= (expect_en_q | issued_en) >> NUM_PHASES;
      expect_mask_q <= (expect_mask_q | issued_mask) >> NUM_PHASES;
    end
  end

  logic [NUM_PHASES-1:0] unmasked_nonzero;

  always_comb begin
    for (int i = 0; i < NUM_PHASES; i++) begin
      unmasked_nonzero[i] = expect_en_q[i] && !expect_mask_q[i] && (phy_wrdata_mask[i] != '0);
    end
  end

  a_wrdata_en :
  assert property (@(posedge clk) disable iff (!rst_n) phy_wrdata_en == expect_en_q[NUM_PHASES-1:0])
  else $error("phy_wrdata_en %b, expected %b", phy_wrdata_en, expect_en_q[NUM_PHASES-1:0]);

  a_wrdata_mask_zero :
  assert property (@(posedge clk) disable iff (!rst_n) unmasked_nonzero == '0)
  else $error("mask bits set on an unmasked write");

  a_wrdata_bus :
  assert property (@(posedge clk) disable iff (!rst_n) (expect_en_q & issued_en) == '0)
  else $error("two writes drive the same data phase");

  a_wl_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot[0].cmd == CMD_WR || slot[1].cmd == CMD_WR || slot[2].cmd == CMD_WR
       || slot[3].cmd == CMD_WR) |-> (int'(wl) >= WL_MIN) && (int'(wl) <= WL_MAX))
  else $error("WL %0d outside the write delay line", wl);

  a_job_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_busy)
  else $error("write-buffer read of a new WR before the last one finished");

  // ---------------------------------------------------------------------------
  // Write-buffer reads against the WR order
  // ---------------------------------------------------------------------------
  logic [PORT_W-1:0] job_port   [JOB_DEPTH];
  logic [SLOT_W-1:0] job_slot   [JOB_DEPTH];
  logic [BEAT_W-1:0] job_first  [JOB_DEPTH];
  logic [BEAT_W-1:0] job_last   [JOB_DEPTH];
  logic [  JOB_AW:0] job_wr_q;
  logic [  JOB_AW:0] job_rd_q;
  logic [BEAT_W-1:0] job_done_q;
  logic              wr_seen;
  logic [PORT_W-1:0] wr_port;
  logic [SLOT_W-1:0] wr_slot;
  logic [BEAT_W-1:0] wr_first;
  logic [BEAT_W-1:0] wr_last;
  logic [PORT_W-1:0] head_port;
  logic [SLOT_W-1:0] head_slot;
  logic [BEAT_W-1:0] head_first;
  logic [BEAT_W-1:0] head_last;
  logic              head_valid;
  logic              read_any;
  logic              read_ok;
  logic              read_last;

  always_comb begin
    wr_seen  = 1'b0;
    wr_port  = '0;
    wr_slot  = '0;
    wr_first = '0;
    wr_last  = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (slot[p].cmd == CMD_WR) begin
        wr_seen  = 1'b1;
        wr_port  = slot[p].port;
        wr_slot  = slot[p].slot;
        wr_first = slot[p].bl32 ? 2'd0 : {slot[p].addr[4], 1'b0};
        wr_last  = slot[p].bl32 ? 2'd3 : {slot[p].addr[4], 1'b1};
      end
    end
  end

  always_comb begin
    head_valid = (job_wr_q != job_rd_q) || wr_seen;
    if (job_wr_q != job_rd_q) begin
      head_port  = job_port[job_rd_q[JOB_AW-1:0]];
      head_slot  = job_slot[job_rd_q[JOB_AW-1:0]];
      head_first = job_first[job_rd_q[JOB_AW-1:0]];
      head_last  = job_last[job_rd_q[JOB_AW-1:0]];
    end else begin
      head_port  = wr_port;
      head_slot  = wr_slot;
      head_first = wr_first;
      head_last  = wr_last;
    end
    read_any = wbuf_en != '0;
    read_last = head_first + job_done_q == head_last;
    read_ok = head_valid && ($countones(wbuf_en) == 1) && wbuf_en[head_port] &&
        (wbuf_slot == head_slot) && (wbuf_beat == head_first + job_done_q) &&
        (wbuf_release == (read_last ? wbuf_en : '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr_q   <= '0;
      job_rd_q   <= '0;
      job_done_q <= '0;
    end else begin
      if (wr_seen) begin
        job_port[job_wr_q[JOB_AW-1:0]]  <= wr_port;
        job_slot[job_wr_q[JOB_AW-1:0]]  <= wr_slot;
        job_first[job_wr_q[JOB_AW-1:0]] <= wr_first;
        job_last[job_wr_q[JOB_AW-1:0]]  <= wr_last;
        job_wr_q                        <= job_wr_q + 1'b1;
      end
      if (read_any && read_last) begin
        job_rd_q   <= job_rd_q + 1'b1;
        job_done_q <= '0;
      end else if (read_any) begin
        job_done_q <= job_done_q + 1'b1;
      end
    end
  end

  a_wbuf_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_any |-> read_ok)
  else $error("write-buffer read or release out of order");

  a_wbuf_release :
  assert property (@(posedge clk) disable iff (!rst_n) (wbuf_release & ~wbuf_en) == '0)
  else $error("write-buffer release without a read");

  a_wbuf_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phy_busy |-> (job_wr_q == job_rd_q) && (job_done_q == '0))
  else $error("write data still owed while not busy");

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  logic [     NUM_PORTS-1:0][NUM_SLOTS-1:0][BEATS_PER_SLOT-1:0] owed_q;
  logic [         CNT_W-1:0]                                    mrr_owed_q;
  logic                                                         rd_seen;
  logic                                                         mrr_seen;
  logic [        PORT_W-1:0]                                    rd_port;
  logic [        SLOT_W-1:0]                                    rd_slot;
  logic [BEATS_PER_SLOT-1:0]                                    rd_beats;
  logic [BEATS_PER_SLOT-1:0]                                    slot_owed;
  logic                                                         retire_ok;

  always_comb begin
    rd_seen  = 1'b0;
    mrr_seen = 1'b0;
    rd_port  = '0;
    rd_slot  = '0;
    rd_beats = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      if (slot[p].cmd == CMD_RD) begin
        rd_seen  = 1'b1;
        rd_port  = slot[p].port;
        rd_slot  = slot[p].slot;
        rd_beats = slot[p].bl32 ? 4'b1111 : (slot[p].addr[4] ? 4'b1100 : 4'b0011);
      end
      if (slot[p].cmd == CMD_MRR) mrr_seen = 1'b1;
    end
    slot_owed = owed_q[rret_port][rret_slot];
    retire_ok = (rret_port < PORT_LIMIT) && slot_owed[rret_beat]
        && (rret_last == ((slot_owed & ~(4'b0001 << rret_beat)) == '0))
        && (!rret_err || rret_data == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q     <= '0;
      mrr_owed_q <= '0;
    end else begin
      if (rret_valid && rret_port < PORT_LIMIT) begin
        owed_q[rret_port][rret_slot][rret_beat] <= 1'b0;
      end
      if (rd_seen) owed_q[rd_port][rd_slot] <= rd_beats;
      mrr_owed_q <= mrr_owed_q + CNT_W'(mrr_seen) - CNT_W'(mrr_valid);
    end
  end

  a_read_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_seen |-> owed_q[rd_port][rd_slot] == '0)
  else $error("read issued to a slot that still owes beats");

  a_read_retire :
  assert property (@(posedge clk) disable iff (!rst_n) rret_valid |-> retire_ok)
  else
    $error(
        "read beat port %0d slot %0d beat %0d not owed, or wrong last",
        rret_port,
        rret_slot,
        rret_beat
    );

  a_mrr_retire :
  assert property (@(posedge clk) disable iff (!rst_n) mrr_valid |-> mrr_owed_q != '0)
  else $error("MRR data with no MRR outstanding");

  a_read_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      !phy_busy |-> (owed_q == '0) && (mrr_owed_q == '0))
  else $error("read tag outstanding while not busy");

  logic tag_full;

  assign tag_full = (tag_wr[TAG_AW] != tag_rd[TAG_AW])
      && (tag_wr[TAG_AW-1:0] == tag_rd[TAG_AW-1:0]);

  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_push && tag_full))
  else $error("read tag queue overflow");

  a_tag_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_fill && tag_empty))
  else $error("read tag queue underflow");

  logic mark_full;

  assign mark_full = (mark_wr[MARK_AW] != mark_rd[MARK_AW])
      && (mark_wr[MARK_AW-1:0] == mark_rd[MARK_AW-1:0]);

  a_mark_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(mark_push && mark_full))
  else $error("missing-burst queue overflow");

  // ---------------------------------------------------------------------------
  // Delay-code port
  // ---------------------------------------------------------------------------
  a_dly_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dly_req && !dly_ack |=> dly_ack || (dly_req && $stable(
      dly_we
  ) && $stable(
      dly_idx
  ) && $stable(
      dly_wdata
  )))
  else $error("delay-code request changed before ack");

  a_phy_dly_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_dly_req && !phy_dly_ack |=> phy_dly_req && $stable(
      phy_dly_we
  ) && $stable(
      phy_dly_idx
  ) && $stable(
      phy_dly_wdata
  ))
  else $error("PHY delay-code request changed before ack");

  a_phy_dly_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_dly_req && !phy_dly_ack |-> dly_req && (phy_dly_we == dly_we) && (phy_dly_idx == dly_idx)
      && (phy_dly_wdata == dly_wdata))
  else $error("PHY delay-code request differs from the requester");

  a_phy_dly_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      phy_dly_req && phy_dly_ack |=> (phy_dly_req == $past(
      dly_req
  )) && (!phy_dly_req || ((phy_dly_we == $past(
      dly_we
  )) && (phy_dly_idx == $past(
      dly_idx
  )) && (phy_dly_wdata == $past(
      dly_wdata
  )))))
  else $error("PHY delay-code register did not take the next request after an ack");

  a_phy_dly_ack :
  assert property (@(posedge clk) disable iff (!rst_n) phy_dly_ack |-> phy_dly_req)
  else $error("PHY delay-code ack without a request");

endmodule

bind lx_phyif lx_phyif_chk u_lx_phyif_chk (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .slot           (cmd.slot),
    .wl             (cfg.timing.wl),
    .phy_cmd        (phy_cmd),
    .phy_cmd_bl32   (phy_cmd_bl32),
    .phy_cmd_masked (phy_cmd_masked),
    .phy_wrdata_en  (phy_wrdata_en),
    .phy_wrdata_mask(phy_wrdata_mask),
    .wbuf_en        (wbuf_en),
    .wbuf_release   (wbuf_release),
    .wbuf_slot      (wbuf_slot),
    .wbuf_beat      (wbuf_beat),
    .rret_valid     (rret.valid),
    .rret_port      (rret.port_idx),
    .rret_slot      (rret.slot),
    .rret_beat      (rret.beat),
    .rret_data      (rret.data),
    .rret_err       (rret.err),
    .rret_last      (rret.last),
    .mrr_valid      (seq.mrr_valid),
    .phy_busy       (seq.phy_busy),
    .tag_push       (u_rd.push_to_mem),
    .tag_fill       (u_rd.fill_from_mem),
    .tag_empty      (u_rd.mem_empty),
    .tag_wr         (u_rd.tag_wr_q),
    .tag_rd         (u_rd.tag_rd_q),
    .mark_push      (u_rd.mark_push),
    .mark_wr        (u_rd.mark_wr_q),
    .mark_rd        (u_rd.mark_rd_q),
    .job_start      (u_wr.job_now.valid),
    .job_busy       (u_wr.read_left_q != '0),
    .dly_req        (dly.req),
    .dly_we         (dly.we),
    .dly_idx        (dly.idx),
    .dly_wdata      (dly.wdata),
    .dly_ack        (dly.ack),
    .phy_dly_req    (phy_dly_req),
    .phy_dly_we     (phy_dly_we),
    .phy_dly_idx    (phy_dly_idx),
    .phy_dly_wdata  (phy_dly_wdata),
    .phy_dly_ack    (phy_dly_ack)
);
