// =============================================================================
// lx_fw_seq.svh : firmware bring-up over APB
// =============================================================================

class lx_fw_seq;

  lx_apb_driver        apb;

  // ---------------------------------------------------------------------------
  // Global settings written before INIT
  // ---------------------------------------------------------------------------
  bit                  map_brc;
  bit                  map_xor;
  int                  wm_high;
  int                  wm_low;
  int                  age_cap;
  bit           [ 5:0] qos;
  int                  page_idle;
  bit                  ref_all_bank;
  int                  ref_rate;
  int                  ref_postpone;
  int                  ref_pullin;
  int                  pd_idle;
  bit                  sr_enable;
  int                  sr_idle;
  int                  init_t1;
  int                  init_t3;
  int                  init_t5;
  int                  to_drain;
  int                  to_handshake;
  int                  to_peer;
  bit           [31:0] event_mask;
  bit           [31:0] error_mask;
  int                  init_limit;
  longint              not_done_time;

  function new(lx_apb_driver apb);
    this.apb     = apb;
    map_brc      = 1'b0;
    map_xor      = 1'b0;
    wm_high      = 24;
    wm_low       = 8;
    age_cap      = 256;
    qos          = '0;
    page_idle    = 64;
    ref_all_bank = 1'b0;
    ref_rate     = RATE_ONE;
    ref_postpone = 64;
    ref_pullin   = 64;
    pd_idle      = 0;
    sr_enable    = 1'b0;
    sr_idle      = 0;
    init_t1      = 40;
    init_t3      = 40;
    init_t5      = 20;
    to_drain     = 20000;
    to_handshake = 4000;
    to_peer      = 20000;
    event_mask   = ST_EVENT_BITS;
    error_mask   = ST_ERROR_BITS;
    init_limit   = 2000;
  endfunction

  function bit [APB_ADDR_W-1:0] table_address(int point, int offset);
    return TAB_BASE + APB_ADDR_W'(point) * TAB_STRIDE + APB_ADDR_W'(offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task write_table(int point);
    for (int offset = 0; offset < int'(TAB_STRIDE); offset += 4) begin
      if (lx_tb_points_pkg::table_offset_valid(offset))
        apb.write(table_address(point, offset), lx_tb_points_pkg::table_word(point, offset));
    end
  endtask

  task check_table(int point);
    for (int offset = 0; offset < int'(TAB_STRIDE); offset += 4) begin
      if (lx_tb_points_pkg::table_offset_valid(offset))
        apb.read_check(table_address(point, offset), lx_tb_points_pkg::table_word(point, offset));
    end
  endtask

  task write_globals();
    apb.write(REG_ADDRMAP, {30'h0, map_xor, map_brc});
    apb.write(REG_QUEUE, {6'h0, 10'(age_cap), 2'h0, 6'(wm_low), 2'h0, 6'(wm_high)});
    apb.write(REG_QOS, {26'h0, qos});
    apb.write(REG_PAGE, 32'(page_idle));
    apb.write(REG_REFCTL, {
              9'h0, 7'(ref_pullin), 1'b0, 7'(ref_postpone), 4'h0, 3'(ref_rate), ref_all_bank});
    apb.write(REG_PDCTL, 32'(pd_idle));
    apb.write(REG_SRCTL, {sr_enable, 7'h0, 24'(sr_idle)});
    apb.write(REG_INIT_T1, 32'(init_t1));
    apb.write(REG_INIT_T3, 32'(init_t3));
    apb.write(REG_INIT_T5, 32'(init_t5));
    apb.write(REG_SPDESC, {
              17'h0,
              3'(lx_tb_points_pkg::SP_OP_BIT),
              1'b0,
              3'(lx_tb_points_pkg::SP_WR_BIT),
              lx_tb_points_pkg::SP_ADDR
              });
    apb.write(REG_TO_DRAIN, 32'(to_drain));
    apb.write(REG_TO_HS, 32'(to_handshake));
    apb.write(REG_TO_PEER, 32'(to_peer));
    apb.write(REG_IRQ_EVENT_MASK, event_mask);
    apb.write(REG_IRQ_ERROR_MASK, error_mask);
  endtask

  task start_init(int boot_point);
    not_done_time = lx_now();
    apb.write(REG_INIT, 32'h100 | 32'(boot_point));
  endtask

  // Keeps the sample time of the last STATE read without INIT_DONE
  task wait_init(int boot_point);
    bit [31:0] state;
    int        tries = 0;
    forever begin
      apb.read(REG_STATE, state);
      if (state[0]) break;
      not_done_time = apb.last_sample_time;
      tries++;
      if (tries >= init_limit) begin
        lx_error($sformatf(
                 "i%0d INIT_DONE not set after %0d reads, STATE %08h", apb.inst, tries, state));
        return;
      end
    end
    if (state[3:2] != 2'(boot_point))
      lx_error($sformatf(
               "i%0d STATE.POINT %0d after INIT with point %0d", apb.inst, state[3:2], boot_point));
  endtask

  // Whole bring-up: tables, globals, INIT and wait for INIT_DONE
  task bring_up(int boot_point);
    bit [31:0] id;
    apb.read(REG_ID, id);
    if (id != ID_VALUE) lx_error($sformatf("i%0d ID %08h, expected %08h", apb.inst, id, ID_VALUE));
    for (int point = 0; point < NUM_POINTS; point++) write_table(point);
    write_globals();
    start_init(boot_point);
    wait_init(boot_point);
  endtask

endclass
