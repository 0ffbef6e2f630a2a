// dnb_axi_master: AXI4 manager on a die's subordinate port (s_axi, clocking block mst_cb). put()
// queues a write or a read; writes go out on AW and W, reads on AR, each channel in put order.
// AW and W run independently: a write's W beats start either after its AW handshake or, for a
// share w_lead_pct of the writes, as soon as they are at the head of the W queue, possibly before
// the AW is offered (AXI4 lets a manager offer W first; the DUT's subordinate holds WREADY low
// until it has the AW). AW never waits for W. Random gaps (valid low) before an AW, AR or W beat:
// *_gap_pct percent of the time, 1 to *_gap_max cycles. At most max_wr_outstanding writes and
// max_rd_outstanding reads are outstanding (from AWVALID or ARVALID to the response).
// Responses: BREADY and RREADY are high with probability bready_pct and rready_pct per cycle. A B
// completes the oldest outstanding write of its BID, an R beat extends the oldest outstanding read
// of its RID (reads of different IDs may interleave); the agent fails the test on a B or R without
// an outstanding request of that ID, a B before the write's last W beat, or an RLAST not on beat
// ARLEN. Listeners: request listeners get each transaction at its AW or AR handshake (in issue
// order), done listeners at its B or last R handshake with resp (and buser, ruser, read data) and
// end_cycle filled; both get the object given to put(). Cycles are cycles of the port's clock
// counted from the start of run(). One clocked loop samples every handshake of the edge (responses
// first) and then drives the next values. A reset of the port after its first release with
// transactions pending fails the test, unless allow_reset is set: then every transaction put and
// not completed is dropped without a response (counted in abandoned).
class dnb_axi_master extends dnb_component;

  // Knobs
  int max_wr_outstanding = 64;
  int max_rd_outstanding = 64;
  int aw_gap_pct = 0;
  int aw_gap_max = 4;
  int w_gap_pct = 0;
  int w_gap_max = 4;
  int ar_gap_pct = 0;
  int ar_gap_max = 4;
  int w_lead_pct = 50;
  int bready_pct = 100;
  int rready_pct = 100;
  bit allow_reset = 1'b0;

  dnb_pkg::cfg_t cfg;
  s_axi_vif_t vif;
  longint cycle = 0;

  // Statistics
  longint writes_put = 0;
  longint reads_put = 0;
  longint writes_done = 0;
  longint reads_done = 0;
  longint w_beats = 0;
  longint r_beats = 0;
  longint abandoned = 0;

  protected dnb_axi_listener request_listeners[$];
  protected dnb_axi_listener done_listeners[$];
  protected dnb_axi_txn wr_q[$];  // writes whose AW is not yet offered
  protected dnb_axi_txn w_q[$];  // writes whose W beats are not all handed over
  protected dnb_axi_txn rd_q[$];  // reads whose AR is not yet offered
  protected dnb_axi_txn wr_pend[int][$];  // per AWID: AW handshake done, B awaited
  protected dnb_axi_txn rd_pend[int][$];  // per ARID: AR handshake done, last R awaited
  protected int wr_outstanding = 0;
  protected int rd_outstanding = 0;
  protected dnb_axi_txn aw_cur;
  protected dnb_axi_txn w_cur;
  protected dnb_axi_txn ar_cur;
  protected int w_beat = 0;
  protected bit aw_valid_q = 1'b0;
  protected bit w_valid_q = 1'b0;
  protected bit ar_valid_q = 1'b0;
  protected bit bready_q = 1'b0;
  protected bit rready_q = 1'b0;
  protected int aw_gap = 0;
  protected int w_gap = 0;
  protected int ar_gap = 0;
  protected bit released = 1'b0;

  function new(string name, int die, dnb_pkg::cfg_t die_cfg, s_axi_vif_t port);
    super.new(name, die);
    this.cfg = die_cfg;
    this.vif = port;
  endfunction

  function void add_request_listener(dnb_axi_listener l);
    request_listeners.push_back(l);
  endfunction

  function void add_done_listener(dnb_axi_listener l);
    done_listeners.push_back(l);
  endfunction

  // Queue a transaction. A write needs AWLEN + 1 entries in data, strb and wuser; a read's data,
  // resp and ruser are cleared. The ID must fit the die's ID width.
  function void put(dnb_axi_txn t);
    if (t == null) fail("put(null)");
    if (int'(t.id) >= (1 << cfg.axi_id_w)) begin
      fail($sformatf("ID %0h does not fit the die's %0d ID bits", t.id, cfg.axi_id_w));
    end
    t.die = die;
    t.aw_done = 1'b0;
    t.w_done = 1'b0;
    t.resp.delete();
    t.ruser.delete();
    t.start_cycle = 0;
    t.accept_cycle = 0;
    t.end_cycle = 0;
    if (t.is_write) begin
      if (t.data.size() != t.beats() || t.strb.size() != t.beats() ||
          t.wuser.size() != t.beats()) begin
        fail($sformatf(
             "write with AWLEN %0d has %0d data, %0d strobe and %0d WUSER beats",
             t.len,
             t.data.size(),
             t.strb.size(),
             t.wuser.size()
             ));
      end
      t.w_lead = int'($urandom_range(99, 0)) < w_lead_pct;
      // A W burst with a misplaced WLAST waits for its AW: ahead of its AW a burst is framed by
      // WLAST alone (AXI4), and the subordinate's count could not be checked.
      if (t.wlast_beat >= 0) t.w_lead = 1'b0;
      wr_q.push_back(t);
      w_q.push_back(t);
      writes_put++;
    end else begin
      t.data.delete();
      t.strb.delete();
      t.wuser.delete();
      t.w_lead = 1'b0;
      rd_q.push_back(t);
      reads_put++;
    end
  endfunction

  // Transactions put and not yet completed (0: the agent is idle).
  function int pending();
    return wr_q.size() + rd_q.size() + wr_outstanding + rd_outstanding;
  endfunction

  protected function bit busy();
    return pending() != 0 || w_q.size() != 0;
  endfunction

  protected function int gap(int pct, int max_cycles);
    if (max_cycles < 1 || int'($urandom_range(99, 0)) >= pct) return 0;
    return int'($urandom_range(unsigned'(max_cycles), 1));
  endfunction

  protected function bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  virtual task run();
    vif.drive_idle_mst();
    forever begin
      @(vif.mst_cb);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        if (released && (busy() || aw_valid_q || w_valid_q || ar_valid_q)) begin
          if (!allow_reset) begin
            fail("port reset with transactions pending (reset under traffic is not supported)");
          end
          forget_all();
        end
        vif.drive_idle_mst();
        aw_valid_q = 1'b0;
        w_valid_q  = 1'b0;
        ar_valid_q = 1'b0;
        bready_q   = 1'b0;
        rready_q   = 1'b0;
      end else begin
        released = 1'b1;
        sample ();
        drive();
      end
    end
  endtask

  // Reset under traffic (allow_reset): everything put and not completed is dropped.
  protected function void forget_all();
    abandoned += longint'(pending());
    wr_q.delete();
    w_q.delete();
    rd_q.delete();
    wr_pend.delete();
    rd_pend.delete();
    wr_outstanding = 0;
    rd_outstanding = 0;
    aw_cur = null;
    w_cur = null;
    ar_cur = null;
    w_beat = 0;
    aw_gap = 0;
    w_gap = 0;
    ar_gap = 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Handshakes of the edge just passed. Responses are handled before the requests of the same
  // edge, so a B or R in the cycle of its own last W or AR handshake is seen as too early.
  // ---------------------------------------------------------------------------------------------
  protected function void sample ();
    if (bready_q && vif.mst_cb.bvalid === 1'b1) begin
      take_b(int'(vif.mst_cb.bid) & ((1 << cfg.axi_id_w) - 1), vif.mst_cb.bresp, vif.mst_cb.buser);
    end
    if (rready_q && vif.mst_cb.rvalid === 1'b1) begin
      take_r(int'(vif.mst_cb.rid) & ((1 << cfg.axi_id_w) - 1), vif.mst_cb.rdata, vif.mst_cb.rresp,
             vif.mst_cb.rlast, vif.mst_cb.ruser);
    end
    if (aw_valid_q && vif.mst_cb.awready === 1'b1) begin
      aw_valid_q = 1'b0;
      aw_cur.aw_done = 1'b1;
      aw_cur.accept_cycle = cycle;
      wr_pend[int'(aw_cur.id)].push_back(aw_cur);
      foreach (request_listeners[i]) request_listeners[i].write(aw_cur);
      aw_cur = null;
      aw_gap = gap(aw_gap_pct, aw_gap_max);
    end
    if (w_valid_q && vif.mst_cb.wready === 1'b1) begin
      w_valid_q = 1'b0;
      w_beats++;
      w_beat++;
      if (w_beat == w_cur.beats()) begin
        w_cur.w_done = 1'b1;
        void'(w_q.pop_front());
        w_cur = null;
      end
      w_gap = gap(w_gap_pct, w_gap_max);
    end
    if (ar_valid_q && vif.mst_cb.arready === 1'b1) begin
      ar_valid_q = 1'b0;
      ar_cur.aw_done = 1'b1;
      ar_cur.accept_cycle = cycle;
      rd_pend[int'(ar_cur.id)].push_back(ar_cur);
      foreach (request_listeners[i]) request_listeners[i].write(ar_cur);
      ar_cur = null;
      ar_gap = gap(ar_gap_pct, ar_gap_max);
    end
  endfunction

  protected function void take_b(int id, bit [1:0] bresp, bit [AXI_USER_W-1:0] buser);
    dnb_axi_txn t;
    if (!wr_pend.exists(id) || wr_pend[id].size() == 0) begin
      fail($sformatf("B with BID %0h and no outstanding write of that ID", id));
    end
    t = wr_pend[id][0];
    if (!t.w_done) begin
      fail($sformatf("B with BID %0h before the last W beat of its write (%s)", id, t.to_string()));
    end
    void'(wr_pend[id].pop_front());
    if (wr_pend[id].size() == 0) wr_pend.delete(id);
    t.resp.delete();
    t.resp.push_back(bresp);
    t.buser = buser;
    t.end_cycle = cycle;
    wr_outstanding--;
    writes_done++;
    info({"done ", t.to_string()}, 3);
    foreach (done_listeners[i]) done_listeners[i].write(t);
  endfunction

  protected function void take_r(int id, bit [AXI_DATA_W-1:0] rdata, bit [1:0] rresp, bit rlast,
                                 bit [AXI_USER_W-1:0] ruser);
    dnb_axi_txn t;
    if (!rd_pend.exists(id) || rd_pend[id].size() == 0) begin
      fail($sformatf("R with RID %0h and no outstanding read of that ID", id));
    end
    t = rd_pend[id][0];
    t.data.push_back(rdata);
    t.resp.push_back(rresp);
    t.ruser.push_back(ruser);
    r_beats++;
    if (t.data.size() < t.beats()) begin
      if (rlast) begin
        fail($sformatf(
             "RLAST on beat %0d of a read of %0d beats (RID %0h)", t.data.size() - 1, t.beats(), id
             ));
      end
      return;
    end
    if (!rlast) fail($sformatf("no RLAST on the last beat of a read (RID %0h)", id));
    void'(rd_pend[id].pop_front());
    if (rd_pend[id].size() == 0) rd_pend.delete(id);
    t.end_cycle = cycle;
    rd_outstanding--;
    reads_done++;
    info({"done ", t.to_string()}, 3);
    foreach (done_listeners[i]) done_listeners[i].write(t);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Values for the next cycle
  // ---------------------------------------------------------------------------------------------
  protected function void drive();
    // AW
    if (!aw_valid_q) begin
      if (aw_gap > 0) begin
        aw_gap--;
      end else if (wr_q.size() != 0 && wr_outstanding < max_wr_outstanding) begin
        aw_cur = wr_q.pop_front();
        aw_cur.start_cycle = cycle;
        wr_outstanding++;
        drive_aw(aw_cur);
        aw_valid_q = 1'b1;
      end
      if (!aw_valid_q) vif.mst_cb.awvalid <= 1'b0;
    end
    // W
    if (!w_valid_q) begin
      if (w_gap > 0) begin
        w_gap--;
      end else begin
        if (w_cur == null && w_q.size() != 0 && (w_q[0].aw_done || w_q[0].w_lead)) begin
          w_cur  = w_q[0];
          w_beat = 0;
        end
        if (w_cur != null) begin
          vif.mst_cb.wdata <= w_cur.data[w_beat];
          vif.mst_cb.wstrb <= w_cur.strb[w_beat];
          vif.mst_cb.wuser <= w_cur.wuser[w_beat];
          vif.mst_cb.wlast <= (w_cur.wlast_beat < 0) ?
              (w_beat == w_cur.beats() - 1) : (w_beat == w_cur.wlast_beat);
          vif.mst_cb.wvalid <= 1'b1;
          w_valid_q = 1'b1;
        end
      end
      if (!w_valid_q) vif.mst_cb.wvalid <= 1'b0;
    end
    // AR
    if (!ar_valid_q) begin
      if (ar_gap > 0) begin
        ar_gap--;
      end else if (rd_q.size() != 0 && rd_outstanding < max_rd_outstanding) begin
        ar_cur = rd_q.pop_front();
        ar_cur.start_cycle = cycle;
        rd_outstanding++;
        drive_ar(ar_cur);
        ar_valid_q = 1'b1;
      end
      if (!ar_valid_q) vif.mst_cb.arvalid <= 1'b0;
    end
    // Response readies
    bready_q = chance(bready_pct);
    rready_q = chance(rready_pct);
    vif.mst_cb.bready <= bready_q;
    vif.mst_cb.rready <= rready_q;
  endfunction

  protected function void drive_aw(dnb_axi_txn t);
    vif.mst_cb.awid <= AXI_ID_W'(t.id);
    vif.mst_cb.awaddr <= t.addr;
    vif.mst_cb.awlen <= t.len;
    vif.mst_cb.awsize <= t.size;
    vif.mst_cb.awburst <= t.burst;
    vif.mst_cb.awlock <= t.lock;
    vif.mst_cb.awcache <= t.cache;
    vif.mst_cb.awprot <= t.prot;
    vif.mst_cb.awqos <= t.qos;
    vif.mst_cb.awregion <= t.region;
    vif.mst_cb.awuser <= t.user;
    vif.mst_cb.awvalid <= 1'b1;
  endfunction

  protected function void drive_ar(dnb_axi_txn t);
    vif.mst_cb.arid <= AXI_ID_W'(t.id);
    vif.mst_cb.araddr <= t.addr;
    vif.mst_cb.arlen <= t.len;
    vif.mst_cb.arsize <= t.size;
    vif.mst_cb.arburst <= t.burst;
    vif.mst_cb.arlock <= t.lock;
    vif.mst_cb.arcache <= t.cache;
    vif.mst_cb.arprot <= t.prot;
    vif.mst_cb.arqos <= t.qos;
    vif.mst_cb.arregion <= t.region;
    vif.mst_cb.aruser <= t.user;
    vif.mst_cb.arvalid <= 1'b1;
  endfunction

  // Wait until every transaction put so far has completed, at most max_cycles port cycles.
  virtual task drain(int max_cycles);
    int waited;
    waited = 0;
    while (busy()) begin
      @(vif.mst_cb);
      waited++;
      if (waited > max_cycles) begin
        fail($sformatf(
             "drain: %0d transactions still pending after %0d cycles (%0d writes and %0d %s",
             pending(),
             max_cycles,
             wr_outstanding,
             rd_outstanding,
             "reads outstanding)"
             ));
      end
    end
  endtask

  virtual function void report();
    if (busy()) begin
      fail($sformatf("%0d transactions not completed at the end of the test", pending()));
    end
    info($sformatf(
         "%0d writes (%0d W beats), %0d reads (%0d R beats) completed",
         writes_done,
         w_beats,
         reads_done,
         r_beats
         ));
  endfunction

endclass
