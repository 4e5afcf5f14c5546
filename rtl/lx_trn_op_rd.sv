// =============================================================================
// lx_trn_op_rd.sv : engine read capture, deadlines and compare records
// =============================================================================

module lx_trn_op_rd
  import lx_pkg::*;
  import lx_trn_pkg::*;
  import lx_trn_op_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  TIM_W-1:0] rl,
    input logic [PHYRL_W-1:0] phy_rl,

    // Read loaded into the slots this cycle
    input logic               push,
    input logic [PHASE_W-1:0] push_phase,

    // Operation start, its records and their reference
    input logic                     start,
    input lx_trn_rec_e              start_kind,
    input logic        [ REC_W-1:0] start_total,
    input logic        [LFSR_W-1:0] start_lfsr,
    input logic                     quiet,
    input logic                     flush,

    input logic [NUM_CBT_PAT-1:0][  CBT_PAT_W-1:0] cbt_pat,
    input logic [BURST_BEATS-1:0]                  rdc_pat,
    input logic [  NUM_LANES-1:0][LANE_DATA_W-1:0] rdc_inv,
    input logic [  NUM_LANES-1:0]                  lane_mask,
    input logic [  NUM_LANES-1:0][     CODE_W-1:0] code,

    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rddata,
    input logic [NUM_PHASES-1:0]                   rddata_valid,

    output logic                              cmp_valid,
    output logic                              cmp_first,
    output logic                              cmp_last,
    output logic                              cmp_timely,
    output logic [NUM_LANES-1:0]              cmp_lane_mask,
    output logic [NUM_LANES-1:0][ CODE_W-1:0] cmp_code,
    output logic [NUM_LANES-1:0][BURST_W-1:0] cmp_data,
    output logic [NUM_LANES-1:0][BURST_W-1:0] cmp_expected,
    output logic [NUM_LANES-1:0][BURST_W-1:0] cmp_care,

    output logic                            missing_o,
    output logic                            failed_o,
    output logic                            late_o,
    output logic                            busy_o,
    output logic                            records_done_o,
    output logic [NUM_LANES-1:0][OSC_W-1:0] count_o
);

  localparam int TAG_AW = $clog2(TAG_DEPTH);
  localparam int FILL_W = $clog2(BURST_PHASES) + 1;
  localparam int ORDER_W = PHASE_W + 1;
  localparam logic [FILL_W-1:0] FULL = FILL_W'(unsigned'(BURST_PHASES));
  localparam logic [TIME_W-1:0] WINDOW = TIME_W'(unsigned'(RD_WINDOW));
  localparam logic [TIME_W-1:0] ONE_CYCLE = 1;
  localparam logic [TIME_W-1:0] TWO_CYCLES = 2;
  localparam logic [TAG_AW:0] ONE_TAG = 1;
  localparam logic [LFSR_W-1:0] LFSR_ONE = 1;
  localparam logic [LANE_DATA_W-1:0] CBT_CARE = LANE_DATA_W'({CBT_PAT_W{1'b1}});

  // ---------------------------------------------------------------------------
  // Time and latency
  // ---------------------------------------------------------------------------
  // Times are counted in cycles of the PHY pins, and a phase position is
  // four times the cycle plus the phase
  logic [TIME_W-1:0] now_q;
  logic [ POS_W-1:0] latency_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q     <= '0;
      latency_q <= '0;
    end else begin
      now_q     <= now_q + 1'b1;
      latency_q <= POS_W'({phy_rl, PHASE_W'(0)}) + POS_W'(rl);
    end
  end

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  // A read loaded now is at the pins next cycle. Its tag holds the position
  // of its first phase and its deadline, and reaches the queue two cycles on,
  // before its first phase can.
  logic              push_q;
  logic [ POS_W-1:0] push_pos_q;
  logic [TIME_W-1:0] push_last;
  logic [TIME_W-1:0] push_deadline;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q     <= 1'b0;
      push_pos_q <= '0;
    end else begin
      push_q     <= push && !flush;
      push_pos_q <= {now_q + 1'b1, push_phase} + latency_q;
    end
  end

  // Eight phases from phase 0 end in the next cycle, from any other phase in
  // the one after
  assign push_last     = push_pos_q[POS_W-1:PHASE_W]
      + ((push_pos_q[PHASE_W-1:0] == '0) ? ONE_CYCLE : TWO_CYCLES);
  assign push_deadline = push_last + WINDOW;

  // The oldest tag is entry 0 and the one after it entry 1, both straight
  // from flops, and a pop shifts every entry down
  typedef struct packed {
    logic [POS_W-1:0]  pos;
    logic [TIME_W-1:0] deadline;
  } tag_t;

  tag_t [ TAG_DEPTH-1:0]                   tag_q;
  logic [      TAG_AW:0]                   tag_count_q;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0]                   valid_q;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] data_q;
  logic [    TIME_W-1:0]                   arrival_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      arrival_q <= '0;
    end else begin
      valid_q   <= rddata_valid;
      arrival_q <= now_q;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= rddata;
  end

  // ---------------------------------------------------------------------------
  // Phase assignment
  // ---------------------------------------------------------------------------
  // Phases fill the oldest read in arrival order. One cycle holds at most
  // four phases, so it can finish one burst and start the next.
  logic                                      discard_q;
  logic                                      failed_q;
  logic [      FILL_W-1:0]                   head_fill_q;
  logic                                      head_timely_q;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] gather_q;

  logic                                      head_valid;
  logic                                      next_valid;
  logic [       POS_W-1:0]                   expect_q;
  logic [      TIME_W-1:0]                   head_deadline;
  logic [       POS_W-1:0]                   next_pos;
  logic [  NUM_PHASES-1:0][     ORDER_W-1:0] order;
  logic [     ORDER_W-1:0]                   arrived;
  logic [  NUM_PHASES-1:0]                   to_head;
  logic [  NUM_PHASES-1:0]                   to_next;
  logic [  NUM_PHASES-1:0][      FILL_W-1:0] slot;
  logic [  NUM_PHASES-1:0]                   on_head;
  logic [  NUM_PHASES-1:0]                   on_next;
  logic [      FILL_W-1:0]                   head_total;
  logic                                      head_done;
  logic                                      head_miss;
  logic                                      head_timely;
  logic                                      next_timely;
  logic [      FILL_W-1:0]                   next_fill;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] head_data;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] next_data;

  assign head_valid    = (tag_count_q != '0) && !discard_q;
  assign next_valid    = (tag_count_q > ONE_TAG) && !discard_q;
  assign head_deadline = tag_q[0].deadline;
  assign next_pos      = tag_q[1].pos;

  always_comb begin
    arrived = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      logic [FILL_W-1:0] place;
      order[i] = arrived;
      arrived = arrived + ORDER_W'(valid_q[i]);
      place = head_fill_q + FILL_W'(order[i]);
      to_head[i] = valid_q[i] && head_valid && (place < FULL);
      to_next[i] = valid_q[i] && next_valid && (place >= FULL);
      slot[i] = (place < FULL) ? place : place - FULL;

      // A phase is on time when it lands on its slot's position. An earlier
      // phase of this cycle has a lower order, so the slot is never in the
      // cycle before.
      on_head[i] = (expect_q[POS_W-1:PHASE_W] == arrival_q)
          && (FILL_W'(expect_q[PHASE_W-1:0]) + FILL_W'(order[i]) == FILL_W'(unsigned'(i)));
      on_next[i] = (next_pos[POS_W-1:PHASE_W] == arrival_q)
          && (FILL_W'(next_pos[PHASE_W-1:0]) + slot[i] == FILL_W'(unsigned'(i)));
    end
  end

  assign head_total  = head_fill_q + FILL_W'(arrived);
  assign head_done   = head_valid && (head_total >= FULL);
  assign head_miss   = head_valid && !head_done && ($signed(arrival_q - head_deadline) >= 0);
  assign head_timely = head_timely_q && ((to_head & ~on_head) == '0);
  assign next_timely = (to_next & ~on_next) == '0;
  assign next_fill   = (head_done && next_valid) ? head_total - FULL : '0;

  always_comb begin
    head_data = gather_q;
    next_data = gather_q;
    for (int i = 0; i < NUM_PHASES; i++) begin
      if (to_head[i]) head_data[slot[i][FILL_W-2:0]] = data_q[i];
      if (to_next[i]) next_data[slot[i][FILL_W-2:0]] = data_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag and discard state
  // ---------------------------------------------------------------------------
  // A missing burst fails every read of the operation still out. Their
  // phases are discarded until the last deadline has passed.
  logic [TIME_W-1:0] last_deadline_q;
  logic              discard_end;

  assign discard_end = discard_q && !push_q && ($signed(arrival_q - last_deadline_q) >= 0);

  logic [TAG_AW:0] kept;

  assign kept = tag_count_q - (TAG_AW + 1)'(head_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_count_q     <= '0;
      head_fill_q     <= '0;
      head_timely_q   <= 1'b1;
      discard_q       <= 1'b0;
      last_deadline_q <= '0;
    end else begin
      if (push_q) last_deadline_q <= push_deadline;

      if (flush || head_miss || discard_q) begin
        tag_count_q   <= '0;
        head_fill_q   <= '0;
        head_timely_q <= 1'b1;
      end else begin
        tag_count_q <= kept + (TAG_AW + 1)'(push_q);
        if (head_done) begin
          head_fill_q   <= next_fill;
          head_timely_q <= next_timely;
        end else if (head_valid) begin
          head_fill_q   <= head_total;
          head_timely_q <= head_timely;
        end
      end

      if (flush || discard_end) discard_q <= 1'b0;
      else if (head_miss) discard_q <= 1'b1;
    end
  end

  // Queue shift and the head's next due position
  always_ff @(posedge clk) begin
    for (int k = 0; k < TAG_DEPTH; k++) begin
      if (head_done && k < TAG_DEPTH - 1) tag_q[k] <= tag_q[k+1];
      if (push_q && kept == (TAG_AW + 1)'(unsigned'(k))) tag_q[k] <= '{push_pos_q, push_deadline};
    end

    if (head_done && tag_count_q > ONE_TAG) expect_q <= tag_q[1].pos + POS_W'(next_fill);
    else if (head_valid && !head_done) expect_q <= expect_q + POS_W'(arrived);
    else expect_q <= push_pos_q;
  end

  always_ff @(posedge clk) begin
    gather_q <= head_done ? next_data : head_data;
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  // Once an operation has failed, each read it still owes is recorded as
  // failed, one a cycle, so that its compare sees every repeat. A stopped
  // operation needs no more records.
  lx_trn_rec_e                                      kind_q;
  logic        [       REC_W-1:0]                   total_q;
  logic        [       REC_W-1:0]                   count_q;
  logic                                             late_q;
  logic                                             quiet_q;
  logic                                             fill;
  logic                                             record_valid_q;
  logic                                             record_timely_q;
  logic        [       REC_W-1:0]                   record_index_q;
  logic        [BURST_PHASES-1:0][PHASE_DATA_W-1:0] record_data_q;

  assign fill = failed_q && (count_q < total_q) && !head_done && !head_miss && !quiet_q && !quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q          <= REC_CBT;
      total_q         <= '0;
      count_q         <= '0;
      failed_q        <= 1'b0;
      late_q          <= 1'b0;
      quiet_q         <= 1'b0;
      record_valid_q  <= 1'b0;
      record_timely_q <= 1'b0;
      record_index_q  <= '0;
      missing_o       <= 1'b0;
    end else begin
      record_valid_q  <= !flush && (head_done || head_miss || fill);
      record_timely_q <= head_done && head_timely;
      record_index_q  <= count_q;
      missing_o       <= head_miss && !flush;

      if (start) begin
        kind_q   <= start_kind;
        total_q  <= start_total;
        count_q  <= '0;
        failed_q <= 1'b0;
        late_q   <= 1'b0;
        quiet_q  <= 1'b0;
      end else begin
        if (head_done || head_miss || fill) count_q <= count_q + 1'b1;
        if (head_miss) failed_q <= 1'b1;
        if (head_miss || (head_done && !head_timely)) late_q <= 1'b1;
        if (quiet || flush) quiet_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    record_data_q <= head_data;
  end

  // ---------------------------------------------------------------------------
  // Compare output
  // ---------------------------------------------------------------------------
  logic [      LFSR_W-1:0]                   fifo_lfsr_q;
  logic [BURST_PHASES-1:0][PHASE_DATA_W-1:0] fifo_words;
  logic [   NUM_LANES-1:0][     BURST_W-1:0] lane_data;
  logic [   NUM_LANES-1:0][     BURST_W-1:0] fifo_data;
  logic [   NUM_LANES-1:0][     BURST_W-1:0] rdc_data;
  logic [   NUM_LANES-1:0][     BURST_W-1:0] cbt_data;
  logic [   NUM_LANES-1:0][     BURST_W-1:0] cbt_care;
  logic [   CBT_PAT_W-1:0]                   pattern;

  assign fifo_words = lfsr_burst(fifo_lfsr_q);
  assign pattern    = cbt_pat[record_index_q[1:0]];

  // Beat b of lane l is byte l of half b mod 2 of phase b / 2
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int b = 0; b < BURST_BEATS; b++) begin
        lane_data[l][b*LANE_DATA_W+:LANE_DATA_W] =
            record_data_q[b/2][(b%2)*16+l*LANE_DATA_W+:LANE_DATA_W];
        fifo_data[l][b*LANE_DATA_W+:LANE_DATA_W] =
            fifo_words[b/2][(b%2)*16+l*LANE_DATA_W+:LANE_DATA_W];
        rdc_data[l][b*LANE_DATA_W+:LANE_DATA_W] = {LANE_DATA_W{rdc_pat[b]}} ^ rdc_inv[l];
      end
      cbt_data[l] = BURST_W'(pattern);
      cbt_care[l] = BURST_W'(CBT_CARE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid     <= 1'b0;
      cmp_first     <= 1'b0;
      cmp_last      <= 1'b0;
      cmp_timely    <= 1'b0;
      cmp_lane_mask <= '0;
      cmp_code      <= '0;
      fifo_lfsr_q   <= LFSR_ONE;
      count_o       <= '0;
    end else begin
      cmp_valid     <= record_valid_q && (kind_q != REC_MRR) && !quiet_q && !quiet && !flush;
      cmp_first     <= record_index_q == '0;
      cmp_last      <= record_index_q == total_q - 1'b1;
      cmp_timely    <= record_timely_q;
      cmp_lane_mask <= lane_mask;
      cmp_code      <= code;

      if (start) fifo_lfsr_q <= start_lfsr;
      else if (record_valid_q && kind_q == REC_RFF) fifo_lfsr_q <= fifo_words[BURST_PHASES-1];

      // Count registers are read LSB first
      if (record_valid_q && kind_q == REC_MRR) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (record_index_q == '0) begin
            count_o[l][LANE_DATA_W-1:0] <= lane_data[l][LANE_DATA_W-1:0];
          end else begin
            count_o[l][OSC_W-1:LANE_DATA_W] <= lane_data[l][LANE_DATA_W-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    cmp_data <= lane_data;
    case (kind_q)
      REC_CBT: begin
        cmp_expected <= cbt_data;
        cmp_care     <= cbt_care;
      end
      REC_RDC: begin
        cmp_expected <= rdc_data;
        cmp_care     <= '1;
      end
      default: begin
        cmp_expected <= fifo_data;
        cmp_care     <= '1;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign failed_o       = failed_q;
  assign late_o         = late_q;
  assign busy_o         = push_q || (tag_count_q != '0) || discard_q || record_valid_q;
  assign records_done_o = (count_q == total_q) && !record_valid_q;

endmodule
