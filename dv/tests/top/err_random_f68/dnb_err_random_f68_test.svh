// err_random_f68: random bit errors on the lanes under traffic in both directions at once,
// RF-control pair, F68. Beside the random writes of f68_wr_rfctl the test corrupts one lane word at
// a time, in a random direction, at a random strobe 600 to 1,000 link-clock cycles after the
// previous one (so that each recovery ends before the next error), through the channel model's
// directed word errors. In F68 the corrupted bits are in the low byte of data lane 0 of module 0,
// which carries byte 0 of the RDI word: a data strobe's word always begins inside a flit (zero fill
// after a PDS runs to the end of a word, as the granule is the word), so the corruption hits
// exactly one flit, and the receive gearbox's RESYNC skips the rest of the word. The channel model
// reports whether the corrupted strobe carried data (valid lane not VALID_IDLE). Expected counters,
// per receiving die p and its partner o, from the corruptions on data strobes toward p (chapter
// "Die-to-die adapter", RF1, TR5, TR9): CNT_CRC_ERR of p rises by their number, CNT_NAK_TX of p by
// the same (each error finds the receiver NORMAL), CNT_NAK_RX of o by the same (the reverse
// direction is clean while the nak crosses), CNT_REPLAY of o by the same (a corrupted flit is never
// acknowledged before its nak arrives, so out > 0 at every nak), no escalation, no retrain;
// CNT_FLIT_RX of p at most CNT_FLIT_TX of o less the CRC errors. The scoreboard checks that no
// write is lost, duplicated or reordered across the replays.
class dnb_err_random_f68_test extends dnb_f68_wr_rfctl_test;

  int num_errors = 24;  // corruptions, both directions together, plusarg +NUM_ERRORS
  int min_per_dir = 4;  // corruptions on data strobes each direction must see
  int hit[NUM_DIES] = '{default: 0};  // corruptions on data strobes toward die d
  int missed[NUM_DIES] = '{default: 0};  // corruptions on idle strobes toward die d

  function new();
    super.new();
    test_name  = "err_random_f68";
    num_writes = 1500;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
    void'($value$plusargs("NUM_ERRORS=%d", num_errors));
  endfunction

  // Lane and mask of the next corruption toward die d: one to three bits of the low byte of data
  // lane 0 of module 0 (RDI byte 0 of the word, chapter "Logical PHY", striping).
  virtual function void pick_error(int d, output int lane, output logic [15:0] mask);
    lane = die[d].afe_rx.data_lane(0, 0);
    mask = 16'(32'd1 << $urandom_range(7, 0));
    if ($urandom_range(1, 0) == 1) mask |= 16'(32'd1 << $urandom_range(7, 0));
  endfunction

  // One corruption toward die d at the next strobe but one; returns whether it hit a data strobe.
  task corrupt_one(int d, output bit on_data);
    afe_vif_t vif;
    int lane;
    logic [15:0] mask;
    longint index;
    int applied;
    vif = die[d].afe_rx;
    pick_error(d, lane, mask);
    applied = vif.word_errors;
    index   = vif.tx_words + 2;
    if (!vif.add_word_error(lane, index, mask)) fail("directed word error table full");
    while (vif.tx_words <= index) die[d].wait_lclk(1);
    die[d].wait_lclk(2);
    if (vif.word_errors != applied + 1) fail("the channel model did not apply the word error");
    on_data = (vif.last_word_err_valid != 16'h0000);
    info($sformatf(
         "corruption toward die %s: lane %0d mask %04h strobe %0d, %s",
         die[d].name,
         lane,
         mask,
         index,
         on_data ? "data" : "idle"
         ), 1);
  endtask

  virtual task during_traffic();
    int d;
    d = 0;
    for (int e = 0; e < num_errors; e++) begin
      bit on_data;
      die[DIE_A].wait_lclk(int'($urandom_range(1000, 600)));
      if (mst[DIE_A].pending() == 0 && mst[DIE_B].pending() == 0) begin
        fail($sformatf("traffic ended after %0d of %0d corruptions", e, num_errors));
      end
      // Both directions in turn, in random order within each pair.
      d = ((e % 2) == 0) ? int'($urandom_range(1, 0)) : 1 - d;
      corrupt_one(d, on_data);
      if (on_data) hit[d]++;
      else missed[d]++;
    end
    foreach (die[d]) begin
      info($sformatf(
           "toward die %s: %0d corruptions on data strobes, %0d on idle strobes",
           die[d].name,
           hit[d],
           missed[d]
           ), 0);
    end
  endtask

  virtual task check_counters();
    foreach (die[p]) begin
      int o;
      o = (p == DIE_A) ? DIE_B : DIE_A;
      if (hit[p] < min_per_dir) begin
        fail($sformatf("only %0d corruptions toward die %s hit data strobes", hit[p], die[p].name));
      end
      expect_delta(p, C_CRC_ERR, longint'(hit[p]), "CNT_CRC_ERR");
      expect_delta(p, C_NAK_TX, longint'(hit[p]), "CNT_NAK_TX");
      expect_delta(o, C_NAK_RX, longint'(hit[p]), "CNT_NAK_RX");
      expect_delta(o, C_REPLAY, longint'(hit[p]), "CNT_REPLAY");
      expect_delta(p, C_ESCALATION, 0, "CNT_ESCALATION");
      expect_delta(p, C_RETRAIN, 0, "CNT_RETRAIN");
      expect_delta(p, C_CREDIT_ERR, 0, "CNT_CREDIT_ERR");
      expect_delta(p, C_ID_DROP, 0, "CNT_ID_DROP");
      check_flit_counts(p, o);
    end
  endtask

  // F68: flits skipped in RESYNC are neither good nor errors, so the good flits are at most those
  // sent less the errors.
  virtual function void check_flit_counts(int p, int o);
    if (delta(p, C_FLIT_RX) > delta(o, C_FLIT_TX) - delta(p, C_CRC_ERR)) begin
      fail($sformatf(
           "die %s received %0d good flits, die %s sent %0d with %0d corrupted",
           die[p].name,
           delta(
               p, C_FLIT_RX
           ),
           die[o].name,
           delta(
               o, C_FLIT_TX
           ),
           delta(
               p, C_CRC_ERR
           )
           ));
    end
  endfunction

endclass
