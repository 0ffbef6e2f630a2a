// dnb_apb_driver: APB4 manager of one die's register port. read(), write() and poll() run one
// access each (setup phase, then access phase until PREADY, at most apb_timeout cycles), one at a
// time (a semaphore orders callers of several threads), and check PSLVERR against the caller's
// expectation: a mismatch, or no PREADY in time, fails the test. poll() repeats a read until a
// masked value matches, at most max_reads times with interval idle cycles between reads, and
// returns whether it matched. Accesses wait until the port's reset (pclk domain) is released.
class dnb_apb_driver extends dnb_component;

  apb_vif_t vif;
  int timeout;
  int reads = 0;
  int writes = 0;
  protected std::semaphore bus;

  function new(string name, int die, apb_vif_t vif, int timeout);
    super.new(name, die);
    this.vif = vif;
    this.timeout = timeout;
    bus = new(1);
  endfunction

  virtual task run();
    vif.drive_idle_mst();
  endtask

  // One access; returns PRDATA and PSLVERR.
  task access (bit is_write, reg_addr_t addr, reg_data_t wdata, logic [3:0] strb,
               output reg_data_t rdata, output bit slverr);
    int waited;
    bus.get(1);
    while (vif.rst_n !== 1'b1) @(vif.mst_cb);
    // Setup phase
    vif.mst_cb.psel <= 1'b1;
    vif.mst_cb.penable <= 1'b0;
    vif.mst_cb.pwrite <= is_write;
    vif.mst_cb.paddr <= addr;
    vif.mst_cb.pwdata <= is_write ? wdata : '0;
    vif.mst_cb.pstrb <= is_write ? strb : '0;
    vif.mst_cb.pprot <= '0;
    @(vif.mst_cb);
    // Access phase
    vif.mst_cb.penable <= 1'b1;
    waited = 0;
    do begin
      @(vif.mst_cb);
      waited++;
      if (waited > timeout) begin
        fail($sformatf(
             "no PREADY within %0d cycles (%s 0x%03h)", timeout, is_write ? "write" : "read", addr
             ));
      end
    end while (vif.mst_cb.pready !== 1'b1);
    rdata  = vif.mst_cb.prdata;
    slverr = vif.mst_cb.pslverr;
    vif.mst_cb.psel <= 1'b0;
    vif.mst_cb.penable <= 1'b0;
    if (is_write) writes++;
    else reads++;
    if ($isunknown(slverr) || (!is_write && $isunknown(rdata))) begin
      fail($sformatf("unknown PSLVERR or PRDATA (%s 0x%03h)", is_write ? "write" : "read", addr));
    end
    info($sformatf(
         "%s 0x%03h = 0x%08h%s",
         is_write ? "write" : "read",
         addr,
         is_write ? wdata : rdata,
         slverr ? " PSLVERR" : ""
         ), 3);
    bus.put(1);
  endtask

  task read(reg_addr_t addr, output reg_data_t data, input bit expect_err = 1'b0);
    bit slverr;
    access (1'b0, addr, '0, '0, data, slverr);
    if (slverr != expect_err) begin
      fail($sformatf("read 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    end
  endtask

  task write(reg_addr_t addr, reg_data_t data, logic [3:0] strb = 4'hF, bit expect_err = 1'b0);
    bit slverr;
    reg_data_t unused;
    access (1'b1, addr, data, strb, unused, slverr);
    if (slverr != expect_err) begin
      fail($sformatf("write 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
    end
  endtask

  // Read until (data & mask) == value; at most max_reads reads, interval cycles apart.
  task poll(reg_addr_t addr, reg_data_t mask, reg_data_t value, int max_reads, int interval,
            output reg_data_t data, output bit matched);
    matched = 1'b0;
    for (int i = 0; i < max_reads; i++) begin
      read(addr, data);
      if ((data & mask) == value) begin
        matched = 1'b1;
        return;
      end
      repeat (interval) @(vif.mst_cb);
    end
  endtask

  virtual function void report();
    info($sformatf("%0d reads, %0d writes", reads, writes));
  endfunction

endclass
