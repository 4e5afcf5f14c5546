// =============================================================================
// lx_phyif_wr.sv : write-buffer read and write-data alignment
// =============================================================================

module lx_phyif_wr
  import lx_pkg::*;
#(
    parameter int DELAY_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input lx_cmd_t [NUM_PHASES-1:0] slot,
    input logic    [     TIM_W-1:0] wl,

    output logic [NUM_PORTS-1:0]                 rd_en,
    output logic [   SLOT_W-1:0]                 rd_slot,
    output logic [   BEAT_W-1:0]                 rd_beat,
    output logic [NUM_PORTS-1:0]                 rd_release,
    input  logic [NUM_PORTS-1:0][AXI_DATA_W-1:0] rd_data,
    input  logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] rd_mask,

    output logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] phy_wrdata,
    output logic [NUM_PHASES-1:0]                   phy_wrdata_en,
    output logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] phy_wrdata_mask,

    output logic busy_o
);

  localparam int DELAY_W = $clog2(DELAY_DEPTH + 1);
  localparam int SUM_W = TIM_W + 1;
  localparam logic [BEAT_W-1:0] BL32_LAST_BEAT = BEAT_W'(unsigned'(BEATS_PER_SLOT - 1));
  localparam logic [BEAT_W-1:0] ONE_BEAT = 1;
  localparam logic [SUM_W-PHASE_W-1:0] DELAY_MAX = (SUM_W - PHASE_W)'(unsigned'(DELAY_DEPTH));

  typedef struct packed {
    logic               valid;
    logic [PORT_W-1:0]  port;
    logic [SLOT_W-1:0]  slot;
    logic [BEAT_W-1:0]  first;
    logic               bl32;
    logic               masked;
    logic [PHASE_W-1:0] offset;
  } wr_job_t;

  // ---------------------------------------------------------------------------
  // WR decode
  // ---------------------------------------------------------------------------
  logic    [NUM_PHASES-1:0]              wr_hit;
  logic    [   PHASE_W-1:0]              wr_phase;
  logic    [    PORT_W-1:0]              wr_port;
  logic    [    SLOT_W-1:0]              wr_slot;
  logic                                  wr_half;
  logic                                  wr_bl32;
  logic                                  wr_masked;
  logic    [   DELAY_W-1:0]              wr_delay;
  logic    [   PHASE_W-1:0]              wr_offset;
  wr_job_t                               new_job;

  logic    [NUM_PHASES-1:0][DELAY_W-1:0] phase_delay_q;
  logic    [NUM_PHASES-1:0][PHASE_W-1:0] phase_offset_q;

  always_comb begin
    wr_hit    = '0;
    wr_phase  = '0;
    wr_port   = '0;
    wr_slot   = '0;
    wr_half   = 1'b0;
    wr_bl32   = 1'b0;
    wr_masked = 1'b0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      wr_hit[p] = slot[p].cmd == CMD_WR;
      if (wr_hit[p]) begin
        wr_phase  = p[PHASE_W-1:0];
        wr_port   = slot[p].port;
        wr_slot   = slot[p].slot;
        wr_half   = slot[p].addr[4];
        wr_bl32   = slot[p].bl32;
        wr_masked = slot[p].masked;
      end
    end
  end

  // Data of a WR in slot p starts p + WL CK into pin cycle c + 2. The cycle
  // and phase parts are kept per slot, so decode is only a select.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_delay_q  <= '0;
      phase_offset_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PHASES; p++) begin
        logic [        SUM_W-1:0] start;
        logic [SUM_W-PHASE_W-1:0] start_cycle;
        start       = SUM_W'(p[PHASE_W-1:0]) + SUM_W'(wl);
        start_cycle = start[SUM_W-1:PHASE_W];
        phase_delay_q[p] <= (start_cycle > DELAY_MAX) ? DELAY_MAX[DELAY_W-1:0]
            : start_cycle[DELAY_W-1:0];
        phase_offset_q[p] <= start[PHASE_W-1:0];
      end
    end
  end

  assign wr_delay  = phase_delay_q[wr_phase];
  assign wr_offset = phase_offset_q[wr_phase];

  always_comb begin
    new_job.valid  = |wr_hit;
    new_job.port   = wr_port;
    new_job.slot   = wr_slot;
    new_job.first  = wr_bl32 ? '0 : {wr_half, 1'b0};
    new_job.bl32   = wr_bl32;
    new_job.masked = wr_masked;
    new_job.offset = wr_offset;
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  // Entry k starts its buffer read k cycles from now. One WR fits per entry
  // because WR to WR spacing is at least BL/2 CK. WL is at least 4, so every
  // read starts from a register and the ports see no path from the slots.
  wr_job_t pipe_q  [1:DELAY_DEPTH];
  wr_job_t job_now;

  assign job_now = pipe_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= DELAY_DEPTH; k++) pipe_q[k] <= '0;
    end else begin
      for (int k = 1; k < DELAY_DEPTH; k++) pipe_q[k] <= pipe_q[k+1];
      pipe_q[DELAY_DEPTH] <= '0;
      if (new_job.valid && (wr_delay != '0)) pipe_q[wr_delay] <= new_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-buffer read
  // ---------------------------------------------------------------------------
  logic [ PORT_W-1:0] read_port_q;
  logic [ SLOT_W-1:0] read_slot_q;
  logic [ BEAT_W-1:0] read_beat_q;
  logic [ BEAT_W-1:0] read_left_q;
  logic               read_masked_q;
  logic [PHASE_W-1:0] read_offset_q;

  logic               issue;
  logic [ PORT_W-1:0] issue_port;
  logic [ BEAT_W-1:0] issue_beat;
  logic [ BEAT_W-1:0] issue_left;
  logic               issue_masked;
  logic [PHASE_W-1:0] issue_offset;

  always_comb begin
    if (job_now.valid) begin
      issue        = 1'b1;
      issue_port   = job_now.port;
      rd_slot      = job_now.slot;
      issue_beat   = job_now.first;
      issue_left   = job_now.bl32 ? BL32_LAST_BEAT : ONE_BEAT;
      issue_masked = job_now.masked;
      issue_offset = job_now.offset;
    end else begin
      issue        = read_left_q != '0;
      issue_port   = read_port_q;
      rd_slot      = read_slot_q;
      issue_beat   = read_beat_q;
      issue_left   = read_left_q;
      issue_masked = read_masked_q;
      issue_offset = read_offset_q;
    end
  end

  assign rd_beat = issue_beat;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      rd_en[i]      = issue && (issue_port == i[PORT_W-1:0]);
      rd_release[i] = rd_en[i] && !job_now.valid && (read_left_q == ONE_BEAT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_port_q   <= '0;
      read_slot_q   <= '0;
      read_beat_q   <= '0;
      read_left_q   <= '0;
      read_masked_q <= 1'b0;
      read_offset_q <= '0;
    end else if (issue) begin
      read_port_q   <= issue_port;
      read_slot_q   <= rd_slot;
      read_beat_q   <= issue_beat + 1'b1;
      read_left_q   <= job_now.valid ? issue_left : read_left_q - 1'b1;
      read_masked_q <= issue_masked;
      read_offset_q <= issue_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat staging
  // ---------------------------------------------------------------------------
  logic                  stage1_valid_q;
  logic [    PORT_W-1:0] stage1_port_q;
  logic                  stage1_masked_q;
  logic [   PHASE_W-1:0] stage1_offset_q;
  logic                  stage2_valid_q;
  logic [AXI_DATA_W-1:0] stage2_data_q;
  logic [AXI_STRB_W-1:0] stage2_mask_q;
  logic [   PHASE_W-1:0] stage2_offset_q;
  logic [AXI_DATA_W-1:0] port_data;
  logic [AXI_STRB_W-1:0] port_mask;

  always_comb begin
    port_data = '0;
    port_mask = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (stage1_port_q == i[PORT_W-1:0]) begin
        port_data = rd_data[i];
        port_mask = rd_mask[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_q  <= 1'b0;
      stage1_port_q   <= '0;
      stage1_masked_q <= 1'b0;
      stage1_offset_q <= '0;
      stage2_valid_q  <= 1'b0;
      stage2_mask_q   <= '0;
      stage2_offset_q <= '0;
    end else begin
      stage1_valid_q  <= issue;
      stage1_port_q   <= issue_port;
      stage1_masked_q <= issue_masked;
      stage1_offset_q <= issue_offset;
      stage2_valid_q  <= stage1_valid_q;
      stage2_mask_q   <= stage1_masked_q ? port_mask : '0;
      stage2_offset_q <= stage1_offset_q;
    end
  end

  always_ff @(posedge clk) begin
    stage2_data_q <= port_data;
  end

  // ---------------------------------------------------------------------------
  // Phase alignment
  // ---------------------------------------------------------------------------
  // A beat with phase offset o fills phases o..3 of this cycle and carries its
  // top o phases into phases 0..o-1 of the next.
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] rot_data;
  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] rot_mask;
  logic [NUM_PHASES-1:0]                   head_en;
  logic [NUM_PHASES-1:0]                   tail_en;
  logic [NUM_PHASES-1:0][PHASE_DATA_W-1:0] carry_data_q;
  logic [NUM_PHASES-1:0][PHASE_MASK_W-1:0] carry_mask_q;
  logic [NUM_PHASES-1:0]                   carry_en_q;

  always_comb begin
    for (int i = 0; i < NUM_PHASES; i++) begin
      logic [PHASE_W-1:0] source;
      source      = i[PHASE_W-1:0] - stage2_offset_q;
      rot_data[i] = stage2_data_q[{source, 5'd0}+:PHASE_DATA_W];
      rot_mask[i] = stage2_mask_q[{source, 2'd0}+:PHASE_MASK_W];
      head_en[i]  = stage2_valid_q && (i[PHASE_W-1:0] >= stage2_offset_q);
      tail_en[i]  = stage2_valid_q && (i[PHASE_W-1:0] < stage2_offset_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phy_wrdata_en <= '0;
      carry_en_q    <= '0;
    end else begin
      phy_wrdata_en <= head_en | carry_en_q;
      carry_en_q    <= tail_en;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_PHASES; i++) begin
      phy_wrdata[i]      <= head_en[i] ? rot_data[i] : carry_data_q[i];
      phy_wrdata_mask[i] <= head_en[i] ? rot_mask[i] : carry_mask_q[i];
      carry_data_q[i]    <= rot_data[i];
      carry_mask_q[i]    <= rot_mask[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  logic pipe_busy;

  always_comb begin
    pipe_busy = 1'b0;
    for (int k = 1; k <= DELAY_DEPTH; k++) pipe_busy = pipe_busy || pipe_q[k].valid;
  end

  assign busy_o = new_job.valid || pipe_busy || (read_left_q != '0) || stage1_valid_q
      || stage2_valid_q || (carry_en_q != '0) || (phy_wrdata_en != '0);

endmodule
