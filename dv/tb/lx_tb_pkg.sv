// =============================================================================
// lx_tb_pkg.sv : top-level testbench classes
// =============================================================================

package lx_tb_pkg;

  import lx_pkg::*;
  import lx_tb_points_pkg::*;

  // ---------------------------------------------------------------------------
  // AXI encodings
  // ---------------------------------------------------------------------------
  localparam int AXI_IDS = 1 << AXI_ID_W;

  localparam bit [1:0] AXI_FIXED = 2'd0;
  localparam bit [1:0] AXI_INCR = 2'd1;
  localparam bit [1:0] AXI_WRAP = 2'd2;

  localparam bit [1:0] AXI_OKAY = 2'd0;
  localparam bit [1:0] AXI_EXOKAY = 2'd1;
  localparam bit [1:0] AXI_SLVERR = 2'd2;
  localparam bit [1:0] AXI_DECERR = 2'd3;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  int error_count = 0;
  int error_limit = 30;

  function automatic longint lx_now();
    return longint'($time);
  endfunction

  function automatic void lx_error(string message);
    error_count++;
    $display("ERROR %0t: %s", $time, message);
    if (error_count >= error_limit) begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "error limit reached");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cover points, printed at the end of a test
  // ---------------------------------------------------------------------------
  longint cover_count[string];

  function automatic void lx_cover(string name, longint count = 1);
    if (cover_count.exists(name)) cover_count[name] += count;
    else cover_count[name] = count;
  endfunction

  function automatic void lx_cover_report();
    foreach (cover_count[name]) $display("cover %-24s %0d", name, cover_count[name]);
  endfunction

  `include "lx_axi_txn.svh"
  `include "lx_ref_model.svh"
  `include "lx_axi_master.svh"
  `include "lx_traffic.svh"
  `include "lx_apb_driver.svh"
  `include "lx_fw_seq.svh"

endpackage
