// =============================================================================
// lx_ref_if.sv : refresh and power-state requests to the bank machines
// =============================================================================

interface lx_ref_if;
  import lx_pkg::*;

  // Refresh requests, held until acknowledged or withdrawn
  logic                 ref_req;
  logic                 ref_all;
  logic [   BANK_W-1:0] ref_bank;
  logic                 ref_urgent;
  logic                 ref_ack;

  // Idle power states, held until the state is reached
  logic                 pd_req;
  logic                 sr_req;
  logic                 wake_req;

  // Bank state
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0] bank_pending;

  modport refresh(
      output ref_req,
      output ref_all,
      output ref_bank,
      output ref_urgent,
      input ref_ack,
      output pd_req,
      output sr_req,
      output wake_req,
      input bank_open,
      input bank_pending
  );

  modport bank(
      input ref_req,
      input ref_all,
      input ref_bank,
      input ref_urgent,
      output ref_ack,
      input pd_req,
      input sr_req,
      input wake_req,
      output bank_open,
      output bank_pending
  );
endinterface
