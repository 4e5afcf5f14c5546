// =============================================================================
// lx_phyif_rd.sv : read tags, phase packing and read return
// =============================================================================

module lx_phyif_rd
  import lx_pkg::*;
#(
    parameter int TAG_DEPTH  = 64,
    parameter int MARK_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input lx_cmd_t [NUM_PHASES-1:0] slot,
    input logic    [     TIM_W-1:0] rl,
    input logic    [   PHYRL_W-1:0] phy_rl,

    input logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_rddata,
    input logic [NUM_PHASES-1:0]                   phy_rddata_valid,

    output logic                  rret_valid,
    output logic [    PORT_W-1:0] rret_port,
    output logic [    SLOT_W-1:0] rret_slot,
    output logic [    BEAT_W-1:0] rret_beat,
    output logic [AXI_DATA_W-1:0] rret_data,
    output logic                  rret_err,
    output logic                  rret_last,

    output logic            mrr_valid,
    output logic [MR_W-1:0] mrr_data,

    output logic rd_missing_o,
    output logic rd_unexpected_o,
    output logic busy_o
);

  localparam int TIME_W = 12;
  localparam int TAG_AW = $clog2(TAG_DEPTH);
  localparam int MARK_AW = $clog2(MARK_DEPTH);
  localparam int LEFT_W = 5;
  localparam int COUNT_W = 3;
  localparam int PACK_SLOTS = 2 * NUM_PHASES - 1;
  localparam int BL16_PHASES = 8;
  localparam int BL32_PHASES = 16;
  localparam logic [TIME_W-1:0] BL16_TAIL = TIME_W'(unsigned'(BL16_PHASES - 1));
  localparam logic [TIME_W-1:0] BL32_TAIL = TIME_W'(unsigned'(BL32_PHASES - 1));
  localparam logic [LEFT_W-1:0] BL16_LEFT = LEFT_W'(unsigned'(BL16_PHASES));
  localparam logic [LEFT_W-1:0] BL32_LEFT = LEFT_W'(unsigned'(BL32_PHASES));
  localparam logic [BEAT_W-1:0] BL16_LAST_BEAT = 1;
  localparam logic [BEAT_W-1:0] BL32_LAST_BEAT = BEAT_W'(unsigned'(BEATS_PER_SLOT - 1));
  localparam logic [COUNT_W-1:0] BEAT_PHASES = COUNT_W'(unsigned'(NUM_PHASES));

  // Read window plus one cycle from decode to the pins, one for the input
  // register and one for the deadline kept ready a cycle ahead
  localparam logic [TIME_W-1:0] DEADLINE_EXTRA = TIME_W'(unsigned'(RD_WINDOW + 3));

  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] first;
    logic              bl32;
    logic              mrr;
    logic [TIME_W-1:0] deadline;
  } rd_tag_t;

  // Beats of a missing burst still to send: the next beat and how many follow
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    logic [BEAT_W-1:0] left;
  } rd_mark_t;

  function automatic logic [LEFT_W-1:0] burst_phases(logic bl32);
    return bl32 ? BL32_LEFT : BL16_LEFT;
  endfunction

  function automatic logic [BEAT_W-1:0] burst_last_beat(logic bl32);
    return bl32 ? BL32_LAST_BEAT : BL16_LAST_BEAT;
  endfunction

  // ---------------------------------------------------------------------------
  // Deadlines
  // ---------------------------------------------------------------------------
  // Deadline of a burst decoded this cycle, per slot and burst length, kept
  // ready so that decode needs no adder
  logic [    TIME_W-1:0]             now_q;
  logic [NUM_PHASES-1:0][TIME_W-1:0] offset16_q;
  logic [NUM_PHASES-1:0][TIME_W-1:0] offset32_q;
  logic [NUM_PHASES-1:0][TIME_W-1:0] due16_q;
  logic [NUM_PHASES-1:0][TIME_W-1:0] due32_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q      <= '0;
      offset16_q <= '0;
      offset32_q <= '0;
      due16_q    <= '0;
      due32_q    <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      for (int p = 0; p < NUM_PHASES; p++) begin
        offset16_q[p] <= TIME_W'(phy_rl) + ((TIME_W'(p[PHASE_W-1:0]) + rl + BL16_TAIL) >> 2)
            + DEADLINE_EXTRA;
        offset32_q[p] <= TIME_W'(phy_rl) + ((TIME_W'(p[PHASE_W-1:0]) + rl + BL32_TAIL) >> 2)
            + DEADLINE_EXTRA;
        due16_q[p] <= now_q + offset16_q[p];
        due32_q[p] <= now_q + offset32_q[p];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RD and MRR decode
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0] rd_hit;
  logic [   PHASE_W-1:0] rd_phase;
  logic                  rd_mrr;
  logic [    PORT_W-1:0] rd_port;
  logic [    SLOT_W-1:0] rd_slot;
  logic                  rd_half;
  logic                  rd_bl32;

  always_comb begin
    rd_hit   = '0;
    rd_phase = '0;
    rd_mrr   = 1'b0;
    rd_port  = '0;
    rd_slot  = '0;
    rd_half  = 1'b0;
    rd_bl32  = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      rd_hit[p] = (slot[p].cmd == CMD_RD) || (slot[p].cmd == CMD_MRR);
      if (rd_hit[p]) begin
        rd_phase = p[PHASE_W-1:0];
        rd_mrr   = slot[p].cmd == CMD_MRR;
        rd_port  = slot[p].port;
        rd_slot  = slot[p].slot;
        rd_half  = slot[p].addr[4];
        rd_bl32  = slot[p].bl32;
      end
    end
  end

  // Tags enter the queue one cycle after decode, which is still before the
  // first data of the shortest latency can be processed
  logic    push;
  rd_tag_t push_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push     <= 1'b0;
      push_tag <= '0;
    end else begin
      push              <= |rd_hit;
      push_tag.mrr      <= rd_mrr;
      push_tag.port     <= rd_mrr ? '0 : rd_port;
      push_tag.slot     <= rd_mrr ? '0 : rd_slot;
      push_tag.bl32     <= rd_bl32 && !rd_mrr;
      push_tag.first    <= (rd_bl32 && !rd_mrr) ? '0 : {rd_half && !rd_mrr, 1'b0};
      push_tag.deadline <= (rd_bl32 && !rd_mrr) ? due32_q[rd_phase] : due16_q[rd_phase];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag queue
  // ---------------------------------------------------------------------------
  // The two oldest tags sit in registers (head and next), because one cycle of
  // read data can end one burst and start the following one.
  rd_tag_t              tag_mem      [TAG_DEPTH];
  logic    [  TAG_AW:0] tag_wr_q;
  logic    [  TAG_AW:0] tag_rd_q;
  logic                 mem_empty;

  rd_tag_t              head_q;
  logic                 head_valid_q;
  logic    [LEFT_W-1:0] head_left_q;
  logic    [BEAT_W-1:0] head_beats_q;
  rd_tag_t              next_q;
  logic                 next_valid_q;

  assign mem_empty = tag_wr_q == tag_rd_q;

  // ---------------------------------------------------------------------------
  // Phase assignment
  // ---------------------------------------------------------------------------
  logic [NUM_PHASES-1:0]                   valid_q;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] data_q;
  logic [NUM_PHASES-1:0][     COUNT_W-1:0] order_in;
  logic [NUM_PHASES-1:0][     COUNT_W-1:0] order_q;
  logic [NUM_PHASES-1:0][     COUNT_W-1:0] order;
  logic [   COUNT_W-1:0]                   arrived_in;
  logic [   COUNT_W-1:0]                   arrived_q;
  logic [   COUNT_W-1:0]                   arrived;
  logic                                    miss;
  logic                                    expired_q;
  logic [   COUNT_W-1:0]                   room;
  logic [   COUNT_W-1:0]                   kept;
  logic [   COUNT_W-1:0]                   head_take;
  logic [   COUNT_W-1:0]                   next_take;
  logic                                    head_done;
  logic [NUM_PHASES-1:0]                   keep;

  // Phase order is counted before the input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      order_q   <= '0;
      arrived_q <= '0;
    end else begin
      valid_q   <= phy_rddata_valid;
      order_q   <= order_in;
      arrived_q <= arrived_in;
    end
  end

  always_ff @(posedge clk) begin
    data_q <= phy_rddata;
  end

  always_comb begin
    arrived_in = '0;
    for (int i = 0; i < NUM_PHASES; i++) begin
      order_in[i] = arrived_in;
      arrived_in  = arrived_in + COUNT_W'(phy_rddata_valid[i]);
    end
  end

  assign order   = order_q;
  assign arrived = arrived_q;

  // The head is given up in the first cycle past its deadline. Expiry is
  // registered one cycle ahead for the head and for the tag that replaces it.
  assign miss    = head_valid_q && expired_q;

  // Room for this cycle's phases, saturated at one cycle's worth
  always_comb begin
    if (!head_valid_q) room = '0;
    else if (miss) room = next_valid_q ? BEAT_PHASES : '0;
    else if (next_valid_q || head_left_q >= LEFT_W'(BEAT_PHASES)) room = BEAT_PHASES;
    else room = head_left_q[COUNT_W-1:0];
  end

  assign kept = (arrived < room) ? arrived : room;

  always_comb begin
    head_take = '0;
    next_take = '0;
    if (miss) begin
      next_take = next_valid_q ? arrived : '0;
    end else if (head_valid_q) begin
      head_take = (LEFT_W'(arrived) < head_left_q) ? arrived : head_left_q[COUNT_W-1:0];
      next_take = next_valid_q ? arrived - head_take : '0;
    end
  end

  assign head_done = head_valid_q && !miss && (LEFT_W'(head_take) == head_left_q);

  always_comb begin
    for (int i = 0; i < NUM_PHASES; i++) begin
      keep[i] = valid_q[i] && (order[i] < room);
    end
  end

  // ---------------------------------------------------------------------------
  // Beat packing
  // ---------------------------------------------------------------------------
  // Bursts are whole beats, so every fourth kept phase closes a beat of the
  // tag that owns it. A missing burst flushes its partial beat.
  logic [NUM_PHASES-2:0][PHASE_DATA_W-1:0] pack_q;
  logic [   COUNT_W-1:0]                   pack_count_q;
  logic [   COUNT_W-1:0]                   pack_base;
  logic [   COUNT_W-1:0]                   pack_total;
  logic [PACK_SLOTS-1:0][PHASE_DATA_W-1:0] packed_phases;
  logic                                    beat_ready;

  assign pack_base  = miss ? '0 : pack_count_q;
  assign pack_total = pack_base + kept;
  assign beat_ready = pack_total >= BEAT_PHASES;

  always_comb begin
    for (int j = 0; j < PACK_SLOTS; j++) begin
      packed_phases[j] = '0;
      if (j < NUM_PHASES - 1) begin
        if (j[COUNT_W-1:0] < pack_base) packed_phases[j] = pack_q[j];
      end
      for (int i = 0; i < NUM_PHASES; i++) begin
        if (keep[i] && (j[COUNT_W-1:0] == pack_base + order[i])) packed_phases[j] = data_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat and missing records
  // ---------------------------------------------------------------------------
  logic [PORT_W-1:0] beat_port;
  logic [SLOT_W-1:0] beat_slot;
  logic [BEAT_W-1:0] beat_first;
  logic              beat_bl32;
  logic              beat_mrr;
  logic [BEAT_W-1:0] beat_index;

  assign beat_port  = miss ? next_q.port : head_q.port;
  assign beat_slot  = miss ? next_q.slot : head_q.slot;
  assign beat_first = miss ? next_q.first : head_q.first;
  assign beat_bl32  = miss ? next_q.bl32 : head_q.bl32;
  assign beat_mrr   = miss ? next_q.mrr : head_q.mrr;
  assign beat_index = miss ? '0 : head_beats_q;

  logic                      out_valid_q;
  logic     [AXI_DATA_W-1:0] out_data_q;
  logic     [    PORT_W-1:0] out_port_q;
  logic     [    SLOT_W-1:0] out_slot_q;
  logic     [    BEAT_W-1:0] out_beat_q;
  logic                      out_last_q;
  logic                      out_mrr_q;
  logic                      out_first_q;

  logic                      lost_valid_q;
  rd_mark_t                  lost_q;
  logic                      lost_mrr_q;
  logic                      lost_got_q;
  logic                      unexpected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_port_q   <= '0;
      out_slot_q   <= '0;
      out_beat_q   <= '0;
      out_last_q   <= 1'b0;
      out_mrr_q    <= 1'b0;
      out_first_q  <= 1'b0;
      lost_valid_q <= 1'b0;
      lost_q       <= '0;
      lost_mrr_q   <= 1'b0;
      lost_got_q   <= 1'b0;
      unexpected_q <= 1'b0;
      pack_count_q <= '0;
    end else begin
      out_valid_q  <= beat_ready;
      out_port_q   <= beat_port;
      out_slot_q   <= beat_slot;
      out_beat_q   <= beat_first + beat_index;
      out_last_q   <= beat_index == burst_last_beat(beat_bl32);
      out_mrr_q    <= beat_mrr;
      out_first_q  <= beat_index == '0;

      lost_valid_q <= miss;
      lost_q.port  <= head_q.port;
      lost_q.slot  <= head_q.slot;
      lost_q.beat  <= head_q.first + head_beats_q;
      lost_q.left  <= burst_last_beat(head_q.bl32) - head_beats_q;
      lost_mrr_q   <= head_q.mrr;
      lost_got_q   <= head_beats_q != '0;

      unexpected_q <= (valid_q & ~keep) != '0;
      pack_count_q <= beat_ready ? pack_total - BEAT_PHASES : pack_total;
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= AXI_DATA_W'(packed_phases[NUM_PHASES-1:0]);
    for (int j = 0; j < NUM_PHASES - 1; j++) begin
      pack_q[j] <= beat_ready ? packed_phases[j+NUM_PHASES] : packed_phases[j];
    end
  end

  // ---------------------------------------------------------------------------
  // Tag window update
  // ---------------------------------------------------------------------------
  logic                 pop;
  rd_tag_t              after_head;
  logic                 after_head_valid;
  logic    [LEFT_W-1:0] after_left;
  logic    [BEAT_W-1:0] after_beats;
  rd_tag_t              after_next;
  logic                 after_next_valid;
  rd_tag_t              fill_tag;
  logic                 fill_valid;
  logic                 fill_from_mem;
  logic                 push_to_mem;

  assign pop = miss || head_done;

  always_comb begin
    if (pop) begin
      after_head       = next_q;
      after_head_valid = next_valid_q;
      after_left       = burst_phases(next_q.bl32) - LEFT_W'(next_take);
      after_beats      = (miss && beat_ready) ? BEAT_W'(1) : '0;
      after_next       = next_q;
      after_next_valid = 1'b0;
    end else begin
      after_head       = head_q;
      after_head_valid = head_valid_q;
      after_left       = head_left_q - LEFT_W'(head_take);
      after_beats      = head_beats_q + BEAT_W'(beat_ready);
      after_next       = next_q;
      after_next_valid = next_valid_q;
    end

    fill_from_mem = !mem_empty && !(after_head_valid && after_next_valid);
    fill_tag      = fill_from_mem ? tag_mem[tag_rd_q[TAG_AW-1:0]] : push_tag;
    fill_valid    = fill_from_mem || (push && mem_empty);
    push_to_mem   = push && !(mem_empty && !(after_head_valid && after_next_valid));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
      head_left_q  <= '0;
      head_beats_q <= '0;
      next_valid_q <= 1'b0;
      next_q       <= '0;
      expired_q    <= 1'b0;
      tag_wr_q     <= '0;
      tag_rd_q     <= '0;
    end else begin
      if (!after_head_valid) begin
        head_valid_q <= fill_valid;
        head_q       <= fill_tag;
        head_left_q  <= burst_phases(fill_tag.bl32);
        head_beats_q <= '0;
        next_valid_q <= 1'b0;
      end else begin
        head_valid_q <= 1'b1;
        head_q       <= after_head;
        head_left_q  <= after_left;
        head_beats_q <= after_beats;
        next_valid_q <= after_next_valid || fill_valid;
        next_q       <= after_next_valid ? after_next : fill_tag;
      end

      // A freshly filled head was pushed with a deadline well ahead
      expired_q <= after_head_valid && (pop ? ($signed(
          now_q - next_q.deadline
      ) >= 0) : ($signed(
          now_q - head_q.deadline
      ) >= 0));

      if (fill_from_mem) tag_rd_q <= tag_rd_q + 1'b1;
      if (push_to_mem) tag_wr_q <= tag_wr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_to_mem) tag_mem[tag_wr_q[TAG_AW-1:0]] <= push_tag;
  end

  // ---------------------------------------------------------------------------
  // Missing beats
  // ---------------------------------------------------------------------------
  // Beats of a missing burst go out in cycles with no data beat, so arriving
  // data never waits behind them.
  rd_mark_t             mark_mem   [MARK_DEPTH];
  logic     [MARK_AW:0] mark_wr_q;
  logic     [MARK_AW:0] mark_rd_q;
  rd_mark_t             mark_head;
  logic                 mark_empty;
  logic                 mark_push;
  logic                 mark_send;
  logic                 mark_pop;

  assign mark_empty = mark_wr_q == mark_rd_q;
  assign mark_head  = mark_mem[mark_rd_q[MARK_AW-1:0]];
  assign mark_push  = lost_valid_q && !lost_mrr_q;
  assign mark_send  = !mark_empty && !(out_valid_q && !out_mrr_q);
  assign mark_pop   = mark_send && (mark_head.left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_wr_q <= '0;
      mark_rd_q <= '0;
    end else begin
      if (mark_push) mark_wr_q <= mark_wr_q + 1'b1;
      if (mark_pop) mark_rd_q <= mark_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mark_push) mark_mem[mark_wr_q[MARK_AW-1:0]] <= lost_q;
    if (mark_send && !mark_pop) begin
      mark_mem[mark_rd_q[MARK_AW-1:0]].beat <= mark_head.beat + 1'b1;
      mark_mem[mark_rd_q[MARK_AW-1:0]].left <= mark_head.left - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Return to the ports and MRR data
  // ---------------------------------------------------------------------------
  logic [MR_W-1:0] mrr_byte_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rret_valid      <= 1'b0;
      rret_port       <= '0;
      rret_slot       <= '0;
      rret_beat       <= '0;
      rret_err        <= 1'b0;
      rret_last       <= 1'b0;
      mrr_valid       <= 1'b0;
      mrr_data        <= '0;
      mrr_byte_q      <= '0;
      rd_missing_o    <= 1'b0;
      rd_unexpected_o <= 1'b0;
    end else begin
      rret_valid <= (out_valid_q && !out_mrr_q) || mark_send;
      if (out_valid_q && !out_mrr_q) begin
        rret_port <= out_port_q;
        rret_slot <= out_slot_q;
        rret_beat <= out_beat_q;
        rret_err  <= 1'b0;
        rret_last <= out_last_q;
      end else begin
        rret_port <= mark_head.port;
        rret_slot <= mark_head.slot;
        rret_beat <= mark_head.beat;
        rret_err  <= 1'b1;
        rret_last <= mark_head.left == '0;
      end

      mrr_valid <= (out_valid_q && out_mrr_q && out_last_q) || (lost_valid_q && lost_mrr_q);
      if (out_valid_q && out_mrr_q && out_last_q) begin
        mrr_data <= out_first_q ? out_data_q[MR_W-1:0] : mrr_byte_q;
      end else if (lost_valid_q && lost_mrr_q) begin
        mrr_data <= lost_got_q ? mrr_byte_q : '0;
      end
      if (out_valid_q && out_mrr_q && out_first_q) mrr_byte_q <= out_data_q[MR_W-1:0];

      rd_missing_o    <= lost_valid_q;
      rd_unexpected_o <= unexpected_q;
    end
  end

  always_ff @(posedge clk) begin
    rret_data <= (out_valid_q && !out_mrr_q) ? out_data_q : '0;
  end

  assign busy_o = (rd_hit != '0) || push || head_valid_q || !mem_empty || out_valid_q || lost_valid_q
      || !mark_empty || rret_valid || mrr_valid;

endmodule
