// =============================================================================
// lx_wbuf_if.sv : write-buffer read port of one AXI port
// =============================================================================

interface lx_wbuf_if;
  import lx_pkg::*;

  // Request; data and mask follow one cycle later
  logic                  rd_en;
  logic [    SLOT_W-1:0] rd_slot;
  logic [    BEAT_W-1:0] rd_beat;
  logic                  rd_release;

  logic [AXI_DATA_W-1:0] rd_data;
  logic [AXI_STRB_W-1:0] rd_mask;

  modport phyif(
      output rd_en,
      output rd_slot,
      output rd_beat,
      output rd_release,
      input rd_data,
      input rd_mask
  );

  modport port(
      input rd_en,
      input rd_slot,
      input rd_beat,
      input rd_release,
      output rd_data,
      output rd_mask
  );
endinterface
