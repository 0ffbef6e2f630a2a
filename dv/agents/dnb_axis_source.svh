// dnb_axis_source: AXI4-Stream transmitter on a die's stream input (s_axis, clocking block
// mst_cb). put() queues a transfer; transfers go out in put order, TVALID held with its payload
// until TREADY. Before a transfer TVALID stays low for 1..gap_max cycles gap_pct percent of the
// time. Listeners get each transfer at its handshake, with cycle set (the port's clock, counted
// from the start of run()). drain() waits until every queued transfer has been taken. A reset of
// the port after its first release with transfers pending fails the test.
class dnb_axis_source extends dnb_component;

  // Knobs
  int gap_pct = 0;
  int gap_max = 4;
  bit allow_reset = 1'b0;

  dnb_pkg::cfg_t cfg;
  axis_vif_t vif;
  longint cycle = 0;
  longint sent = 0;
  longint abandoned = 0;
  longint busy_cycles = 0;
  longint stalled_cycles = 0;

  protected dnb_axis_listener listeners[$];
  protected dnb_axis_txn q[$];
  protected bit valid_q = 1'b0;
  protected int gap = 0;
  protected bit released = 1'b0;

  function new(string name, int die, dnb_pkg::cfg_t die_cfg, axis_vif_t port);
    super.new(name, die);
    this.cfg = die_cfg;
    this.vif = port;
  endfunction

  function void add_listener(dnb_axis_listener l);
    listeners.push_back(l);
  endfunction

  function void put(dnb_axis_txn t);
    if (t == null) fail("put(null)");
    t.die = die;
    q.push_back(t);
  endfunction

  function int pending();
    return q.size();
  endfunction

  virtual task run();
    vif.drive_idle_mst();
    forever begin
      @(vif.mst_cb);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        if (released && q.size() != 0) begin
          if (!allow_reset) begin
            fail("port reset with transfers pending (reset under traffic is not supported)");
          end
          abandoned += longint'(q.size());
          q.delete();
        end
        vif.drive_idle_mst();
        valid_q = 1'b0;
      end else begin
        released = 1'b1;
        if (valid_q) busy_cycles++;
        if (valid_q && vif.mst_cb.tready !== 1'b1) stalled_cycles++;
        if (valid_q && vif.mst_cb.tready === 1'b1) begin
          dnb_axis_txn t;
          t = q.pop_front();
          t.cycle = cycle;
          sent++;
          valid_q = 1'b0;
          foreach (listeners[i]) listeners[i].write(t);
          gap = (gap_max > 0 && int'($urandom_range(99, 0)) < gap_pct) ?
              int'($urandom_range(unsigned'(gap_max), 1)) : 0;
        end
        if (!valid_q) begin
          if (gap > 0) begin
            gap--;
          end else if (q.size() != 0) begin
            vif.mst_cb.tdata <= q[0].data;
            vif.mst_cb.tstrb <= q[0].strb;
            vif.mst_cb.tkeep <= q[0].keep;
            vif.mst_cb.tlast <= q[0].last;
            vif.mst_cb.tid   <= q[0].tid;
            vif.mst_cb.tdest <= q[0].tdest;
            vif.mst_cb.tuser <= q[0].tuser;
            valid_q = 1'b1;
          end
          vif.mst_cb.tvalid <= valid_q;
        end
      end
    end
  endtask

  virtual task drain(int max_cycles);
    int waited;
    waited = 0;
    while (q.size() != 0) begin
      @(vif.mst_cb);
      waited++;
      if (waited > max_cycles) begin
        fail($sformatf("drain: %0d transfers not taken after %0d cycles", q.size(), max_cycles));
      end
    end
  endtask

  virtual function void report();
    if (q.size() != 0) fail($sformatf("%0d transfers not sent at the end of the test", q.size()));
    info($sformatf("%0d transfers sent", sent));
  endfunction

endclass
