// =============================================================================
// lx_cov.sv : cover groups on the controller's ports
// =============================================================================

// The groups are kept in one object of a package, which the bound module of
// every instance samples. A cover group declared in the module itself reads
// the variables of one instance in every instance under this simulator.
package lx_cov_pkg;
  import lx_pkg::*;

  localparam logic [7:0] PAIR_PRE_ACT = {CMD_PRE, CMD_ACT};
  localparam logic [7:0] PAIR_PRE_RD = {CMD_PRE, CMD_RD};
  localparam logic [7:0] PAIR_PRE_WR = {CMD_PRE, CMD_WR};
  localparam logic [7:0] PAIR_REFPB_RD = {CMD_REFPB, CMD_RD};
  localparam logic [7:0] PAIR_REFPB_WR = {CMD_REFPB, CMD_WR};

  class lx_cov_groups;
    logic       burst_write;
    logic [2:0] burst_kind;
    logic [7:0] burst_len;
    logic [1:0] strobe_kind;
    logic [1:0] resp;
    logic [3:0] slot_cmd;
    logic [1:0] slot_index;
    logic [7:0] pair_kind;
    logic [3:0] pair_slots;
    logic       turn_to_write;

    // -------------------------------------------------------------------------
    // AXI bursts, strobes and responses
    // -------------------------------------------------------------------------
    covergroup cg_burst;
      cp_write: coverpoint burst_write {bins read = {0}; bins write = {1};}
      cp_kind: coverpoint burst_kind {
        bins fixed_narrow = {0};
        bins fixed_full = {1};
        bins incr_narrow = {2};
        bins incr_full = {3};
        bins wrap_narrow = {4};
        bins wrap_full = {5};
      }
      x_write_kind: cross cp_write, cp_kind;
    endgroup

    covergroup cg_wrap;
      cp_write: coverpoint burst_write {bins read = {0}; bins write = {1};}
      cp_len: coverpoint burst_len {
        bins beats_2 = {1}; bins beats_4 = {3}; bins beats_8 = {7}; bins beats_16 = {15};
      }
      x_write_len: cross cp_write, cp_len;
    endgroup

    covergroup cg_strobe;
      cp_strobe: coverpoint strobe_kind {
        bins zero = {0}; bins sparse = {1}; bins contiguous = {2}; bins full = {3};
      }
    endgroup

    covergroup cg_bresp;
      cp_resp: coverpoint resp {bins okay = {0}; bins decerr = {3};}
    endgroup

    covergroup cg_rresp;
      cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    endgroup

    // -------------------------------------------------------------------------
    // PHY command slots
    // -------------------------------------------------------------------------
    // Every kind may start at any CK. A kind leaves slot 0 only when a gap
    // of an earlier command ends inside a cycle, so some bins need the slower
    // points or an address that meets an idle entry.
    covergroup cg_slot;
      cp_cmd: coverpoint slot_cmd {
        bins act = {CMD_ACT};
        bins rd = {CMD_RD};
        bins wr = {CMD_WR};
        bins pre = {CMD_PRE};
        bins prea = {CMD_PREA};
        bins refpb = {CMD_REFPB};
        bins refab = {CMD_REFAB};
        bins mrw = {CMD_MRW};
        bins mrr = {CMD_MRR};
        bins sre = {CMD_SRE};
        bins srx = {CMD_SRX};
        bins pde = {CMD_PDE};
        bins pdx = {CMD_PDX};
      }
      cp_slot: coverpoint slot_index {bins slot[] = {[0 : NUM_PHASES - 1]};}
      x_cmd_slot: cross cp_cmd, cp_slot;
    endgroup

    // The timing rules leave room for a pair only with the two-CK command
    // first and the four-CK one two or three CK later, and only for these
    // kinds. Any other pair breaks a minimum gap of the specification.
    covergroup cg_pair;
      cp_kind: coverpoint pair_kind {
        bins pre_act = {PAIR_PRE_ACT};
        bins pre_rd = {PAIR_PRE_RD};
        bins pre_wr = {PAIR_PRE_WR};
        bins refpb_rd = {PAIR_REFPB_RD};
        bins refpb_wr = {PAIR_REFPB_WR};
      }
      cp_slots: coverpoint pair_slots {
        bins slots_0_2 = {4'b0010}; bins slots_0_3 = {4'b0011}; bins slots_1_3 = {4'b0111};
      }
    endgroup

    covergroup cg_turn;
      cp_turn: coverpoint turn_to_write {bins write_to_read = {0}; bins read_to_write = {1};}
    endgroup

    function new();
      cg_burst  = new;
      cg_wrap   = new;
      cg_strobe = new;
      cg_bresp  = new;
      cg_rresp  = new;
      cg_slot   = new;
      cg_pair   = new;
      cg_turn   = new;
    endfunction
  endclass

  lx_cov_groups groups = new;

endpackage

module lx_cov
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][2:0] awsize,
    input logic [NUM_PORTS-1:0][1:0] awburst,
    input logic [NUM_PORTS-1:0][7:0] awlen,
    input logic [NUM_PORTS-1:0]      awvalid,
    input logic [NUM_PORTS-1:0]      awready,

    input logic [NUM_PORTS-1:0][AXI_STRB_W-1:0] wstrb,
    input logic [NUM_PORTS-1:0]                 wvalid,
    input logic [NUM_PORTS-1:0]                 wready,

    input logic [NUM_PORTS-1:0][1:0] bresp,
    input logic [NUM_PORTS-1:0]      bvalid,
    input logic [NUM_PORTS-1:0]      bready,

    input logic [NUM_PORTS-1:0][2:0] arsize,
    input logic [NUM_PORTS-1:0][1:0] arburst,
    input logic [NUM_PORTS-1:0][7:0] arlen,
    input logic [NUM_PORTS-1:0]      arvalid,
    input logic [NUM_PORTS-1:0]      arready,

    input logic [NUM_PORTS-1:0][1:0] rresp,
    input logic [NUM_PORTS-1:0]      rvalid,
    input logic [NUM_PORTS-1:0]      rready,

    input logic [NUM_PHASES-1:0][3:0] phy_cmd
);

  localparam logic [2:0] FULL_SIZE = 3'd4;
  localparam logic [1:0] BURST_WRAP = 2'd2;

  // ---------------------------------------------------------------------------
  // AXI bursts, strobes and responses
  // ---------------------------------------------------------------------------
  // A strobe is sparse when its set lanes do not form one run
  function automatic logic [1:0] strobe_class(logic [AXI_STRB_W-1:0] strobe);
    logic [AXI_STRB_W-1:0] filled;
    if (strobe == '0) return 2'd0;
    if (strobe == '1) return 2'd3;
    filled = strobe | (strobe - 1'b1);
    return ((filled + 1'b1) & strobe) != '0 ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [2:0] kind_of(logic [1:0] burst, logic [2:0] size);
    return {burst, size == FULL_SIZE};
  endfunction

  // Every group is sampled by hand, once for each port or slot that has an
  // event in the cycle, so one group sees all three ports of both instances.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (awvalid[p] && awready[p]) begin
          lx_cov_pkg::groups.burst_write = 1'b1;
          lx_cov_pkg::groups.burst_kind  = kind_of(awburst[p], awsize[p]);
          lx_cov_pkg::groups.burst_len   = awlen[p];
          lx_cov_pkg::groups.cg_burst.sample();
          if (awburst[p] == BURST_WRAP) lx_cov_pkg::groups.cg_wrap.sample();
        end
        if (arvalid[p] && arready[p]) begin
          lx_cov_pkg::groups.burst_write = 1'b0;
          lx_cov_pkg::groups.burst_kind  = kind_of(arburst[p], arsize[p]);
          lx_cov_pkg::groups.burst_len   = arlen[p];
          lx_cov_pkg::groups.cg_burst.sample();
          if (arburst[p] == BURST_WRAP) lx_cov_pkg::groups.cg_wrap.sample();
        end
        if (wvalid[p] && wready[p]) begin
          lx_cov_pkg::groups.strobe_kind = strobe_class(wstrb[p]);
          lx_cov_pkg::groups.cg_strobe.sample();
        end
        if (bvalid[p] && bready[p]) begin
          lx_cov_pkg::groups.resp = bresp[p];
          lx_cov_pkg::groups.cg_bresp.sample();
        end
        if (rvalid[p] && rready[p]) begin
          lx_cov_pkg::groups.resp = rresp[p];
          lx_cov_pkg::groups.cg_rresp.sample();
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PHY command slots
  // ---------------------------------------------------------------------------
  logic last_column_valid;
  logic last_column_write;

  always @(posedge clk) begin
    int count;
    int first;
    int second;
    if (!rst_n) begin
      last_column_valid = 1'b0;
    end else begin
      count  = 0;
      first  = 0;
      second = 0;
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (phy_cmd[phase] == CMD_NOP) continue;
        lx_cov_pkg::groups.slot_cmd   = phy_cmd[phase];
        lx_cov_pkg::groups.slot_index = 2'(phase);
        lx_cov_pkg::groups.cg_slot.sample();

        if (count == 0) first = phase;
        else second = phase;
        count++;

        if (cmd_is_column(lx_cmd_e'(phy_cmd[phase]))) begin
          if (last_column_valid && last_column_write != (phy_cmd[phase] == CMD_WR)) begin
            lx_cov_pkg::groups.turn_to_write = phy_cmd[phase] == CMD_WR;
            lx_cov_pkg::groups.cg_turn.sample();
          end
          last_column_valid = 1'b1;
          last_column_write = phy_cmd[phase] == CMD_WR;
        end
      end
      if (count == 2) begin
        lx_cov_pkg::groups.pair_kind  = {phy_cmd[first], phy_cmd[second]};
        lx_cov_pkg::groups.pair_slots = {2'(first), 2'(second)};
        lx_cov_pkg::groups.cg_pair.sample();
      end
    end
  end

endmodule

bind lx_dmc lx_cov u_cov (
    .clk    (clk),
    .rst_n  (rst_n),
    .awsize ({s2_awsize, s1_awsize, s0_awsize}),
    .awburst({s2_awburst, s1_awburst, s0_awburst}),
    .awlen  ({s2_awlen, s1_awlen, s0_awlen}),
    .awvalid({s2_awvalid, s1_awvalid, s0_awvalid}),
    .awready({s2_awready, s1_awready, s0_awready}),
    .wstrb  ({s2_wstrb, s1_wstrb, s0_wstrb}),
    .wvalid ({s2_wvalid, s1_wvalid, s0_wvalid}),
    .wready ({s2_wready, s1_wready, s0_wready}),
    .bresp  ({s2_bresp, s1_bresp, s0_bresp}),
    .bvalid ({s2_bvalid, s1_bvalid, s0_bvalid}),
    .bready ({s2_bready, s1_bready, s0_bready}),
    .arsize ({s2_arsize, s1_arsize, s0_arsize}),
    .arburst({s2_arburst, s1_arburst, s0_arburst}),
    .arlen  ({s2_arlen, s1_arlen, s0_arlen}),
    .arvalid({s2_arvalid, s1_arvalid, s0_arvalid}),
    .arready({s2_arready, s1_arready, s0_arready}),
    .rresp  ({s2_rresp, s1_rresp, s0_rresp}),
    .rvalid ({s2_rvalid, s1_rvalid, s0_rvalid}),
    .rready ({s2_rready, s1_rready, s0_rready}),
    .phy_cmd(phy_cmd)
);
