// dnb_axi_memory: AXI4 subordinate with a sparse byte memory on a die's manager port (m_axi,
// clocking block slv_cb). AWREADY, WREADY and ARREADY are high with probability awready_pct,
// wready_pct, arready_pct per cycle; WREADY only while an accepted AW still expects beats (the
// subordinate waits for the AW, as AXI4 permits), AWREADY only while fewer than max_wr_pending
// writes await their B. W beats belong to the accepted AWs in AW order. At the last W beat the
// write is stored (strobed bytes only, beat addresses and byte lanes by the AXI4 formulas), its
// response is chosen (SLVERR slverr_pct, DECERR decerr_pct percent of writes, else OKAY, or EXOKAY
// for an exclusive write when exokay is set) and the write is published to the listeners (AW
// fields, every W beat with strobe and WUSER, the AWID used, resp and buser). Its B follows after
// b_lat_min..b_lat_max cycles: B and R are returned in order per ID and, with ooo set, in random
// order across IDs. Reads: after r_lat_min..r_lat_max cycles the R beats of a burst are returned
// from the memory (read when the beat is presented; unwritten bytes read init_byte(address)), with
// random gaps (r_gap_pct, 1..r_gap_max cycles), bursts of different IDs interleaved when
// r_interleave is set; the read's response is chosen once per burst, or per beat when
// r_resp_per_beat is set; a completed read is published to the read listeners. While hold_b or
// hold_r is set no new B or R beat is presented (a stalled completer: requests stay outstanding).
// The agent fails the test on a WLAST not on beat AWLEN, a strobe outside the beat's byte lanes, a
// burst that breaks the AXI4 rules (check_rules), or, with check_unique_ids, an AWID or ARID
// reused while outstanding. Cycles count the port's clock from the start of run(). A reset of the
// port after its first release with transactions pending fails the test, unless allow_reset is
// set: then every accepted request is forgotten (counted in abandoned) and the memory keeps its
// contents.
class dnb_axi_memory extends dnb_component;

  typedef struct {
    dnb_axi_txn t;
    longint ready;  // earliest cycle of the B or first R beat
    longint seq;  // acceptance order
  } pend_t;

  // Knobs
  int awready_pct = 100;
  int wready_pct = 100;
  int arready_pct = 100;
  int max_wr_pending = 1024;
  int max_rd_pending = 1024;
  int b_lat_min = 0;
  int b_lat_max = 8;
  int r_lat_min = 0;
  int r_lat_max = 8;
  int r_gap_pct = 0;
  int r_gap_max = 3;
  bit r_interleave = 1'b0;
  bit ooo = 1'b1;
  int slverr_pct = 0;
  int decerr_pct = 0;
  bit exokay = 1'b0;
  bit check_rules = 1'b1;
  bit check_unique_ids = 1'b0;
  bit r_resp_per_beat = 1'b0;
  bit hold_b = 1'b0;
  bit hold_r = 1'b0;
  bit allow_reset = 1'b0;

  dnb_pkg::cfg_t cfg;
  m_axi_vif_t vif;
  longint cycle = 0;
  int bus_bytes;

  // Statistics
  longint writes = 0;
  longint reads = 0;
  longint w_beats = 0;
  longint r_beats = 0;
  longint abandoned = 0;

  protected bit [7:0] mem[bit [AXI_ADDR_W-1:0]];
  protected dnb_axi_listener listeners[$];
  protected dnb_axi_listener read_listeners[$];
  protected dnb_axi_txn aw_wq[$];  // accepted writes expecting W beats, AW order
  protected pend_t b_pend[int][$];  // per AWID: complete writes awaiting their B
  protected pend_t r_pend[int][$];  // per ARID: accepted reads awaiting (the rest of) their R
  protected bit wr_ids[int];  // AWIDs outstanding (AW handshake to B handshake)
  protected bit rd_ids[int];
  protected int wr_pending = 0;
  protected int rd_pending = 0;
  protected longint seq = 0;
  protected bit awready_q = 1'b0;
  protected bit wready_q = 1'b0;
  protected bit arready_q = 1'b0;
  protected bit b_valid_q = 1'b0;
  protected bit r_valid_q = 1'b0;
  protected int b_id = 0;
  protected int r_id = 0;
  protected int r_cur = -1;  // ID of the burst being returned without interleaving, -1: none
  protected int r_gap = 0;
  protected bit released = 1'b0;

  function new(string name, int die, dnb_pkg::cfg_t die_cfg, m_axi_vif_t port);
    super.new(name, die);
    this.cfg  = die_cfg;
    this.vif  = port;
    bus_bytes = die_cfg.axi_data_w / 8;
  endfunction

  function void add_listener(dnb_axi_listener l);
    listeners.push_back(l);
  endfunction

  function void add_read_listener(dnb_axi_listener l);
    read_listeners.push_back(l);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Memory access (also a back door for tests)
  // ---------------------------------------------------------------------------------------------
  // Content of a byte never written: a fixed function of its address.
  static function bit [7:0] init_byte(bit [AXI_ADDR_W-1:0] a);
    bit [7:0] v;
    v = 8'h5A;
    for (int i = 0; i < AXI_ADDR_W / 8; i++) v = v ^ a[8*i+:8] ^ 8'(unsigned'(i * 37));
    return v;
  endfunction

  function bit [7:0] read_byte(bit [AXI_ADDR_W-1:0] a);
    return mem.exists(a) ? mem[a] : init_byte(a);
  endfunction

  function void write_byte(bit [AXI_ADDR_W-1:0] a, bit [7:0] v);
    mem[a] = v;
  endfunction

  function bit is_written(bit [AXI_ADDR_W-1:0] a);
    return mem.exists(a);
  endfunction

  function void clear();
    mem.delete();
  endfunction

  // Requests accepted and not yet answered completely (0: the agent is idle).
  function int pending();
    return wr_pending + rd_pending;
  endfunction

  protected function bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  protected function int latency(int lo, int hi);
    return (hi > lo) ? int'($urandom_range(unsigned'(hi), unsigned'(lo))) : lo;
  endfunction

  // The AXI4 burst rules a subordinate may rely on; "" when the request keeps them.
  protected function string rule_error(dnb_axi_txn t);
    int nb;
    nb = t.bytes_per_beat();
    if (t.burst == 2'd3) return "reserved burst type";
    if (nb > bus_bytes) return "beat size wider than the data bus";
    if (t.burst == dnb_axi_txn::BURST_WRAP) begin
      if (!(t.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return "WRAP length not 2, 4, 8 or 16";
      if ((t.addr & unsigned'(AXI_ADDR_W'(nb - 1))) != 0)
        return "WRAP address not aligned to the size";
    end
    if (t.burst == dnb_axi_txn::BURST_FIXED && t.len > 8'd15) return "FIXED longer than 16";
    if (t.burst == dnb_axi_txn::BURST_INCR && int'({20'd0, t.addr[11:0] & ~unsigned'(12'(nb - 1))})
        + t.beats() * nb > dnb_axi_txn::PAGE_BYTES) begin
      return "INCR crosses a 4 KB boundary";
    end
    return "";
  endfunction

  protected function dnb_axi_txn capture_request(bit write);
    dnb_axi_txn t;
    t = new();
    t.is_write = write;
    t.die = die;
    t.accept_cycle = cycle;
    t.start_cycle = cycle;
    if (write) begin
      t.id = TXN_ID_W'(vif.slv_cb.awid);
      t.addr = vif.slv_cb.awaddr;
      t.len = vif.slv_cb.awlen;
      t.size = vif.slv_cb.awsize;
      t.burst = vif.slv_cb.awburst;
      t.lock = vif.slv_cb.awlock;
      t.cache = vif.slv_cb.awcache;
      t.prot = vif.slv_cb.awprot;
      t.qos = vif.slv_cb.awqos;
      t.region = vif.slv_cb.awregion;
      t.user = vif.slv_cb.awuser;
    end else begin
      t.id = TXN_ID_W'(vif.slv_cb.arid);
      t.addr = vif.slv_cb.araddr;
      t.len = vif.slv_cb.arlen;
      t.size = vif.slv_cb.arsize;
      t.burst = vif.slv_cb.arburst;
      t.lock = vif.slv_cb.arlock;
      t.cache = vif.slv_cb.arcache;
      t.prot = vif.slv_cb.arprot;
      t.qos = vif.slv_cb.arqos;
      t.region = vif.slv_cb.arregion;
      t.user = vif.slv_cb.aruser;
    end
    if (check_rules) begin
      string e;
      e = rule_error(t);
      if (e != "") fail({e, ": ", t.to_string()});
    end
    return t;
  endfunction

  protected function bit [1:0] choose_resp(dnb_axi_txn t);
    int r;
    r = int'($urandom_range(99, 0));
    if (r < slverr_pct) return dnb_axi_txn::RESP_SLVERR;
    if (r < slverr_pct + decerr_pct) return dnb_axi_txn::RESP_DECERR;
    return (t.lock && exokay) ? dnb_axi_txn::RESP_EXOKAY : dnb_axi_txn::RESP_OKAY;
  endfunction

  protected function bit [AXI_USER_W-1:0] random_user();
    return AXI_USER_W'($urandom() & ((1 << cfg.axi_user_w) - 1));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Clocked loop
  // ---------------------------------------------------------------------------------------------
  virtual task run();
    vif.drive_idle_slv();
    forever begin
      @(vif.slv_cb);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        if (released && (pending() != 0 || aw_wq.size() != 0)) begin
          if (!allow_reset) begin
            fail("port reset with transactions pending (reset under traffic is not supported)");
          end
          forget_all();
        end
        vif.drive_idle_slv();
        awready_q = 1'b0;
        wready_q  = 1'b0;
        arready_q = 1'b0;
        b_valid_q = 1'b0;
        r_valid_q = 1'b0;
      end else begin
        released = 1'b1;
        sample ();
        drive();
      end
    end
  endtask

  // Reset under traffic (allow_reset): every accepted request is dropped without a response.
  protected function void forget_all();
    abandoned += longint'(pending());
    aw_wq.delete();
    b_pend.delete();
    r_pend.delete();
    wr_ids.delete();
    rd_ids.delete();
    wr_pending = 0;
    rd_pending = 0;
    r_cur = -1;
    r_gap = 0;
  endfunction

  protected function void sample ();
    if (b_valid_q && vif.slv_cb.bready === 1'b1) b_done();
    if (r_valid_q && vif.slv_cb.rready === 1'b1) r_done();
    if (awready_q && vif.slv_cb.awvalid === 1'b1) begin
      dnb_axi_txn t;
      t = capture_request(1'b1);
      if (check_unique_ids && wr_ids.exists(int'(t.id))) begin
        fail($sformatf("AWID %0h reused while outstanding", t.id));
      end
      wr_ids[int'(t.id)] = 1'b1;
      aw_wq.push_back(t);
      wr_pending++;
    end
    if (wready_q && vif.slv_cb.wvalid === 1'b1) w_beat();
    if (arready_q && vif.slv_cb.arvalid === 1'b1) begin
      pend_t p;
      p.t = capture_request(1'b0);
      if (check_unique_ids && rd_ids.exists(int'(p.t.id))) begin
        fail($sformatf("ARID %0h reused while outstanding", p.t.id));
      end
      rd_ids[int'(p.t.id)] = 1'b1;
      p.t.resp.push_back(choose_resp(p.t));  // the burst's response, repeated on every beat
      p.ready = cycle + longint'(latency(r_lat_min, r_lat_max));
      p.seq   = seq++;
      r_pend[int'(p.t.id)].push_back(p);
      rd_pending++;
    end
  endfunction

  protected function void w_beat();
    dnb_axi_txn t;
    bit [AXI_DATA_W/8-1:0] lanes;
    int n;
    t = aw_wq[0];
    n = t.data.size();
    t.data.push_back(vif.slv_cb.wdata);
    t.strb.push_back(vif.slv_cb.wstrb);
    t.wuser.push_back(vif.slv_cb.wuser);
    w_beats++;
    if (vif.slv_cb.wlast !== (n == t.beats() - 1)) begin
      fail($sformatf(
           "WLAST %0d on beat %0d of a write of %0d beats (AWID %0h)",
           vif.slv_cb.wlast,
           n,
           t.beats(),
           t.id
           ));
    end
    lanes = t.lane_mask(n, bus_bytes);
    if ((vif.slv_cb.wstrb & ~lanes) != 0) begin
      fail($sformatf(
           "WSTRB %0h outside the byte lanes %0h of beat %0d (AWID %0h)",
           vif.slv_cb.wstrb,
           lanes,
           n,
           t.id
           ));
    end
    if (n == t.beats() - 1) begin
      pend_t p;
      void'(aw_wq.pop_front());
      store(t);
      t.resp.push_back(choose_resp(t));
      t.buser = random_user();
      t.end_cycle = cycle;
      writes++;
      info({"write ", t.to_string()}, 3);
      foreach (listeners[i]) listeners[i].write(t);
      p.t = t;
      p.ready = cycle + longint'(latency(b_lat_min, b_lat_max));
      p.seq = seq++;
      b_pend[int'(t.id)].push_back(p);
    end
  endfunction

  protected function void store(dnb_axi_txn t);
    for (int n = 0; n < t.beats(); n++) begin
      int lo;
      int hi;
      bit [AXI_ADDR_W-1:0] base;
      t.beat_lanes(n, bus_bytes, lo, hi);
      base = t.beat_addr(n) & ~unsigned'(AXI_ADDR_W'(bus_bytes - 1));
      for (int l = lo; l <= hi; l++) begin
        if (t.strb[n][l]) mem[base+unsigned'(AXI_ADDR_W'(l))] = t.data[n][8*l+:8];
      end
    end
  endfunction

  protected function void b_done();
    void'(b_pend[b_id].pop_front());
    if (b_pend[b_id].size() == 0) b_pend.delete(b_id);
    wr_ids.delete(b_id);
    wr_pending--;
    b_valid_q = 1'b0;
  endfunction

  protected function void r_done();
    dnb_axi_txn t;
    t = r_pend[r_id][0].t;
    r_beats++;
    r_valid_q = 1'b0;
    r_gap = 0;
    if (r_gap_max > 0 && chance(r_gap_pct)) r_gap = int'($urandom_range(unsigned'(r_gap_max), 1));
    if (t.data.size() == t.beats()) begin
      void'(r_pend[r_id].pop_front());
      if (r_pend[r_id].size() == 0) r_pend.delete(r_id);
      rd_ids.delete(r_id);
      rd_pending--;
      r_cur = -1;
      t.end_cycle = cycle;
      reads++;
      info({"read ", t.to_string()}, 3);
      foreach (read_listeners[i]) read_listeners[i].write(t);
    end
  endfunction

  // ID whose head is ready (B: its latency passed; R: its latency passed), chosen at random with
  // ooo, else the oldest; -1 if none.
  protected function int pick(ref pend_t q[int][$]);
    int ids[$];
    int best;
    longint best_seq;
    best = -1;
    best_seq = 0;
    foreach (q[id]) begin
      if (q[id].size() != 0 && q[id][0].ready <= cycle) begin
        ids.push_back(id);
        if (best < 0 || q[id][0].seq < best_seq) begin
          best = id;
          best_seq = q[id][0].seq;
        end
      end
    end
    if (ids.size() == 0) return -1;
    return ooo ? ids[$urandom_range(unsigned'(ids.size()-1), 0)] : best;
  endfunction

  protected function void drive();
    // Readies
    awready_q = (wr_pending < max_wr_pending) && chance(awready_pct);
    wready_q  = (aw_wq.size() != 0) && chance(wready_pct);
    arready_q = (rd_pending < max_rd_pending) && chance(arready_pct);
    vif.slv_cb.awready <= awready_q;
    vif.slv_cb.wready  <= wready_q;
    vif.slv_cb.arready <= arready_q;
    // B
    if (!b_valid_q) begin
      int id;
      id = hold_b ? -1 : pick(b_pend);
      if (id >= 0) begin
        dnb_axi_txn t;
        t = b_pend[id][0].t;
        b_id = id;
        vif.slv_cb.bid   <= unsigned'(MAXI_ID_W'(id));
        vif.slv_cb.bresp <= t.resp[0];
        vif.slv_cb.buser <= t.buser;
        b_valid_q = 1'b1;
      end
      vif.slv_cb.bvalid <= b_valid_q;
    end
    // R
    if (!r_valid_q) begin
      int id;
      id = -1;
      if (r_gap > 0) r_gap--;
      else if (hold_r) id = -1;
      else if (!r_interleave && r_cur >= 0) id = r_cur;
      else id = pick(r_pend);
      if (id >= 0) begin
        r_id  = id;
        r_cur = id;
        drive_r(r_pend[id][0].t);
        r_valid_q = 1'b1;
      end
      vif.slv_cb.rvalid <= r_valid_q;
    end
  endfunction

  // Next beat of a read: data from the memory on the beat's byte lanes, 0 elsewhere.
  protected function void drive_r(dnb_axi_txn t);
    int n;
    int lo;
    int hi;
    bit [AXI_ADDR_W-1:0] base;
    bit [AXI_DATA_W-1:0] d;
    bit [AXI_USER_W-1:0] u;
    n = t.data.size();
    t.beat_lanes(n, bus_bytes, lo, hi);
    base = t.beat_addr(n) & ~unsigned'(AXI_ADDR_W'(bus_bytes - 1));
    d = '0;
    for (int l = lo; l <= hi; l++) d[8*l+:8] = read_byte(base + unsigned'(AXI_ADDR_W'(l)));
    u = random_user();
    // The beat is recorded now; it counts as returned at its handshake (r_done).
    t.data.push_back(d);
    if (n > 0) t.resp.push_back(r_resp_per_beat ? choose_resp(t) : t.resp[0]);
    t.ruser.push_back(u);
    vif.slv_cb.rid   <= MAXI_ID_W'(t.id);
    vif.slv_cb.rdata <= d;
    vif.slv_cb.rresp <= t.resp[n];
    vif.slv_cb.ruser <= u;
    vif.slv_cb.rlast <= (n == t.beats() - 1);
  endfunction

  virtual task drain(int max_cycles);
    int waited;
    waited = 0;
    while (pending() != 0 || aw_wq.size() != 0) begin
      @(vif.slv_cb);
      waited++;
      if (waited > max_cycles) begin
        fail($sformatf(
             "drain: %0d writes and %0d reads unanswered after %0d cycles",
             wr_pending,
             rd_pending,
             max_cycles
             ));
      end
    end
  endtask

  virtual function void report();
    if (pending() != 0 || aw_wq.size() != 0) begin
      fail($sformatf(
           "%0d writes and %0d reads unanswered at the end of the test", wr_pending, rd_pending));
    end
    info($sformatf(
         "%0d writes (%0d W beats), %0d reads (%0d R beats) answered",
         writes,
         w_beats,
         reads,
         r_beats
         ));
  endfunction

endclass
