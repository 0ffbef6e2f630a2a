// err_cost_f256: the throughput cost of one corrupted flit in 10,000 (requirement: at most 3 %),
// Baseband-DFE pair, F256, 4 KB writes in both directions at once as in wr_4k_throughput (INCR,
// 32 beats of 128 bytes, back to back, memories always ready). Three phases of NUM_WRITES writes
// per direction run one after the other: (1) a clean link; (2) dense corruptions: one corrupted
// strobe in every block of DENSE_BLOCK strobes of each direction, at a random strobe of the
// first DENSE_BLOCK - DENSE_GUARD of the block, so that two corruptions are at least DENSE_GUARD
// strobes apart and their replays never overlap (checked: one nak replay per corruption at the
// sending die, none restarted while running, no replay-timer replay); (3) the requirement's rate,
// one corrupted strobe at a random strobe of every block of 10,000. A corruption is one to three
// random bits of a random data lane (the channel model's directed word errors; a 256-byte strobe
// is one F256 flit). Rates are W beats per link-clock cycle at the receiving die's manager port,
// from the 64th W handshake of the phase to the last but 64th. Phase 2 gives the link-clock
// cycles lost per corruption, L = (T - N / r_clean) / K over its window (N beats in T cycles, K
// corruptions), with an error bound from batch means (doc/testplan.rst, "Error cost"); the cost
// at one in 10,000 is L x (strobes per cycle) / 10,000. It prints "THROUGHPUT dir=X->Y
// error_cost=... bound=... corrupted=K ..." per direction for the scaled cost and for phase 3's
// direct cost, and fails when either exceeds the target (the scaled one with its bound added), or
// when phase 2 has fewer than MIN_DENSE corruptions in a direction. The scoreboard checks every
// write's data and response, and the receiving die's CNT_CRC_ERR must equal the corruptions that
// hit data strobes in each phase.
class dnb_err_cost_f256_test extends dnb_traffic_test_base;

  localparam int BEATS = 32;
  localparam int BEAT_SIZE = 7;  // 128 bytes
  localparam int SKIP_BEATS = 64;  // excluded at each end of a window
  localparam int BLOCK_STROBES = 10_000;  // the requirement: one corrupted flit in 10,000
  localparam int DENSE_BLOCK = 400;  // phase 2: one corruption per block of this many strobes
  localparam int DENSE_GUARD = 200;  // ... never in its last DENSE_GUARD strobes
  localparam int MIN_DENSE = 20;  // corruptions per direction in phase 2's window, at least
  localparam int BATCHES = 8;  // batch means of the error bound
  localparam real T_97_5 = 2.365;  // Student t, 7 degrees of freedom, 97.5 %
  localparam real TARGET = 0.03;
  localparam int CNT_CRC_ERR = 2;
  localparam int NUM_PHASES = 4;  // 0 idle, 1 clean, 2 dense, 3 one in 10,000
  localparam int CAUSE_NAK = 0;  // dnb_adapter_sva_pkg replay causes
  localparam int CAUSE_TIMER = 1;

  int num_writes = 800;  // per direction and phase, plusarg +NUM_WRITES
  int phase = 0;
  protected realtime m_w_time[NUM_DIES][NUM_PHASES][$];  // per receiving die and phase
  protected realtime hit_time[NUM_DIES][NUM_PHASES][$];  // corruptions that hit data strobes
  int missed[NUM_DIES][NUM_PHASES] = '{default: 0};
  longint words0[NUM_DIES][NUM_PHASES];  // strobes toward die d at the start and end of a phase
  longint words1[NUM_DIES][NUM_PHASES];
  realtime ph_t0[NUM_PHASES];
  realtime ph_t1[NUM_PHASES];

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return "err_cost_f256";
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
        count_m_w(dd);
      join_none
    end
  endtask

  // W handshakes on die d's manager port, by time, into the current phase.
  protected task count_m_w(int d);
    forever begin
      @(die[d].m_axi.mon_cb);
      if (phase != 0 && die[d].m_axi.mon_cb.wvalid === 1'b1 &&
          die[d].m_axi.mon_cb.wready === 1'b1) begin
        m_w_time[d][phase].push_back($realtime);
      end
    end
  endtask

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

  // Corruptions toward die d while phase ph runs: one in each block of block strobes, at a random
  // strobe of its first block - guard.
  protected task corrupt_dir(int d, int ph, int block, int guard);
    afe_vif_t vif;
    longint   base;
    vif  = die[d].afe_rx;
    base = vif.tx_words + 2;
    while (phase == ph) begin
      longint index;
      int applied;
      int lane;
      int unsigned max_module;
      int unsigned max_lane;
      logic [15:0] mask;
      max_module = unsigned'(die[d].cfg.num_modules - 1);
      max_lane = unsigned'(die[d].cfg.lanes - 1);
      index = base + longint'($urandom_range(unsigned'(block - guard - 1), 0));
      // The wait for the block start polls every 16 cycles and may end past a strobe that the
      // draw picked: a word error scheduled behind the channel's word count would never apply.
      if (index < vif.tx_words + 2) index = vif.tx_words + 2;
      lane = vif.data_lane(int'($urandom_range(max_module, 0)), int'($urandom_range(max_lane, 0)));
      mask = 16'(32'd1 << $urandom_range(15, 0));
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(1, 0) == 1) mask |= 16'(32'd1 << $urandom_range(15, 0));
      end
      applied = vif.word_errors;
      if (!vif.add_word_error(lane, index, mask)) fail("directed word error table full");
      while (vif.tx_words <= index && phase == ph) die[d].wait_lclk(16);
      if (phase != ph) break;
      die[d].wait_lclk(2);
      if (vif.word_errors != applied + 1) fail("the channel model did not apply the word error");
      if (vif.last_word_err_valid != 16'h0000) hit_time[d][ph].push_back($realtime);
      else missed[d][ph]++;
      base += longint'(block);
      while (vif.tx_words < base && phase == ph) die[d].wait_lclk(16);
    end
    // Disarm an error not reached when the phase ended.
    for (int k = 0; k < vif.MAX_WORD_ERRORS; k++) vif.word_err_armed[k] = 1'b0;
  endtask

  // Beats and link-clock cycles of beats lo .. hi - 1 of die d's phase ph (time of beat lo - 1 to
  // beat hi - 1).
  protected function real span_cycles(int d, int ph, int lo, int hi);
    return (m_w_time[d][ph][hi-1] - m_w_time[d][ph][lo-1]) / real'(cfg.lclk_ps);
  endfunction

  // Rate over the measurement window of die d's phase ph, beats per link-clock cycle.
  protected function real window_rate(int d, int ph);
    int  n;
    real t;
    n = m_w_time[d][ph].size();
    if (n < 2 * SKIP_BEATS + 2) return 0.0;
    t = span_cycles(d, ph, SKIP_BEATS, n - SKIP_BEATS);
    return (t > 0.0) ? real'(n - 2 * SKIP_BEATS) / t : 0.0;
  endfunction

  // Corruptions toward die d in phase ph that hit between beat lo - 1 and beat hi - 1.
  protected function int hits_in(int d, int ph, int lo, int hi);
    int k;
    k = 0;
    for (int i = 0; i < hit_time[d][ph].size(); i++) begin
      if (hit_time[d][ph][i] > m_w_time[d][ph][lo-1] && hit_time[d][ph][i] <= m_w_time[d][ph][hi-1])
        k++;
    end
    return k;
  endfunction

  // Standard error of the clean rate of die d, from BATCHES batch rates of its window.
  protected function real clean_rate_se(int d);
    int  n;
    int  w;
    real r [BATCHES];
    real m;
    real v;
    n = m_w_time[d][1].size() - 2 * SKIP_BEATS;
    w = n / BATCHES;
    m = 0.0;
    for (int b = 0; b < BATCHES; b++) begin
      r[b] = real'(w) / span_cycles(d, 1, SKIP_BEATS + b * w, SKIP_BEATS + (b + 1) * w);
      m += r[b] / real'(BATCHES);
    end
    v = 0.0;
    for (int b = 0; b < BATCHES; b++) v += (r[b] - m) * (r[b] - m);
    return $sqrt(v / real'(BATCHES - 1) / real'(BATCHES));
  endfunction

  // Phase 2 toward die d: cycles lost per corruption and its standard error. Batch b of the
  // window has N_b beats in T_b cycles and K_b corruptions; extra_b = T_b - N_b / r_clean. The
  // ratio estimate is L = sum(extra) / sum(K); its standard error combines the spread of
  // extra_b - L x K_b over the batches with the error of r_clean.
  protected task dense_loss(int d, real clean, output real loss, output real se, output int k);
    int n;
    int w;
    real extra[BATCHES];
    int kb[BATCHES];
    real sum_extra;
    real v;
    real se_ratio;
    real se_clean;
    n = m_w_time[d][2].size() - 2 * SKIP_BEATS;
    w = n / BATCHES;
    sum_extra = 0.0;
    k = 0;
    for (int b = 0; b < BATCHES; b++) begin
      int lo;
      int hi;
      lo = SKIP_BEATS + b * w;
      hi = lo + w;
      extra[b] = span_cycles(d, 2, lo, hi) - real'(w) / clean;
      kb[b] = hits_in(d, 2, lo, hi);
      sum_extra += extra[b];
      k += kb[b];
    end
    if (k == 0) begin
      loss = 0.0;
      se   = 0.0;
      return;
    end
    loss = sum_extra / real'(k);
    v = 0.0;
    for (int b = 0; b < BATCHES; b++) begin
      v += (extra[b] - loss * real'(kb[b])) * (extra[b] - loss * real'(kb[b]));
    end
    se_ratio = $sqrt(real'(BATCHES) / real'(BATCHES - 1) * v) / real'(k);
    se_clean = real'(BATCHES * w) / (clean * clean) * clean_rate_se(d) / real'(k);
    se = $sqrt(se_ratio * se_ratio + se_clean * se_clean);
  endtask

  protected task run_phase(int ph);
    phase = ph;
    ph_t0[ph] = $realtime;
    foreach (die[d]) words0[d][ph] = die[d].afe_rx.tx_words;
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) mst[d].put(write_4k(d));
    end
    if (ph >= 2) begin
      foreach (die[d]) begin
        automatic int dd = d;
        automatic int pp = ph;
        fork
          if (pp == 2) corrupt_dir(dd, pp, DENSE_BLOCK, DENSE_GUARD);
          else corrupt_dir(dd, pp, BLOCK_STROBES, 0);
        join_none
      end
    end
    wait_masters_idle(longint'(num_writes) * BEATS * 4 + 20_000);
    foreach (die[d]) words1[d][ph] = die[d].afe_rx.tx_words;
    ph_t1[ph] = $realtime;
    phase = 0;
    die[DIE_A].wait_lclk(200);
  endtask

  // Counters of both dies and the replay records of the adapter checkers.
  protected task snapshot(output reg_data_t crc[NUM_DIES], output longint rep[NUM_DIES][3]);
    foreach (die[d]) begin
      die[d].apb.read(REG_CNT_BASE + reg_addr_t'(4 * CNT_CRC_ERR), crc[d]);
      rep[d][0] = dnb_adapter_sva_pkg::replays[d][CAUSE_NAK];
      rep[d][1] = dnb_adapter_sva_pkg::replays[d][CAUSE_TIMER];
      rep[d][2] = dnb_adapter_sva_pkg::replays_running[d][CAUSE_NAK] +
          dnb_adapter_sva_pkg::replays_running[d][CAUSE_TIMER];
    end
  endtask

  virtual task body();
    reg_data_t crc[NUM_PHASES][NUM_DIES];
    longint rep[NUM_PHASES][NUM_DIES][3];
    bit met;
    if (2 * SKIP_BEATS + 2 * BATCHES > num_writes * BEATS) begin
      fail("too few writes for the measurement window");
    end
    for (int ph = 1; ph < NUM_PHASES; ph++) begin
      snapshot(crc[ph-1], rep[ph-1]);
      run_phase(ph);
      die[DIE_A].wait_lclk(1000);
    end
    snapshot(crc[NUM_PHASES-1], rep[NUM_PHASES-1]);
    met = 1'b1;
    foreach (die[d]) begin
      int  o;
      int  k;
      real clean;
      real direct;
      real cost;
      real loss;
      real se;
      real strobes;
      real scaled;
      real bound;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      for (int ph = 1; ph < NUM_PHASES; ph++) begin
        if (m_w_time[o][ph].size() != num_writes * BEATS) begin
          fail($sformatf(
               "phase %0d: %0d W beats at die %s m_axi, expected %0d",
               ph,
               m_w_time[o][ph].size(),
               die[o].name,
               num_writes * BEATS
               ));
        end
        // Phase ph ran between snapshots ph - 1 and ph.
        if (crc[ph][o] - crc[ph-1][o] != reg_data_t'(hit_time[o][ph].size())) begin
          fail($sformatf(
               "phase %0d: die %s CNT_CRC_ERR rose by %0d, %0d corruptions hit data strobes",
               ph,
               die[o].name,
               crc[ph][o] - crc[ph-1][o],
               hit_time[o][ph].size()
               ));
        end
      end
      // Phase 2: die d sends toward die o and replays once per corruption, never overlapping.
      if (rep[2][d][0] - rep[1][d][0] != longint'(hit_time[o][2].size()) ||
          rep[2][d][1] != rep[1][d][1] || rep[2][d][2] != rep[1][d][2]) begin
        fail($sformatf(
             "phase 2, die %s: %0d nak replays, %0d timer replays, %0d restarted; %0d corruptions",
             die[d].name,
             rep[2][d][0] - rep[1][d][0],
             rep[2][d][1] - rep[1][d][1],
             rep[2][d][2] - rep[1][d][2],
             hit_time[o][2].size()
             ));
      end
      clean = window_rate(o, 1);
      if (clean <= 0.0) fail($sformatf("no clean rate toward die %s", die[o].name));
      dense_loss(o, clean, loss, se, k);
      if (k < MIN_DENSE) begin
        fail($sformatf(
             "phase 2: %0d corruptions toward die %s in the window, at least %0d needed",
             k,
             die[o].name,
             MIN_DENSE
             ));
      end
      strobes = real'(words1[o][2] - words0[o][2]) / ((ph_t1[2] - ph_t0[2]) / real'(cfg.lclk_ps));
      scaled = loss * strobes / real'(BLOCK_STROBES);
      bound = T_97_5 * se * strobes / real'(BLOCK_STROBES);
      direct = window_rate(o, 3);
      cost = (clean > 0.0) ? 1.0 - direct / clean : 1.0;
      $display(
          "THROUGHPUT dir=%s->%s error_cost=%0.5f bound=%0.5f corrupted=%0d per_strobes=%0d %s",
          die[d].name, die[o].name, scaled, bound, k, DENSE_BLOCK,
          $sformatf("scaled_to=%0d target=%0.3f", BLOCK_STROBES, TARGET));
      $display("THROUGHPUT dir=%s->%s error_cost_direct=%0.4f corrupted=%0d per_strobes=%0d %s",
               die[d].name, die[o].name, cost, hit_time[o][3].size(), BLOCK_STROBES,
               $sformatf("target=%0.3f", TARGET));
      info($sformatf(
           "%s->%s: clean %0.4f beats per lclk cycle, dense %0.4f, %0.1f +- %0.1f %s %0.3f; %s",
           die[d].name,
           die[o].name,
           clean,
           window_rate(
               o, 2
           ),
           loss,
           se,
           "lclk cycles lost per corruption, strobes per cycle",
           strobes,
           $sformatf(
               "%0d and %0d corruptions on idle strobes", missed[o][2], missed[o][3]
           )
           ), 0);
      if (scaled + bound > TARGET || cost > TARGET) met = 1'b0;
    end
    if (met) $display("THROUGHPUT RESULT: MET");
    else fail("the cost of one corrupted flit in 10,000 exceeds the 3 % target");
  endtask

endclass
