// =============================================================================
// lx_fsc_pkg.sv : sequencer command kinds
// =============================================================================

package lx_fsc_pkg;
  import lx_pkg::*;

  localparam int LIST_IDX_W = $clog2(PRE_MR_MAX);
  localparam int SW_IDX_W = $clog2(SW_MR_MAX);

  // MR writes name the source of their address and value
  typedef enum logic [3:0] {
    KIND_NONE,
    KIND_PREA,
    KIND_SRE,
    KIND_PDE,
    KIND_PDX,
    KIND_SRX,
    KIND_DESC,
    KIND_PRE_LIST,
    KIND_SW_LIST,
    KIND_FIRMWARE
  } lx_fsc_kind_e;

endpackage
