// =============================================================================
// lx_fsc_formal.sv : proof top for self-refresh entry of lx_fsc
// =============================================================================

module lx_fsc_formal
  import lx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and tables
    input lx_timing_t timing,
    input lx_gcfg_t   gcfg,
    input lx_point_t  tab,

    // Drain flags and the other units
    input logic    [NUM_PORTS-1:0] port_busy,
    input logic    [NUM_PORTS-1:0] port_req,
    input logic                    sched_empty,
    input logic                    phy_busy,
    input logic                    cmd_ack,
    input lx_pwr_e                 pwr_state,
    input logic                    mrr_valid,
    input logic    [     MR_W-1:0] mrr_data,
    input logic                    ref_catchup_done,
    input logic                    load_ca_done,
    input logic                    load_done,
    input logic                    fw_init_req,
    input logic    [  POINT_W-1:0] fw_boot_point,
    input logic                    fw_mr_req,
    input logic                    fw_mr_read,
    input logic    [     MR_W-1:0] fw_mr_addr,
    input logic    [     MR_W-1:0] fw_mr_data,
    input logic                    trn_quiet,
    input logic                    ref_paid,
    input logic                    ref_revoke,
    input logic                    dly_busy,

    // Pins
    input logic [        1:0] role_i,
    input logic               dvfs_req_i,
    input logic [POINT_W-1:0] dvfs_point_i,
    input logic               pmic_ack_i,
    input logic               pmic_nack_i,
    input logic               clkc_ack_i,
    input logic               clkc_nack_i,
    input logic               peer_req_i,
    input logic [POINT_W-1:0] peer_point_i,
    input logic               peer_tag_i,
    input logic [        1:0] peer_cmd_i,
    input logic               peer_park_i,
    input logic               peer_done_i,
    input logic               trn_req_i
);

  lx_cfg_if cfg ();
  lx_seq_if seq ();

  assign cfg.timing           = timing;
  assign cfg.gcfg             = gcfg;
  assign seq.tab              = tab;
  assign seq.port_busy        = port_busy;
  assign seq.port_req         = port_req;
  assign seq.sched_empty      = sched_empty;
  assign seq.phy_busy         = phy_busy;
  assign seq.cmd_ack          = cmd_ack;
  assign seq.pwr_state        = pwr_state;
  assign seq.mrr_valid        = mrr_valid;
  assign seq.mrr_data         = mrr_data;
  assign seq.ref_catchup_done = ref_catchup_done;
  assign seq.load_ca_done     = load_ca_done;
  assign seq.load_done        = load_done;
  assign seq.fw_init_req      = fw_init_req;
  assign seq.fw_boot_point    = fw_boot_point;
  assign seq.fw_mr_req        = fw_mr_req;
  assign seq.fw_mr_read       = fw_mr_read;
  assign seq.fw_mr_addr       = fw_mr_addr;
  assign seq.fw_mr_data       = fw_mr_data;
  assign seq.trn_quiet        = trn_quiet;
  assign seq.ref_paid         = ref_paid;
  assign seq.ref_revoke       = ref_revoke;
  assign seq.dly_busy         = dly_busy;

  logic                  dvfs_ack_o;
  logic    [        5:0] dvfs_status_o;
  logic                  pmic_req_o;
  logic    [        7:0] pmic_vsel_o;
  logic                  clkc_req_o;
  logic    [        7:0] clkc_sel_o;
  logic                  peer_req_o;
  logic    [POINT_W-1:0] peer_point_o;
  logic                  peer_tag_o;
  logic    [        1:0] peer_cmd_o;
  logic                  peer_park_o;
  logic                  peer_done_o;
  logic                  dram_reset_n_o;
  lx_evt_t               evt_o;
  logic                  trn_grant_o;
  logic                  trn_revoke_o;
  logic                  trn_change_o;
  logic    [   MR_W-1:0] trn_desc_value_o;

  lx_fsc u_fsc (
      .clk             (clk),
      .rst_in_n        (rst_n),
      .cfg             (cfg),
      .seq             (seq),
      .role_i          (role_i),
      .dvfs_req_i      (dvfs_req_i),
      .dvfs_point_i    (dvfs_point_i),
      .dvfs_ack_o      (dvfs_ack_o),
      .dvfs_status_o   (dvfs_status_o),
      .pmic_req_o      (pmic_req_o),
      .pmic_vsel_o     (pmic_vsel_o),
      .pmic_ack_i      (pmic_ack_i),
      .pmic_nack_i     (pmic_nack_i),
      .clkc_req_o      (clkc_req_o),
      .clkc_sel_o      (clkc_sel_o),
      .clkc_ack_i      (clkc_ack_i),
      .clkc_nack_i     (clkc_nack_i),
      .peer_req_o      (peer_req_o),
      .peer_point_o    (peer_point_o),
      .peer_tag_o      (peer_tag_o),
      .peer_cmd_o      (peer_cmd_o),
      .peer_park_o     (peer_park_o),
      .peer_done_o     (peer_done_o),
      .peer_req_i      (peer_req_i),
      .peer_point_i    (peer_point_i),
      .peer_tag_i      (peer_tag_i),
      .peer_cmd_i      (peer_cmd_i),
      .peer_park_i     (peer_park_i),
      .peer_done_i     (peer_done_i),
      .trn_req_i       (trn_req_i),
      .trn_grant_o     (trn_grant_o),
      .trn_revoke_o    (trn_revoke_o),
      .trn_change_o    (trn_change_o),
      .trn_desc_value_o(trn_desc_value_o),
      .dram_reset_n_o  (dram_reset_n_o),
      .evt_o           (evt_o)
  );

  // ---------------------------------------------------------------------------
  // Property
  // ---------------------------------------------------------------------------
  logic first = 1'b1;
  logic second = 1'b1;
  logic drained;

  always_ff @(posedge clk) begin
    first  <= 1'b0;
    second <= first;
  end

  assign drained = seq.sched_empty && !(|seq.port_busy) && !seq.phy_busy;

  always_comb begin
    // Two cycles, because the unit registers its reset before use
    if (first || second) assume (!rst_n);
  end

  // Self-refresh entry is requested only with admission stopped and every
  // drain flag clear, whatever the other units report
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!(seq.cmd_req && (seq.cmd == CMD_SRE)) || (seq.adm_stop && drained));
    end
  end

endmodule
