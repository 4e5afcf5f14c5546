// =============================================================================
// lx_cfg_if.sv : active timing set and global configuration
// =============================================================================

interface lx_cfg_if;
  import lx_pkg::*;

  lx_timing_t timing;
  lx_gcfg_t   gcfg;

  modport src(output timing, output gcfg);
  modport dst(input timing, input gcfg);
endinterface
