// wr_4k_throughput: 4 KB AXI4 writes (INCR, 32 beats of 128 bytes, AWLEN 31, all strobes set) in
// both directions at once on a Baseband-DFE pair (F256, full width), back to back: no AW or W
// gaps, up to 64 writes outstanding, W offered with its AW, memories always ready with a short B
// latency. The measured figure is AXI data beats per cycle at each die's subordinate W channel,
// counted in cycles of the sending die's aclk (the testbench's aclk is about 500 MHz: die A
// 1.96 ns, die B 2.04 ns by default), over the window from the 64th W handshake to the last but
// 64th. It prints "THROUGHPUT dir=A->B beats_per_cycle=... target=0.900" per direction and
// "THROUGHPUT RESULT: MET" or "MISSED"; the target has been met, so a miss fails the test. It also
// prints the rate of W handshakes at the receiving die's manager port over the same beats, per
// lclk cycle (the measurement of the chapter "Latency and throughput budget") and the window's
// cycles in which the DUT stalled an offered beat. The scoreboard checks every write's data,
// strobes and response as in every traffic test.
class dnb_wr_4k_throughput_test extends dnb_traffic_test_base;

  localparam int BEATS = 32;
  localparam int BEAT_SIZE = 7;  // 128 bytes
  localparam int SKIP_BEATS = 64;  // excluded at each end of the window
  localparam real TARGET = 0.9;

  int num_writes = 320;  // per direction, plusarg +NUM_WRITES
  // Per die: aclk cycle of each W handshake on s_axi, and time of each on m_axi
  protected longint s_w_cycle[NUM_DIES][$];
  // Per die, at each W handshake on s_axi: cycles so far with WVALID high and WREADY low (the DUT
  // stalls the beat) and with WVALID low (the manager offers nothing)
  protected longint s_w_stalled[NUM_DIES][$];
  protected longint s_w_idle[NUM_DIES][$];
  protected realtime m_w_time[NUM_DIES][$];
  protected bit measuring = 1'b0;

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return "wr_4k_throughput";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != dnb_pkg::CFG_BASEBAND_DFE ||
        die[DIE_B].cfg != dnb_pkg::CFG_BASEBAND_DFE) begin
      fail("this test needs two Baseband-DFE dies");
    end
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
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
    end
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        count_s_w(dd);
        count_m_w(dd);
      join_none
    end
  endtask

  // W handshakes on die d's subordinate port, by aclk cycle.
  protected task count_s_w(int d);
    longint cycle;
    longint stalled;
    longint idle;
    cycle = 0;
    stalled = 0;
    idle = 0;
    forever begin
      @(die[d].s_axi.mon_cb);
      cycle++;
      if (measuring) begin
        if (die[d].s_axi.mon_cb.wvalid !== 1'b1) idle++;
        else if (die[d].s_axi.mon_cb.wready !== 1'b1) stalled++;
        else begin
          s_w_cycle[d].push_back(cycle);
          s_w_stalled[d].push_back(stalled);
          s_w_idle[d].push_back(idle);
        end
      end
    end
  endtask

  // W handshakes on die d's manager port, by time.
  protected task count_m_w(int d);
    forever begin
      @(die[d].m_axi.mon_cb);
      if (measuring && die[d].m_axi.mon_cb.wvalid === 1'b1 &&
          die[d].m_axi.mon_cb.wready === 1'b1) begin
        m_w_time[d].push_back($realtime);
      end
    end
  endtask

  // One 4 KB write from die d: a random 4 KB page of a 64 KB window, random ID.
  protected function dnb_axi_txn write_4k(int d);
    dnb_axi_txn t;
    t = new();
    t.is_write = 1'b1;
    t.id = TXN_ID_W'($urandom_range((1 << die[d].cfg.axi_id_w) - 1, 0));
    t.addr = 64'h0000_0080_0000_0000 * unsigned'(64'(d + 1)) + 64'($urandom_range(15, 0)) * 4096;
    t.len = 8'(BEATS - 1);
    t.size = 3'(BEAT_SIZE);
    t.burst = dnb_axi_txn::BURST_INCR;
    t.lock = 1'b0;
    t.cache = dnb_axi_txn::random_cache();
    t.prot = 3'($urandom());
    t.qos = 4'($urandom());
    t.region = 4'($urandom());
    t.user = AXI_USER_W'($urandom());
    for (int b = 0; b < BEATS; b++) begin
      t.data.push_back(random_data(die[d]));
      t.strb.push_back('1);
      t.wuser.push_back(AXI_USER_W'($urandom()));
    end
    return t;
  endfunction

  // Beats per cycle between the handshake instants first and last (in cycles).
  protected function real window_rate(real first, real last, int beats);
    if (last <= first) return 0.0;
    return real'(beats) / (last - first);
  endfunction

  virtual task body();
    bit met;
    if (2 * SKIP_BEATS + 2 > num_writes * BEATS) fail("too few writes for the measurement window");
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) mst[d].put(write_4k(d));
    end
    measuring = 1'b1;
    info($sformatf("%0d writes of 4 KB queued per direction", num_writes), 0);
    wait_masters_idle(longint'(num_writes) * BEATS * 4 + 20_000);
    measuring = 1'b0;
    met = 1'b1;
    foreach (die[d]) begin
      int  o;
      int  n;
      int  k0;
      int  k1;
      real rate;
      real lclk_rate;
      o  = (d == DIE_A) ? DIE_B : DIE_A;
      n  = s_w_cycle[d].size();
      k0 = SKIP_BEATS - 1;
      k1 = n - 1 - SKIP_BEATS;
      if (n != num_writes * BEATS || m_w_time[o].size() != n) begin
        fail($sformatf(
             "die %s: %0d W beats on s_axi and %0d on the partner's m_axi, expected %0d",
             die[d].name,
             n,
             m_w_time[o].size(),
             num_writes * BEATS
             ));
      end
      rate = window_rate(real'(s_w_cycle[d][k0]), real'(s_w_cycle[d][k1]), k1 - k0);
      lclk_rate = window_rate(m_w_time[o][k0] / real'(cfg.lclk_ps),
                              m_w_time[o][k1] / real'(cfg.lclk_ps), k1 - k0);
      $display("THROUGHPUT dir=%s->%s beats_per_cycle=%0.3f target=%0.3f", die[d].name,
               die[o].name, rate, TARGET);
      info($sformatf(
           "%s->%s: %0d beats in the window, %0d aclk cycles of die %s; at %s m_axi %0.3f %s",
           die[d].name,
           die[o].name,
           k1 - k0,
           s_w_cycle[d][k1] - s_w_cycle[d][k0],
           die[d].name,
           die[o].name,
           lclk_rate,
           "beats per lclk cycle"
           ), 0);
      info($sformatf(
           "%s->%s window: %0d cycles with WVALID and not WREADY, %0d without WVALID",
           die[d].name,
           die[o].name,
           s_w_stalled[d][k1] - s_w_stalled[d][k0],
           s_w_idle[d][k1] - s_w_idle[d][k0]
           ), 0);
      if (rate < TARGET) met = 1'b0;
    end
    if (met) begin
      $display("THROUGHPUT RESULT: MET");
    end else begin
      $display("THROUGHPUT RESULT: MISSED");
      fail($sformatf("W beats per cycle below the target %0.3f", TARGET));
    end
  endtask

endclass
