// wconv_perf: 4 KB AXI4 writes in both directions at once on the mixed pair of dv/tb/tb_mixed.f
// (a Baseband-DFE die A, 1024-bit AXI, against an RF-control die B, 256-bit; conversion on die A,
// chapter "Protocol layer", section "Data-width conversion"), against the throughput target of
// that section: the mixed pair moves data bytes per link-clock cycle within 5 % of what an
// RF-control pair moves in the same test (the conversion costs no link bandwidth). Each die writes
// NUM_WRITES full-width INCR bursts of 4 KB (die A 32 beats of 128 bytes, die B 128 beats of 32
// bytes), all strobes set, back to back: no AW or W gaps, W offered with its AW, as many
// outstanding as the die has write tags, memories always ready with a short B latency. The figure
// per direction is the strobed bytes of the W handshakes at the receiving die's manager port per
// link-clock cycle, over the window from the end of the first SKIP_BYTES to the start of the last
// SKIP_BYTES. The twin test wconv_perf_rfctl runs the same on an RF-control pair
// (dv/tb/tb_rfctl.f); its figures per direction are given to both tests as +RFCTL_BPC_AB and
// +RFCTL_BPC_BA (test.cfg, the figures measured by the twin with the same seeds). This test
// prints "THROUGHPUT dir=... bytes_per_lclk=... rfctl=... target=..." per direction and
// "THROUGHPUT RESULT: MET" or "MISSED", and fails when a direction is below 95 % of the RF-control
// figure; the twin fails when its own measurement is more than 2 % away from the figures given
// (they no longer describe the RF-control pair and must be measured again). A missing figure
// fails the test. The scoreboard checks every write's data, strobes and response.
class dnb_wconv_perf_test extends dnb_traffic_test_base;

  localparam int PAGE = 4096;
  localparam longint SKIP_BYTES = 16 * 1024;  // excluded at each end of the window
  localparam real MIXED_RATIO = 0.95;  // mixed pair: at least this share of the RF-control figure
  localparam real REF_TOLERANCE = 0.02;  // RF-control twin: within this of the figures given

  int num_writes = 48;  // per direction, plusarg +NUM_WRITES
  real rfctl_bpc[NUM_DIES];  // RF-control figures per sending die (+RFCTL_BPC_AB, _BA)
  bit have_ref[NUM_DIES] = '{default: 1'b0};
  // Per receiving die: time (link-clock cycles) and strobed bytes of each W handshake on m_axi
  protected real m_w_time[NUM_DIES][$];
  protected longint m_w_bytes[NUM_DIES][$];
  protected bit measuring = 1'b0;

  function new();
    string s;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
    if ($value$plusargs("RFCTL_BPC_AB=%s", s)) begin
      rfctl_bpc[DIE_A] = s.atoreal();
      have_ref[DIE_A]  = 1'b1;
    end
    if ($value$plusargs("RFCTL_BPC_BA=%s", s)) begin
      rfctl_bpc[DIE_B] = s.atoreal();
      have_ref[DIE_B]  = 1'b1;
    end
  endfunction

  virtual function string name();
    return "wconv_perf";
  endfunction

  // The pair this test needs: 1 for the mixed pair, 0 for the RF-control twin.
  virtual function bit mixed();
    return 1'b1;
  endfunction

  virtual task configure();
    if (mixed() && (die[DIE_A].cfg != dnb_pkg::CFG_BASEBAND_DFE ||
                    die[DIE_B].cfg != dnb_pkg::CFG_RF_CONTROL)) begin
      fail("this test needs a Baseband-DFE die A and an RF-control die B (dv/tb/tb_mixed.f)");
    end
    if (!mixed() && (die[DIE_A].cfg != dnb_pkg::CFG_RF_CONTROL ||
                     die[DIE_B].cfg != dnb_pkg::CFG_RF_CONTROL)) begin
      fail("this test needs two RF-control dies (dv/tb/tb_rfctl.f)");
    end
    super.configure();
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = die[d].cfg.wr_tags;
      mst[d].aw_gap_pct = 0;
      mst[d].w_gap_pct = 0;
      mst[d].w_lead_pct = 100;
      mst[d].bready_pct = 100;
      mem[d].awready_pct = 100;
      mem[d].wready_pct = 100;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 4;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
    end
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        count_m_w(dd);
      join_none
    end
  endtask

  // W handshakes on die d's manager port: time in link-clock cycles and strobed bytes.
  protected task count_m_w(int d);
    forever begin
      @(die[d].m_axi.mon_cb);
      if (measuring && die[d].m_axi.mon_cb.wvalid === 1'b1 &&
          die[d].m_axi.mon_cb.wready === 1'b1) begin
        m_w_time[d].push_back($realtime / real'(cfg.lclk_ps));
        m_w_bytes[d].push_back(longint'($countones(die[d].m_axi.mon_cb.wstrb)));
      end
    end
  endtask

  // One 4 KB write from die d at full width: a random page of a 64 KB window, random ID.
  protected function dnb_axi_txn write_4k(int d);
    dnb_axi_txn t;
    int bytes;
    bytes = die[d].cfg.axi_data_w / 8;
    t = new();
    t.is_write = 1'b1;
    t.id = TXN_ID_W'($urandom_range((1 << die[d].cfg.axi_id_w) - 1, 0));
    t.addr = 64'h0000_0080_0000_0000 * unsigned'(64'(d + 1)) +
        64'($urandom_range(15, 0)) * 64'(unsigned'(PAGE));
    t.len = 8'(unsigned'(PAGE / bytes - 1));
    t.size = 3'(unsigned'(dnb_axi_txn::log2_int(bytes)));
    t.burst = dnb_axi_txn::BURST_INCR;
    t.lock = 1'b0;
    t.cache = dnb_axi_txn::random_cache();
    t.prot = 3'($urandom());
    t.qos = 4'($urandom());
    t.region = 4'($urandom());
    t.user = AXI_USER_W'($urandom());
    for (int b = 0; b < PAGE / bytes; b++) begin
      bit [AXI_DATA_W/8-1:0] s;
      s = '0;
      for (int i = 0; i < bytes; i++) s[i] = 1'b1;
      t.data.push_back(random_data(die[d]));
      t.strb.push_back(s);
      t.wuser.push_back(AXI_USER_W'($urandom()));
    end
    return t;
  endfunction

  // Bytes per link-clock cycle at die o's manager port over the window; 0 if too short.
  protected function real window_rate(int o, output longint bytes, output real cycles);
    longint total;
    longint acc;
    int k0;
    int k1;
    total = 0;
    for (int i = 0; i < m_w_bytes[o].size(); i++) total += m_w_bytes[o][i];
    k0  = -1;
    k1  = -1;
    acc = 0;
    for (int i = 0; i < m_w_bytes[o].size(); i++) begin
      acc += m_w_bytes[o][i];
      if (k0 < 0 && acc >= SKIP_BYTES) k0 = i;
      if (k1 < 0 && acc >= total - SKIP_BYTES) k1 = i;
    end
    bytes  = 0;
    cycles = 0.0;
    if (k0 < 0 || k1 <= k0) return 0.0;
    for (int i = k0 + 1; i <= k1; i++) bytes += m_w_bytes[o][i];
    cycles = m_w_time[o][k1] - m_w_time[o][k0];
    return (cycles > 0.0) ? real'(bytes) / cycles : 0.0;
  endfunction

  virtual task body();
    bit met;
    if (longint'(num_writes) * longint'(PAGE) <= 2 * SKIP_BYTES + longint'(PAGE)) begin
      fail("too few writes for the measurement window");
    end
    foreach (die[d]) begin
      if (!have_ref[d]) begin
        fail($sformatf(
             "no RF-control figure for direction %s given (+RFCTL_BPC_%s)",
             (d == DIE_A) ? "A->B" : "B->A",
             (d == DIE_A) ? "AB" : "BA"
             ));
      end
    end
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) mst[d].put(write_4k(d));
    end
    measuring = 1'b1;
    info($sformatf("%0d writes of 4 KB queued per direction", num_writes), 0);
    wait_masters_idle(longint'(num_writes) * longint'(PAGE) + 40_000);
    measuring = 1'b0;
    // +PERF_TRACE: the credit-loop trace of both dies (dv/assertions/dnb_perf_trace.sv)
    dnb_perf_trace_pkg::print();
    met = 1'b1;
    foreach (die[d]) begin
      int o;
      longint bytes;
      real cycles;
      real rate;
      real target;
      longint total;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      total = 0;
      for (int i = 0; i < m_w_bytes[o].size(); i++) total += m_w_bytes[o][i];
      if (total != longint'(num_writes) * longint'(PAGE)) begin
        fail($sformatf(
             "%s->%s: %0d bytes written at %s's manager port, expected %0d",
             die[d].name,
             die[o].name,
             total,
             die[o].name,
             longint'(num_writes) * longint'(PAGE)
             ));
      end
      rate = window_rate(o, bytes, cycles);
      if (mixed()) target = MIXED_RATIO * rfctl_bpc[d];
      else target = (1.0 - REF_TOLERANCE) * rfctl_bpc[d];
      $display("THROUGHPUT dir=%s->%s bytes_per_lclk=%0.3f rfctl=%0.3f target=%0.3f", die[d].name,
               die[o].name, rate, rfctl_bpc[d], target);
      info($sformatf(
           "%s->%s: %0d bytes in %0.1f link-clock cycles at %s's manager port (%s)",
           die[d].name,
           die[o].name,
           bytes,
           cycles,
           die[o].name,
           TB_PAIR_NAME
           ), 0);
      if (rate < target) met = 1'b0;
      if (!mixed() && rate > (1.0 + REF_TOLERANCE) * rfctl_bpc[d]) met = 1'b0;
    end
    if (met) begin
      $display("THROUGHPUT RESULT: MET");
    end else begin
      $display("THROUGHPUT RESULT: MISSED");
      if (mixed()) fail("bytes per link-clock cycle below 95 % of the RF-control pair's");
      else fail("the RF-control figures given are not this pair's: measure them again");
    end
  endtask

endclass
