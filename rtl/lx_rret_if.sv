// =============================================================================
// lx_rret_if.sv : read beats returned to the reorder buffers
// =============================================================================

interface lx_rret_if;
  import lx_pkg::*;

  logic                  valid;
  logic [    PORT_W-1:0] port_idx;
  logic [    SLOT_W-1:0] slot;
  logic [    BEAT_W-1:0] beat;
  logic [AXI_DATA_W-1:0] data;
  logic                  err;
  logic                  last;

  modport phyif(
      output valid,
      output port_idx,
      output slot,
      output beat,
      output data,
      output err,
      output last
  );

  modport port(
      input valid,
      input port_idx,
      input slot,
      input beat,
      input data,
      input err,
      input last
  );
endinterface
