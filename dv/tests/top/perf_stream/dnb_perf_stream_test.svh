// perf_stream: the stream latency and payload targets of the chapter "Latency and throughput
// budget" on a Baseband-DFE pair (F256, full width, 6-cycle channel without lane skew,
// TMR_CREDIT_THRESHOLD at its reset value 8).
//   1. Idle link, one direction at a time: NUM_IDLE single stream beats from die A, then from die
//      B, spaced IDLE_GAP link-clock cycles apart, nothing else in that direction. Per beat: the
//      FDI latency, from the transmitter's FDI handshake (lp_valid and pl_trdy) of the flit that
//      carries it to the receiver's FDI pl_valid of the same flit, counted in receiver link-clock
//      edges after the transmit edge up to the pl_valid edge (the FDI probes; on an idle direction
//      every transmitted flit carries one of the beats); and the AXI latency, from the s_axis
//      handshake to the m_axis handshake with TREADY high (so at m_axis TVALID), in link-clock
//      cycles. Targets: at most 14 and at most 32 cycles, maximum over the beats of both dies.
//   2. Load: 4 KB writes (INCR, 32 beats of 128 bytes, all strobes) on both dies' s_axi at full
//      rate, up to 64 outstanding, always-ready memories, and both dies' s_axis saturated (a full
//      queue of beats with TKEEP and TSTRB all ones, m_axis TREADY high). Over a window of
//      WINDOW_CYCLES link-clock cycles after WARMUP_CYCLES, per direction: the data bytes of W
//      beats at the receiver's m_axi and of stream beats at its m_axis, divided by 256 bytes per
//      cycle (one 256-byte flit per cycle is the raw lane bandwidth); target at least 85 %. The W
//      rate (beats per link-clock cycle) and the stream rate are printed beside it; the FDI and
//      AXI stream latencies under load are printed as well (no target under load).
// Each figure is printed on a THROUGHPUT or LATENCY line beside its target with MET or MISSED.
// A target that has been met fails the test when it is missed: the plusarg +ENFORCE names those
// targets (comma-separated: fdi, axi, payload; default all three, test.cfg lists the met ones);
// a target not named is reported with its figure and MISSED, not failed. The scoreboard checks
// every write, response and stream beat as in every traffic test.
class dnb_perf_stream_test extends dnb_traffic_test_base;

  localparam int BEATS = 32;
  localparam int BEAT_SIZE = 7;  // 128 bytes
  localparam int BEAT_BYTES = 128;
  localparam int FLIT_BYTES = 256;  // raw lane bandwidth per link-clock cycle
  localparam real TARGET_PAYLOAD_PCT = 85.0;
  localparam real TARGET_FDI = 14.0;
  localparam real TARGET_AXI = 32.0;
  localparam int STREAM_QUEUE = 64;  // beats kept queued at each saturated source

  int num_idle = 32;  // beats per die on the idle link, plusarg +NUM_IDLE
  int idle_gap = 300;  // plusarg +IDLE_GAP
  int warmup_cycles = 3000;  // plusarg +WARMUP_CYCLES
  int window_cycles = 10000;  // plusarg +WINDOW_CYCLES

  protected bit measuring = 1'b0;
  protected bit feeding = 1'b0;
  protected longint w_beats[NUM_DIES];  // W handshakes at die d's m_axi in the window
  protected longint w_bytes[NUM_DIES];
  protected longint s_beats[NUM_DIES];  // stream handshakes at die d's m_axis in the window
  protected longint s_bytes[NUM_DIES];
  protected bit all_met = 1'b1;
  string enforce = "fdi,axi,payload";  // targets that fail the test when missed, plusarg +ENFORCE
  protected string enforced_misses = "";  // enforced targets missed, failed at the end

  function new();
    void'($value$plusargs("NUM_IDLE=%d", num_idle));
    void'($value$plusargs("IDLE_GAP=%d", idle_gap));
    void'($value$plusargs("WARMUP_CYCLES=%d", warmup_cycles));
    void'($value$plusargs("WINDOW_CYCLES=%d", window_cycles));
    void'($value$plusargs("ENFORCE=%s", enforce));
  endfunction

  // Raw lane bandwidth in bytes per link-clock cycle of the link under test.
  protected virtual function real raw_bytes();
    return real'(FLIT_BYTES);
  endfunction

  // True when target (fdi, axi, payload) is named in the +ENFORCE list.
  protected function bit enforced(string target);
    string item;
    item = "";
    for (int i = 0; i <= enforce.len(); i++) begin
      if (i == enforce.len() || enforce[i] == ",") begin
        if (item == target) return 1'b1;
        item = "";
      end else begin
        item = {item, enforce.substr(i, i)};
      end
    end
    return 1'b0;
  endfunction

  virtual function string name();
    return "perf_stream";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != dnb_pkg::CFG_BASEBAND_DFE ||
        die[DIE_B].cfg != dnb_pkg::CFG_BASEBAND_DFE) begin
      fail("this test needs two Baseband-DFE dies");
    end
    // The targets are stated for a 6-cycle channel: every lane is delayed by the channel alone.
    // Lane skew would add the latest lane's delay (up to the deskew limit) to every flit, so it
    // is not injected here; the traffic tests run with it.
    inject_skew = 1'b0;
    super.configure();
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = 64;
      mst[d].aw_gap_pct = 0;
      mst[d].w_gap_pct = 0;
      mst[d].w_lead_pct = 100;
      mst[d].bready_pct = 100;
      mem[d].awready_pct = 100;
      mem[d].wready_pct = 100;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 4;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
      src[d].gap_pct = 0;
      sink[d].ready_pct = 100;
      w_beats[d] = 0;
      w_bytes[d] = 0;
      s_beats[d] = 0;
      s_bytes[d] = 0;
    end
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        count_delivered(dd);
      join_none
    end
  endtask

  // Data bytes delivered at die d's m_axi (W) and m_axis (stream) while measuring.
  protected task count_delivered(int d);
    forever begin
      @(posedge die[d].clk.aclk);
      if (measuring) begin
        if (die[d].m_axi.mon_cb.wvalid === 1'b1 && die[d].m_axi.mon_cb.wready === 1'b1) begin
          w_beats[d]++;
          w_bytes[d] += longint'($countones(die[d].m_axi.mon_cb.wstrb));
        end
        if (die[d].m_axis.mon_cb.tvalid === 1'b1 && die[d].m_axis.mon_cb.tready === 1'b1) begin
          s_beats[d]++;
          s_bytes[d] += longint'($countones(die[d].m_axis.mon_cb.tkeep));
        end
      end
    end
  endtask

  // One full stream beat: TKEEP and TSTRB all ones.
  protected function dnb_axis_txn full_beat(int d);
    dnb_axis_txn t;
    t = new();
    t.randomize_stream(die[d].cfg, 0, 0, 10);
    return t;
  endfunction

  // One 4 KB write from die d.
  protected function dnb_axi_txn write_4k(int d);
    dnb_axi_txn t;
    t = new();
    t.is_write = 1'b1;
    t.id = TXN_ID_W'($urandom_range((1 << die[d].cfg.axi_id_w) - 1, 0));
    t.addr = 64'h0000_0080_0000_0000 * unsigned'(64'(d + 1)) + 64'($urandom_range(15, 0)) * 4096;
    t.len = 8'(BEATS - 1);
    t.size = 3'(BEAT_SIZE);
    t.burst = dnb_axi_txn::BURST_INCR;
    t.cache = dnb_axi_txn::random_cache();
    t.prot = 3'($urandom());
    t.user = AXI_USER_W'($urandom());
    for (int b = 0; b < BEATS; b++) begin
      t.data.push_back(random_data(die[d]));
      t.strb.push_back('1);
      t.wuser.push_back(AXI_USER_W'($urandom()));
    end
    return t;
  endfunction

  // Keep each saturated source's queue full while feeding.
  protected task feed_stream(int d);
    while (feeding) begin
      while (src[d].pending() < STREAM_QUEUE) src[d].put(full_beat(d));
      die[d].wait_lclk(4);
    end
  endtask

  // Print a figure beside its target; a missed target that is enforced fails the test.
  protected function void verdict(string kind, string target, string line, bit met);
    $display("%s %s %s", kind, line, met ? "MET" : "MISSED");
    if (!met) all_met = 1'b0;
    if (!met && enforced(target)) enforced_misses = {enforced_misses, " ", target};
  endfunction

  // Receiver link-clock edges from the transmit handshake at t_tx to the receive edge at t_rx.
  protected function int fdi_cycles(realtime t_tx, realtime t_rx);
    real c;
    c = (t_rx - t_tx) / real'(cfg.lclk_ps);
    return int'($ceil(c - 0.001));
  endfunction

  // Phase 1: single beats from die x on an otherwise idle direction.
  protected task idle_latency(int x, output int fdi_max, output real axi_max, output int flits);
    int o;
    longint first;
    o = (x == DIE_A) ? DIE_B : DIE_A;
    sb.stream.clear_latency();
    dnb_fdi_probe_db::clear();
    first = dnb_fdi_probe_db::tx_count[x];
    dnb_fdi_probe_db::enable = 1'b1;
    for (int i = 0; i < num_idle; i++) begin
      src[x].put(full_beat(x));
      die[x].wait_lclk(idle_gap);
    end
    dnb_fdi_probe_db::enable = 1'b0;
    fdi_max = 0;
    flits = int'(dnb_fdi_probe_db::tx_count[x] - first);
    for (longint n = first; n < dnb_fdi_probe_db::tx_count[x]; n++) begin
      int c;
      if (!dnb_fdi_probe_db::tx_time[x].exists(n) || !dnb_fdi_probe_db::rx_time[o].exists(n)) begin
        fail($sformatf("flit %0d from die %s not recorded at both FDIs", n, die[x].name));
        continue;
      end
      c = fdi_cycles(dnb_fdi_probe_db::tx_time[x][n], dnb_fdi_probe_db::rx_time[o][n]);
      if (c > fdi_max) fdi_max = c;
    end
    axi_max = sb.stream.lat_max[o];
    if (sb.stream.lat_count[o] != longint'(num_idle)) begin
      fail($sformatf(
           "%0d of %0d idle-link beats from die %s arrived",
           sb.stream.lat_count[o],
           num_idle,
           die[x].name
           ));
    end
    if (flits < num_idle) begin
      fail($sformatf("%0d flits at die %s's FDI for %0d beats", flits, die[x].name, num_idle));
    end
  endtask

  virtual task body();
    int fdi_max[NUM_DIES];
    real axi_max[NUM_DIES];
    int flits[NUM_DIES];
    int fdi_all;
    real axi_all;
    longint first_tx[NUM_DIES];
    longint win_start;
    // 1. Idle link
    foreach (die[x]) idle_latency(x, fdi_max[x], axi_max[x], flits[x]);
    fdi_all = (fdi_max[DIE_A] > fdi_max[DIE_B]) ? fdi_max[DIE_A] : fdi_max[DIE_B];
    axi_all = (axi_max[DIE_A] > axi_max[DIE_B]) ? axi_max[DIE_A] : axi_max[DIE_B];
    foreach (die[x]) begin
      info($sformatf(
           "idle link, %0d beats from die %s in %0d flits: FDI max %0d, AXI max %0.2f",
           num_idle,
           die[x].name,
           flits[x],
           fdi_max[x],
           axi_max[x]
           ), 0);
    end
    verdict("LATENCY", "fdi", $sformatf(
            "stream fdi_to_fdi idle cycles=%0d target=%0d", fdi_all, int'(TARGET_FDI)),
            real'(fdi_all) <= TARGET_FDI);
    verdict("LATENCY", "axi", $sformatf(
            "stream axi_to_axi idle cycles=%0.2f target=%0d", axi_all, int'(TARGET_AXI)),
            axi_all <= TARGET_AXI);
    // 2. Load: 4 KB writes and saturated stream in both directions
    feeding = 1'b1;
    foreach (die[d]) begin
      automatic int dd = d;
      for (int i = 0; i < 2 * window_cycles / BEATS; i++) mst[d].put(write_4k(d));
      fork
        feed_stream(dd);
      join_none
    end
    die[DIE_A].wait_lclk(warmup_cycles);
    sb.stream.clear_latency();
    dnb_fdi_probe_db::clear();
    foreach (die[d]) first_tx[d] = dnb_fdi_probe_db::tx_count[d];
    dnb_fdi_probe_db::enable = 1'b1;
    measuring = 1'b1;
    win_start = die[DIE_A].cycles();
    die[DIE_A].wait_lclk(window_cycles);
    measuring = 1'b0;
    dnb_fdi_probe_db::enable = 1'b0;
    if (mst[DIE_A].pending() == 0 || mst[DIE_B].pending() == 0) begin
      fail("the 4 KB writes ended inside the window: the window is not under full load");
    end
    foreach (die[x]) begin
      int o;
      real pct;
      real w_rate;
      real s_rate;
      int fdi_load;
      real fdi_sum;
      longint n_flits;
      real fdi_mean;
      real lat_mean;
      o = (x == DIE_A) ? DIE_B : DIE_A;
      pct = 100.0 * real'(w_bytes[o] + s_bytes[o]) / (real'(window_cycles) * raw_bytes());
      w_rate = real'(w_beats[o]) / real'(window_cycles);
      s_rate = real'(s_beats[o]) / real'(window_cycles);
      verdict("THROUGHPUT", "payload", $sformatf(
              "dir=%s->%s payload_pct=%0.1f target=%0.1f w_beats_per_cycle=%0.3f %s%0.3f",
              die[x].name,
              die[o].name,
              pct,
              TARGET_PAYLOAD_PCT,
              w_rate,
              "stream_beats_per_cycle=",
              s_rate
              ), pct >= TARGET_PAYLOAD_PCT);
      fdi_load = 0;
      fdi_sum  = 0.0;
      n_flits  = 0;
      foreach (dnb_fdi_probe_db::tx_time[x][n]) begin
        if (dnb_fdi_probe_db::rx_time[o].exists(n)) begin
          int c;
          c = fdi_cycles(dnb_fdi_probe_db::tx_time[x][n], dnb_fdi_probe_db::rx_time[o][n]);
          if (c > fdi_load) fdi_load = c;
          fdi_sum += real'(c);
          n_flits++;
        end
      end
      fdi_mean = (n_flits == 0) ? 0.0 : fdi_sum / real'(n_flits);
      lat_mean = (sb.stream.lat_count[o] == 0) ? 0.0 :
          sb.stream.lat_sum[o] / real'(sb.stream.lat_count[o]);
      $display("LATENCY dir=%s->%s under load: flit fdi_to_fdi max=%0d mean=%0.2f (%0d flits) %s",
               die[x].name, die[o].name, fdi_load, fdi_mean, n_flits,
               $sformatf(
                   "stream axi_to_axi max=%0.2f mean=%0.2f (%0d beats); idle targets %0d and %0d",
                   sb.stream.lat_max[o], lat_mean, sb.stream.lat_count[o], int'(TARGET_FDI),
                   int'(TARGET_AXI)));
    end
    info($sformatf("window of %0d cycles from cycle %0d", window_cycles, win_start), 0);
    feeding = 1'b0;
    wait_masters_idle(longint'(4 * window_cycles) + 20_000);
    wait_streams_idle(20_000);
    // Every flit transmitted by one die was received by the other (the flit numbering holds).
    die[DIE_A].wait_lclk(200);
    foreach (die[x]) begin
      int o;
      o = (x == DIE_A) ? DIE_B : DIE_A;
      if (dnb_fdi_probe_db::tx_count[x] != dnb_fdi_probe_db::rx_count[o]) begin
        fail($sformatf(
             "die %s transmitted %0d flits at its FDI, die %s received %0d",
             die[x].name,
             dnb_fdi_probe_db::tx_count[x],
             die[o].name,
             dnb_fdi_probe_db::rx_count[o]
             ));
      end
    end
    if (all_met) $display("THROUGHPUT RESULT: MET");
    else $display("THROUGHPUT RESULT: MISSED");
    if (enforced_misses != "") begin
      fail($sformatf("enforced targets missed:%s (+ENFORCE=%s)", enforced_misses, enforce));
    end
  endtask

endclass
