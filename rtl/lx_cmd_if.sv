// =============================================================================
// lx_cmd_if.sv : decoded commands in four phase slots
// =============================================================================

interface lx_cmd_if;
  import lx_pkg::*;

  // Empty slots carry CMD_NOP
  lx_cmd_t [NUM_PHASES-1:0] slot;

  modport bank(output slot);
  modport phyif(input slot);
endinterface
