// dnb_axis_sink: AXI4-Stream receiver on a die's stream output (m_axis, clocking block slv_cb).
// TREADY is high with probability ready_pct per cycle (0 while the port is in reset). Every
// transfer is captured at its handshake (fields, cycle of the port's clock counted from the start
// of run(), die) and given to the listeners; with keep set it is also stored in received[$]. The
// sink fails the test on a TSTRB bit set where TKEEP is 0 (AXI4-Stream reserved combination) when
// check_strb is set.
class dnb_axis_sink extends dnb_component;

  // Knobs
  int ready_pct = 100;
  bit keep = 1'b0;
  bit check_strb = 1'b1;

  dnb_pkg::cfg_t cfg;
  axis_vif_t vif;
  longint cycle = 0;
  longint received_count = 0;
  dnb_axis_txn received[$];

  protected dnb_axis_listener listeners[$];
  protected bit ready_q = 1'b0;

  function new(string name, int die, dnb_pkg::cfg_t die_cfg, axis_vif_t port);
    super.new(name, die);
    this.cfg = die_cfg;
    this.vif = port;
  endfunction

  function void add_listener(dnb_axis_listener l);
    listeners.push_back(l);
  endfunction

  virtual task run();
    vif.drive_idle_slv();
    forever begin
      @(vif.slv_cb);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        vif.drive_idle_slv();
        ready_q = 1'b0;
      end else begin
        if (ready_q && vif.slv_cb.tvalid === 1'b1) begin
          dnb_axis_txn t;
          t = new();
          t.data = vif.slv_cb.tdata;
          t.strb = vif.slv_cb.tstrb;
          t.keep = vif.slv_cb.tkeep;
          t.last = vif.slv_cb.tlast;
          t.tid = vif.slv_cb.tid;
          t.tdest = vif.slv_cb.tdest;
          t.tuser = vif.slv_cb.tuser;
          t.cycle = cycle;
          t.die = die;
          received_count++;
          if (check_strb && (t.strb & ~t.keep) != 0) begin
            fail($sformatf("TSTRB set where TKEEP is 0: %s", t.to_string()));
          end
          if (keep) received.push_back(t);
          foreach (listeners[i]) listeners[i].write(t);
        end
        ready_q = int'($urandom_range(99, 0)) < ready_pct;
        vif.slv_cb.tready <= ready_q;
      end
    end
  endtask

  virtual function void report();
    info($sformatf("%0d transfers received", received_count));
  endfunction

endclass
