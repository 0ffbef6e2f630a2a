// err_saturated_m2x16: flit errors in F68 under saturated traffic on the test configuration of two
// 16-lane modules without spares at 8 GT/s (dnb_tb_cfgs_pkg m2x16: 64-byte RDI words, one per
// link-clock cycle, 64-byte flit datapath). Both dies keep their s_axi full of 16-beat INCR writes
// with every strobe (always-ready memories) and their s_axis full of beats with every byte kept
// (m_axis TREADY high), so the F68 stream in each direction runs in bursts of back-to-back flits
// as far as the 16-flit retry buffer and the ack round trip let it, a 64-byte word every cycle
// within a burst. Corruptions are directed word errors of the channel model toward die B: one to
// three bits of the low byte of data lane 0 of module 0 (one byte of the RDI word, so one flit,
// or the zero fill after a PDS), at a chosen strobe; the channel model reports whether that strobe
// carried data. Expected, from the chapter "Die-to-die adapter" (RF1, TR5, TR9, TG4, TG6) and the
// chapter "Register map" (CNT_*):
//   1. One corrupted lane word toward B, ONE_CASES times, each when die A's adapter has taken an
//      FDI beat in each of the last BURST_CYCLES cycles (or after BURST_WAIT cycles without such
//      a run), at the strobe 2 or 3 strobes later, so that it falls early in a run of
//      back-to-back flits (tried again after an idle strobe, later by a random delay): each time B
//      counts one flit error (CNT_CRC_ERR +1) and sends one nak (CNT_NAK_TX +1); A receives one
//      nak and replays once; nothing changes toward A (no CRC error on A, no nak sent by A, no
//      replay by B); no escalation, no retrain.
//   2. One corrupted strobe in 100 toward B for WINDOW_STROBES strobes (random gaps of 1 to 199):
//      every flit error holds a corrupted byte, so B's CNT_CRC_ERR rises by at least 1 and at most
//      the corruptions on data strobes; the direction toward A stays clean (no CRC error on A,
//      no nak sent by A); no retrain.
// In both cases the receive ring of the F68 gearbox never overflows (dnb_adapter_sva_ring asserts
// it and counts the words lost, which must stay 0), and the scoreboard checks that every write and
// stream beat arrives once, in order, unchanged.
class dnb_err_saturated_m2x16_test extends dnb_f68_wr_rfctl_test;

  localparam int WARMUP_CYCLES = 1500;
  localparam int QUIET_CYCLES = 2500;
  localparam int WINDOW_STROBES = 5000;
  localparam int GAP_MAX = 199;  // strobes between corruptions: 1 to 199, one in 100 on average
  localparam int WRITE_QUEUE = 16;  // writes kept queued at each saturated manager
  localparam int STREAM_QUEUE = 64;  // beats kept queued at each saturated source
  localparam int MAX_ATTEMPTS = 20;
  localparam logic [15:0] ONE_BIT = 16'h0001;
  localparam int BURST_CYCLES = 3;
  localparam int BURST_WAIT = 400;
  localparam int RETRY_DELAY_MAX = 64;
  localparam int ONE_CASES = 4;
  localparam int CASE_ONE_QUIET = 1500;

  longint cnt_before[NUM_DIES][NUM_CNT];
  longint cnt_after[NUM_DIES][NUM_CNT];
  longint lost_before[NUM_DIES];
  protected bit feeding = 1'b0;
  protected int queued_writes[NUM_DIES] = '{default: 0};

  function new();
    super.new();
    test_name = "err_saturated_m2x16";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_tb_cfgs_pkg::cfg_m2x16() &&
        die[DIE_B].cfg == dnb_tb_cfgs_pkg::cfg_m2x16();
  endfunction

  virtual task configure();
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
      mem[d].ooo = 1'b0;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
      src[d].gap_pct = 0;
      sink[d].ready_pct = 100;
    end
  endtask

  // One 16-beat INCR write of full beats from die d.
  protected function dnb_axi_txn full_write(int d);
    dnb_axi_txn t;
    int beat_bytes;
    t = new();
    beat_bytes = die[d].cfg.axi_data_w / 8;
    t.is_write = 1'b1;
    t.id = TXN_ID_W'($urandom_range((1 << die[d].cfg.axi_id_w) - 1, 0));
    t.addr = 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)) +
        64'($urandom_range(1023, 0)) * unsigned'(64'(16 * beat_bytes));
    t.len = 8'd15;
    t.size = 3'(unsigned'($clog2(beat_bytes)));
    t.burst = dnb_axi_txn::BURST_INCR;
    t.cache = dnb_axi_txn::random_cache();
    t.prot = 3'($urandom());
    t.user = AXI_USER_W'($urandom());
    for (int b = 0; b < 16; b++) begin
      t.data.push_back(random_data(die[d]));
      t.strb.push_back('1);
      t.wuser.push_back(AXI_USER_W'($urandom()));
    end
    return t;
  endfunction

  protected function dnb_axis_txn full_beat(int d);
    dnb_axis_txn t;
    t = new();
    t.randomize_stream(die[d].cfg, 0, 0, 10);
    return t;
  endfunction

  // Keep die d's manager and stream source full while feeding.
  protected task feed(int d);
    while (feeding) begin
      while (mst[d].pending() < WRITE_QUEUE) begin
        mst[d].put(full_write(d));
        queued_writes[d]++;
      end
      while (src[d].pending() < STREAM_QUEUE) src[d].put(full_beat(d));
      die[d].wait_lclk(4);
    end
  endtask

  function longint chg(int d, int i);
    return cnt_after[d][i] - cnt_before[d][i];
  endfunction

  function void expect_chg(string c, int d, int i, longint lo, longint hi, string what);
    if (chg(d, i) < lo || chg(d, i) > hi) begin
      fail($sformatf(
           "%s: die %s %s rose by %0d, expected %0d to %0d", c, die[d].name, what, chg(d, i), lo, hi
           ));
    end
  endfunction

  task snapshot_before();
    foreach (die[d]) begin
      read_counters(die[d], cnt_before[d]);
      lost_before[d] = dnb_adapter_sva_ring_pkg::ring_lost[d];
    end
  endtask

  // Counter changes since snapshot_before(), after a quiet interval; printed before any check.
  task snapshot_after(string c, int quiet);
    die[DIE_A].wait_lclk(quiet);
    foreach (die[d]) read_counters(die[d], cnt_after[d]);
    foreach (die[d]) begin
      info($sformatf(
           "%s: die %s flits sent %0d, CRC errors %0d, naks sent %0d, got %0d, replays %0d, %s",
           c,
           die[d].name,
           chg(
               d, C_FLIT_TX
           ),
           chg(
               d, C_CRC_ERR
           ),
           chg(
               d, C_NAK_TX
           ),
           chg(
               d, C_NAK_RX
           ),
           chg(
               d, C_REPLAY
           ),
           $sformatf(
               "escalations %0d, retrains %0d, ring words lost %0d, ring peak %0d of %0d words",
               chg(
                   d, C_ESCALATION
               ),
               chg(
                   d, C_RETRAIN
               ),
               dnb_adapter_sva_ring_pkg::ring_lost[d] - lost_before[d],
               dnb_adapter_sva_ring_pkg::ring_peak[d],
               dnb_adapter_sva_ring_pkg::ring_words[d]
           )
           ), 0);
    end
    foreach (die[d]) begin
      if (dnb_adapter_sva_ring_pkg::ring_lost[d] != lost_before[d]) begin
        fail($sformatf(
             "%s: die %s lost %0d RDI words at a full receive ring",
             c,
             die[d].name,
             dnb_adapter_sva_ring_pkg::ring_lost[d] - lost_before[d]
             ));
      end
      expect_chg(c, d, C_RETRAIN, 0, 0, "CNT_RETRAIN");
    end
  endtask

  // One directed word error toward die d, gap strobes from now; returns whether its strobe
  // carried data.
  task corrupt_at(int d, int gap, logic [15:0] mask, output bit on_data);
    afe_vif_t vif;
    longint index;
    int applied;
    vif = die[d].afe_rx;
    applied = vif.word_errors;
    index = vif.tx_words + longint'(gap);
    if (!vif.add_word_error(vif.data_lane(0, 0), index, mask)) fail("word error table full");
    while (vif.tx_words <= index) die[d].wait_lclk(1);
    die[d].wait_lclk(2);
    if (vif.word_errors != applied + 1) fail("the channel model did not apply the word error");
    on_data = (vif.last_word_err_valid != 16'h0000);
  endtask

  // Wait until die A's adapter has taken an FDI beat in each of the last k cycles, at most
  // BURST_WAIT cycles (the flits do not always come in runs that long).
  task wait_burst(int k);
    longint last;
    int run;
    int waited;
    last   = dnb_adapter_sva_pkg::beats_taken[DIE_A];
    run    = 0;
    waited = 0;
    while (run < k && waited < BURST_WAIT) begin
      waited++;
      die[DIE_A].wait_lclk(1);
      if (dnb_adapter_sva_pkg::beats_taken[DIE_A] != last) run++;
      else run = 0;
      last = dnb_adapter_sva_pkg::beats_taken[DIE_A];
    end
  endtask

  task case_one(int gap);
    string c;
    bit on_data;
    int attempts;
    c = $sformatf("one corrupted word, %0d strobes after a burst start", gap);
    attempts = 0;
    do begin
      snapshot_before();
      wait_burst(BURST_CYCLES);
      corrupt_at(DIE_B, gap, ONE_BIT, on_data);
      info($sformatf(
           "%s: toward die B at cycle %0d, %s",
           c,
           die[DIE_B].cycles(),
           on_data ? "data strobe" : "idle strobe"
           ), 0);
      snapshot_after(c, CASE_ONE_QUIET);
      attempts++;
      if (!on_data && attempts >= MAX_ATTEMPTS) fail($sformatf("%s: no data strobe met", c));
      // A random delay before the next attempt, so that attempts do not meet the same phase of
      // the traffic each time.
      if (!on_data) die[DIE_A].wait_lclk(int'($urandom_range(RETRY_DELAY_MAX, 1)));
    end while (!on_data);
    expect_chg(c, DIE_B, C_CRC_ERR, 1, 1, "CNT_CRC_ERR");
    expect_chg(c, DIE_B, C_NAK_TX, 1, 1, "CNT_NAK_TX");
    expect_chg(c, DIE_A, C_NAK_RX, 1, 1, "CNT_NAK_RX");
    expect_chg(c, DIE_A, C_REPLAY, 1, 1, "CNT_REPLAY");
    expect_chg(c, DIE_A, C_CRC_ERR, 0, 0, "CNT_CRC_ERR");
    expect_chg(c, DIE_A, C_NAK_TX, 0, 0, "CNT_NAK_TX");
    expect_chg(c, DIE_B, C_REPLAY, 0, 0, "CNT_REPLAY");
    foreach (die[d]) expect_chg(c, d, C_ESCALATION, 0, 0, "CNT_ESCALATION");
  endtask

  task case_rate();
    string c;
    int strobes;
    int hits;
    int idle;
    c = "one corrupted strobe in 100";
    strobes = 0;
    hits = 0;
    idle = 0;
    snapshot_before();
    while (strobes < WINDOW_STROBES) begin
      bit on_data;
      int gap;
      logic [15:0] mask;
      gap  = int'($urandom_range(GAP_MAX, 1));
      mask = 16'(32'd1 << $urandom_range(7, 0));
      if ($urandom_range(1, 0) == 1) mask |= 16'(32'd1 << $urandom_range(7, 0));
      corrupt_at(DIE_B, gap, mask, on_data);
      strobes += gap;
      if (on_data) hits++;
      else idle++;
    end
    info($sformatf(
         "%s: %0d corruptions on data strobes, %0d on idle strobes, in %0d strobes",
         c,
         hits,
         idle,
         strobes
         ), 0);
    snapshot_after(c, QUIET_CYCLES);
    if (hits == 0) fail($sformatf("%s: no corruption met a data strobe", c));
    expect_chg(c, DIE_B, C_CRC_ERR, 1, longint'(hits), "CNT_CRC_ERR");
    expect_chg(c, DIE_A, C_CRC_ERR, 0, 0, "CNT_CRC_ERR");
    expect_chg(c, DIE_A, C_NAK_TX, 0, 0, "CNT_NAK_TX");
  endtask

  virtual task body();
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, expected_fmt,
                   "LINK_PARAMS.FORMAT");
      read_counters(die[d], cnt_up[d]);
    end
    if (expected_fmt != FORMAT_F68) fail("the pair did not select F68");
    feeding = 1'b1;
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        feed(dd);
      join_none
    end
    die[DIE_A].wait_lclk(WARMUP_CYCLES);
    for (int i = 0; i < ONE_CASES; i++) case_one(2 + (i % 2));
    case_rate();
    feeding = 1'b0;
    wait_masters_idle(100_000);
    wait_streams_idle(100_000);
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) read_counters(die[d], cnt_end[d]);
    foreach (die[d]) begin
      info($sformatf(
           "die %s: %0d writes queued, flits sent %0d, received %0d",
           die[d].name,
           queued_writes[d],
           delta(
               d, C_FLIT_TX
           ),
           delta(
               d, C_FLIT_RX
           )
           ), 0);
      expect_delta(d, C_RETRAIN, 0, "CNT_RETRAIN");
      expect_delta(d, C_CREDIT_ERR, 0, "CNT_CREDIT_ERR");
      expect_delta(d, C_ID_DROP, 0, "CNT_ID_DROP");
    end
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
