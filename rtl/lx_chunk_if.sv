// =============================================================================
// lx_chunk_if.sv : read and write chunk requests of one port
// =============================================================================

interface lx_chunk_if;
  import lx_pkg::*;

  // Read requester
  logic      rd_valid;
  lx_chunk_t rd_chunk;
  logic      rd_ready;

  // Write requester
  logic      wr_valid;
  lx_chunk_t wr_chunk;
  logic      wr_ready;

  // Every write-buffer slot of the port is taken
  logic      wbuf_full;

  modport port(
      output rd_valid,
      output rd_chunk,
      input rd_ready,
      output wr_valid,
      output wr_chunk,
      input wr_ready,
      output wbuf_full
  );

  modport sched(
      input rd_valid,
      input rd_chunk,
      output rd_ready,
      input wr_valid,
      input wr_chunk,
      output wr_ready,
      input wbuf_full
  );
endinterface
