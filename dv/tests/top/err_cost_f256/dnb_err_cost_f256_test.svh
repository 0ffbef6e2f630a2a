// err_cost_f256: the throughput cost of one corrupted flit in 10,000 (requirement: at most 3 %),
// Baseband-DFE pair, F256, 4 KB writes in both directions at once as in wr_4k_throughput (INCR,
// 32 beats of 128 bytes, back to back, memories always ready). Two phases of NUM_WRITES writes
// per direction run one after the other: first on a clean link, then with one corrupted strobe in
// every block of 10,000 strobes of each direction (at a random strobe of the block, one to three
// random bits of a random data lane, through the channel model's directed word errors; a 256-byte
// strobe is one F256 flit). Per direction and phase the rate is W beats per link-clock cycle at the
// receiving die's manager port, from the 64th W handshake of the phase to the last but 64th; the
// cost is 1 - (rate with errors) / (clean rate). It prints
// "THROUGHPUT dir=X->Y error_cost=... corrupted=K target=0.030" per direction and fails when a
// cost exceeds the target. The scoreboard checks every write's data and response in both phases,
// and the receiving die's CNT_CRC_ERR must equal the corruptions that hit data strobes.
class dnb_err_cost_f256_test extends dnb_traffic_test_base;

  localparam int BEATS = 32;
  localparam int BEAT_SIZE = 7;  // 128 bytes
  localparam int SKIP_BEATS = 64;  // excluded at each end of a window
  localparam int BLOCK_STROBES = 10_000;  // one corrupted strobe per block
  localparam real TARGET = 0.03;
  localparam int CNT_CRC_ERR = 2;

  int num_writes = 800;  // per direction and phase, plusarg +NUM_WRITES
  int phase = 0;  // 0 idle, 1 clean, 2 with errors
  protected realtime m_w_time[NUM_DIES][3][$];  // per receiving die and phase
  int hit[NUM_DIES] = '{default: 0};  // corruptions on data strobes toward die d
  int missed[NUM_DIES] = '{default: 0};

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

  // Corruptions toward die d while phase 2 runs: one random strobe in each block of
  // BLOCK_STROBES strobes of that direction.
  protected task corrupt_dir(int d);
    afe_vif_t vif;
    longint   base;
    vif  = die[d].afe_rx;
    base = vif.tx_words + 2;
    while (phase == 2) begin
      longint index;
      int applied;
      int lane;
      int unsigned max_module;
      int unsigned max_lane;
      logic [15:0] mask;
      max_module = unsigned'(die[d].cfg.num_modules - 1);
      max_lane = unsigned'(die[d].cfg.lanes - 1);
      index = base + longint'($urandom_range(BLOCK_STROBES - 1, 0));
      lane = vif.data_lane(int'($urandom_range(max_module, 0)), int'($urandom_range(max_lane, 0)));
      mask = 16'(32'd1 << $urandom_range(15, 0));
      for (int k = 0; k < 2; k++) begin
        if ($urandom_range(1, 0) == 1) mask |= 16'(32'd1 << $urandom_range(15, 0));
      end
      applied = vif.word_errors;
      if (!vif.add_word_error(lane, index, mask)) fail("directed word error table full");
      while (vif.tx_words <= index && phase == 2) die[d].wait_lclk(16);
      if (phase != 2) break;
      die[d].wait_lclk(2);
      if (vif.word_errors != applied + 1) fail("the channel model did not apply the word error");
      if (vif.last_word_err_valid != 16'h0000) hit[d]++;
      else missed[d]++;
      base += BLOCK_STROBES;
      while (vif.tx_words < base && phase == 2) die[d].wait_lclk(16);
    end
    // Disarm an error not reached when the phase ended.
    for (int k = 0; k < vif.MAX_WORD_ERRORS; k++) vif.word_err_armed[k] = 1'b0;
  endtask

  protected function real window_rate(int d, int ph);
    int  n;
    real first;
    real last;
    n = m_w_time[d][ph].size();
    if (n < 2 * SKIP_BEATS + 2) return 0.0;
    first = m_w_time[d][ph][SKIP_BEATS-1] / real'(cfg.lclk_ps);
    last  = m_w_time[d][ph][n-1-SKIP_BEATS] / real'(cfg.lclk_ps);
    if (last <= first) return 0.0;
    return real'(n - 2 * SKIP_BEATS) / (last - first);
  endfunction

  protected task run_phase(int ph);
    phase = ph;
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) mst[d].put(write_4k(d));
    end
    if (ph == 2) begin
      foreach (die[d]) begin
        automatic int dd = d;
        fork
          corrupt_dir(dd);
        join_none
      end
    end
    wait_masters_idle(longint'(num_writes) * BEATS * 4 + 20_000);
    phase = 0;
    die[DIE_A].wait_lclk(200);
  endtask

  virtual task body();
    reg_data_t crc0[NUM_DIES];
    reg_data_t crc1[NUM_DIES];
    bit met;
    if (2 * SKIP_BEATS + 2 > num_writes * BEATS) fail("too few writes for the measurement window");
    run_phase(1);
    foreach (die[d]) die[d].apb.read(REG_CNT_BASE + reg_addr_t'(4 * CNT_CRC_ERR), crc0[d]);
    run_phase(2);
    die[DIE_A].wait_lclk(1000);
    foreach (die[d]) die[d].apb.read(REG_CNT_BASE + reg_addr_t'(4 * CNT_CRC_ERR), crc1[d]);
    met = 1'b1;
    foreach (die[d]) begin
      int  o;
      real clean;
      real noisy;
      real cost;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      for (int ph = 0; ph < $size(m_w_time[o]); ph++) begin
        if (ph != 0 && m_w_time[o][ph].size() != num_writes * BEATS) begin
          fail($sformatf(
               "phase %0d: %0d W beats at die %s m_axi, expected %0d",
               ph,
               m_w_time[o][ph].size(),
               die[o].name,
               num_writes * BEATS
               ));
        end
      end
      if (crc1[o] - crc0[o] != reg_data_t'(hit[o])) begin
        fail($sformatf(
             "die %s: CNT_CRC_ERR rose by %0d, %0d corruptions hit data strobes",
             die[o].name,
             crc1[o] - crc0[o],
             hit[o]
             ));
      end
      if (hit[o] == 0)
        fail($sformatf("no corruption toward die %s hit a data strobe", die[o].name));
      clean = window_rate(o, 1);
      noisy = window_rate(o, 2);
      cost  = (clean > 0.0) ? 1.0 - noisy / clean : 1.0;
      $display("THROUGHPUT dir=%s->%s error_cost=%0.4f corrupted=%0d per_strobes=%0d target=%0.3f",
               die[d].name, die[o].name, cost, hit[o], BLOCK_STROBES, TARGET);
      info($sformatf(
           "%s->%s: clean %0.4f, with errors %0.4f beats per lclk cycle; %0d corruptions on idle %s"
               ,
           die[d].name,
           die[o].name,
           clean,
           noisy,
           missed[o],
           "strobes"
           ), 0);
      if (cost > TARGET) met = 1'b0;
    end
    if (met) $display("THROUGHPUT RESULT: MET");
    else fail("the cost of one corrupted flit in 10,000 exceeds the 3 % target");
  endtask

endclass
