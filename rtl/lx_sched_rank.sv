// =============================================================================
// lx_sched_rank.sv : entry ranks and per-bank winner
// =============================================================================

module lx_sched_rank
  import lx_pkg::*;
  import lx_sched_pkg::*;
#(
    parameter int DEPTH = QDEPTH,
    parameter int BANKS = NUM_BANKS
) (
    input logic clk,
    input logic rst_n,

    // Queue state
    input logic      [    DEPTH-1:0]            entry_valid,
    input lx_chunk_t [    DEPTH-1:0]            entry,
    input logic      [    DEPTH-1:0][DEPTH-1:0] age,
    input logic      [    DEPTH-1:0][DEPTH-1:0] dep,
    input logic      [    DEPTH-1:0][AGE_W-1:0] wait_count,
    input logic      [    DEPTH-1:0]            alloc,
    input logic      [   PORT_W-1:0]            stage_port,
    input logic      [   BANK_W-1:0]            stage_bank,
    input logic      [ROW_MAX_W-1:0]            stage_row,

    // Keys
    input logic [NUM_PORTS-1:0]                urgent,
    input logic [    AGE_W-1:0]                age_cap,
    input logic [NUM_PORTS-1:0][    QOS_W-1:0] qos,
    input logic [NUM_BANKS-1:0]                open_valid,
    input logic [NUM_BANKS-1:0][ROW_MAX_W-1:0] open_row,
    input logic                                write_mode,
    input logic                                aged_read,
    input logic                                aged_write,

    output lx_rank_t [DEPTH-1:0]            rank,
    output logic     [DEPTH-1:0]            hit,
    output logic     [DEPTH-1:0]            live_dep,
    output logic     [BANKS-1:0][DEPTH-1:0] winner
);

  localparam int PORT_CODES = 2 ** PORT_W;

  // ---------------------------------------------------------------------------
  // Own keys
  // ---------------------------------------------------------------------------
  logic     [PORT_CODES-1:0]            urgent_code;
  logic     [PORT_CODES-1:0][QOS_W-1:0] qos_code;
  lx_rank_t [     DEPTH-1:0]            own;
  lx_rank_t                             stage_key;

  always_comb begin
    urgent_code = '0;
    qos_code    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      urgent_code[p] = urgent[p];
      qos_code[p]    = qos[p];
    end
  end

  function automatic lx_rank_t key_of(logic [PORT_W-1:0] port, logic [BANK_W-1:0] bank,
                                      logic [ROW_MAX_W-1:0] row, logic over_cap);
    key_of.urgent   = urgent_code[port];
    key_of.over_cap = over_cap;
    key_of.hit      = open_valid[bank] && (open_row[bank] == row);
    key_of.qos      = qos_code[port];
  endfunction

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      own[i] = key_of(entry[i].port, entry[i].bank, entry[i].row, wait_count[i] >= age_cap);
    end
    stage_key = key_of(stage_port, stage_bank, stage_row, age_cap == '0);
    if (stage_key.over_cap) begin
      stage_key.hit = 1'b0;
      stage_key.qos = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registered ranks
  // ---------------------------------------------------------------------------
  // An entry that others wait for takes the OR of their ranks from the last
  // cycle, so a blocker is never ranked below the entries behind it. The hit
  // bit is never inherited, because an inherited hit outlives a closed row by
  // a cycle per link of the chain.
  //
  // Entries over the age cap drop the hit bit and the QoS level and are
  // ordered by age alone. With the hit bit, two of them in one bank on
  // different rows can make the bank machine precharge and activate forever,
  // as each row change reaches the ranks a few cycles after the candidate that
  // caused it. With the QoS level, a stream of a higher level to one bank can
  // keep an entry of a lower level waiting past any bound.
  lx_rank_t [ DEPTH-1:0]            rank_q;
  logic     [ DEPTH-1:0]            hit_q;
  logic     [ DEPTH-1:0]            cross_mode_q;
  lx_rank_t [ DEPTH-1:0]            inherit;
  lx_rank_t [ DEPTH-1:0]            next_rank;
  logic     [ DEPTH-1:0]            other_dir;

  logic     [ DEPTH-1:0]            entry_write;
  logic     [RANK_W-1:0][DEPTH-1:0] rank_bits;
  logic     [ DEPTH-1:0][DEPTH-1:0] waiters;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      entry_write[j] = entry[j].write;
      for (int k = 0; k < RANK_W; k++) rank_bits[k][j] = rank_q[j][k];
      for (int i = 0; i < DEPTH; i++) waiters[i][j] = dep[j][i];
    end

    for (int i = 0; i < DEPTH; i++) begin
      for (int k = 0; k < RANK_W; k++) inherit[i][k] = |(waiters[i] & rank_bits[k]);
      other_dir[i]     = |(waiters[i] & (entry[i].write ? ~entry_write : entry_write));

      next_rank[i]     = own[i] | inherit[i];
      next_rank[i].hit = own[i].hit && !next_rank[i].over_cap;
      if (next_rank[i].over_cap) next_rank[i].qos = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_q       <= '0;
      hit_q        <= '0;
      cross_mode_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (alloc[i]) begin
          rank_q[i]       <= stage_key;
          hit_q[i]        <= stage_key.hit;
          cross_mode_q[i] <= 1'b0;
        end else begin
          rank_q[i]       <= next_rank[i];
          hit_q[i]        <= own[i].hit;
          cross_mode_q[i] <= other_dir[i];
        end
      end
    end
  end

  assign rank = rank_q;
  assign hit  = hit_q;

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------
  // While the oldest aged entry holds the mode, only entries of its direction
  // are eligible, urgent ones included. An urgent entry of the other direction
  // would otherwise take the bank from it whenever its urgency returns.
  logic [DEPTH-1:0] eligible;
  logic             aged_hold;

  assign aged_hold = aged_read || aged_write;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      live_dep[i] = |dep[i];
      if (aged_hold) begin
        eligible[i] = entry_valid[i] && !live_dep[i] && (entry[i].write == aged_write);
      end else begin
        eligible[i] = entry_valid[i] && !live_dep[i] &&
            ((entry[i].write == write_mode) || rank_q[i].urgent || rank_q[i].over_cap ||
             cross_mode_q[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rank stage
  // ---------------------------------------------------------------------------
  // Pairwise compare, so the stage ends in one wide AND per entry and the
  // field select waits for the next stage.
  logic [DEPTH-1:0][DEPTH-1:0] beaten;
  logic [DEPTH-1:0]            wins;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        beaten[i][j] = (j != i) && eligible[j] && (entry[j].bank == entry[i].bank) &&
            ((rank_q[j] > rank_q[i]) || ((rank_q[j] == rank_q[i]) && age[i][j]));
      end
      wins[i] = eligible[i] && !(|beaten[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      winner <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        for (int i = 0; i < DEPTH; i++) begin
          winner[b][i] <= wins[i] && (entry[i].bank == b[BANK_W-1:0]);
        end
      end
    end
  end

endmodule
