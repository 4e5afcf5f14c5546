// =============================================================================
// lx_apb_driver.svh : APB4 register access with PSLVERR check
// =============================================================================

class lx_apb_driver;

  localparam int WAIT_LIMIT = 64;

  virtual lx_apb_if vif;
  int               inst;
  longint           transfers;
  longint           errors_seen;
  longint           last_sample_time;
  semaphore         bus;

  function new(virtual lx_apb_if vif, int inst);
    this.vif  = vif;
    this.inst = inst;
    bus       = new(1);
  endfunction

  task idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  // One transfer. With aligned set the caller is already at a clock edge, so
  // the setup phase starts in the next cycle.
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                bit [APB_DATA_W/8-1:0] strb, output bit [APB_DATA_W-1:0] rdata, output bit slverr,
                input bit aligned = 1'b0);
    int waits;
    bus.get(1);
    if (!aligned) @(posedge vif.clk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= write;
    vif.paddr   <= addr;
    vif.pwdata  <= write ? wdata : 32'($urandom);
    vif.pstrb   <= write ? strb : '0;
    vif.pprot   <= 3'b010;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
      if (waits > WAIT_LIMIT) begin
        lx_error($sformatf(
                 "i%0d APB %s %03h: no PREADY in %0d cycles",
                 inst,
                 write ? "write" : "read",
                 addr,
                 WAIT_LIMIT
                 ));
        break;
      end
    end while (!vif.pready);
    rdata            = vif.prdata;
    slverr           = vif.pslverr;
    last_sample_time = lx_now();
    transfers++;
    if (slverr) errors_seen++;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    bus.put(1);
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, bit expect_error = 1'b0,
             bit [APB_DATA_W/8-1:0] strb = '1, bit aligned = 1'b0);
    bit [APB_DATA_W-1:0] unused;
    bit                  slverr;
    transfer(1'b1, addr, data, strb, unused, slverr, aligned);
    if (slverr != expect_error)
      lx_error($sformatf(
               "i%0d APB write %03h = %08h: PSLVERR %0b, expected %0b",
               inst,
               addr,
               data,
               slverr,
               expect_error
               ));
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data,
            input bit expect_error = 1'b0, input bit aligned = 1'b0);
    bit slverr;
    transfer(1'b0, addr, '0, '0, data, slverr, aligned);
    if (slverr != expect_error)
      lx_error($sformatf(
               "i%0d APB read %03h: PSLVERR %0b, expected %0b", inst, addr, slverr, expect_error));
  endtask

  task read_check(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] expected,
                  bit [APB_DATA_W-1:0] mask = '1);
    bit [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      lx_error(
          $sformatf(
          "i%0d APB read %03h = %08h, expected %08h mask %08h", inst, addr, data, expected, mask));
  endtask

  // Polls until the masked bits equal the value, failing after the limit
  task poll(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] mask, bit [APB_DATA_W-1:0] value,
            int limit, output bit [APB_DATA_W-1:0] data);
    int tries = 0;
    forever begin
      read(addr, data);
      if ((data & mask) == value) return;
      tries++;
      if (tries >= limit) begin
        lx_error($sformatf(
                 "i%0d APB poll %03h: %08h after %0d reads, waiting for %08h mask %08h",
                 inst,
                 addr,
                 data,
                 tries,
                 value,
                 mask
                 ));
        return;
      end
    end
  endtask

endclass
