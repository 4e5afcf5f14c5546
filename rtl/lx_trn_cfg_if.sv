// =============================================================================
// lx_trn_cfg_if.sv : engine configuration from the registers
// =============================================================================

interface lx_trn_cfg_if;
  import lx_trn_pkg::*;

  lx_trn_cfg_t trn;

  modport regs(output trn);
  modport dst(input trn);
endinterface
