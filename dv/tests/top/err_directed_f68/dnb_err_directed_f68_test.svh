// err_directed_f68: directed lane corruptions under traffic in both directions, RF-control pair,
// F68. After link up the test leaves the test-length timers and programs TMR_NAK and TMR_REPLAY
// per case (chapter "Register map"); each case runs while the random writes of f68_wr_rfctl flow,
// and is followed by a quiet interval and a check of the counter changes of both dies against
// the rules of the chapter "Die-to-die adapter" (RF1, TR5, TR7, TR9, TG4):
//   1. The flit that carries a nak is lost, so the replay timer fires (TMR_NAK 100,000, TMR_REPLAY
//      400): one word toward B is corrupted (B naks) and, from the same moment, every word toward
//      A for 150 cycles (B's nak is in one of them). Expected: B 1 CRC error and 1 nak sent; A no
//      nak received and 1 replay (by its timer); A 1 CRC error (F68: the corrupted words toward A
//      end in one flit error and a RESYNC whose failed candidates are not flits; F256: one per
//      corrupted data strobe) and 1 nak sent, B 1 nak received (F68: 0 or 1, see below) and 1 or
//      2 replays (the replay for A's nak may still fall in the window, and then B's replay timer
//      replays once more); no escalation.
//      F68: the word toward B and the window toward A start together, so A's nak leaves while B's
//      receive gearbox is in RESYNC after its own flit error (TG4). RESYNC tests candidates only
//      at multiples of G, and A's nak flit lies between them: B never cuts it, so it takes no
//      nak (CNT_NAK_RX 0) and its replay timer replays instead. No flit with a good CRC is
//      discarded. Seed 3, +RETRY_TRACE (link-clock cycles of each die; die 0 is A):
//        die 0 cycle 10535 rx flit error, RESYNC 1, NAK_SENT (the window toward A)
//        die 1 cycle 10542 rx flit error, 10543 RESYNC 1, 10545 NAK_SENT (the word toward B)
//        die 0 cycle 10545 tx NOP, NAK 73 (its flit follows A's payload flit of cycle 10541
//        back to back, not at a multiple of G)
//        die 1: no flit cut from cycle 10543 to 10960 (RESYNC 0 at 10961, on the first flit of
//        A's replay by its timer, which starts at a multiple of G); no "takes nak" line.
//      The naks of F68 are therefore not required to arrive here: B's CNT_NAK_RX 0 or 1.
//   2. The first replayed flit is lost (TMR_NAK 600, TMR_REPLAY 100,000): every word toward B is
//      corrupted for 250 cycles, longer than the round trip of the nak and the replay, shorter than
//      TMR_NAK. B stays NAK_SENT through the replay, sends no second nak until its nak timer
//      expires, and the second replay is accepted. Expected: B 1 CRC error (F256: one per
//      corrupted data strobe) and 2 naks sent; A 2 naks received and 2 replays; no escalation.
// The scoreboard checks that every write arrives once and in order across the replays. The
// cases also run in F256 on a Baseband-DFE pair (err_directed_f256).
class dnb_err_directed_f68_test extends dnb_f68_wr_rfctl_test;

  localparam reg_addr_t REG_TMR_NAK = 16'h0144;
  localparam reg_addr_t REG_TMR_REPLAY = 16'h0148;
  localparam int QUIET_CYCLES = 3000;
  localparam int ALL_WORDS_PPM = 1_000_000;
  localparam int MAX_ATTEMPTS = 20;  // attempts of a directed word error before the case fails
  localparam int RETRY_DELAY_MAX = 64;  // link-clock cycles

  longint cnt_before[NUM_DIES][NUM_CNT];
  longint cnt_after [NUM_DIES][NUM_CNT];

  function new();
    super.new();
    test_name  = "err_directed_f68";
    num_writes = 1500;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  task set_timers(int nak, int replay);
    foreach (die[d]) begin
      die[d].apb.write(REG_LINK_CTRL, 32'(1) << LINK_CTRL_LINK_EN);
      die[d].apb.write(REG_TMR_NAK, reg_data_t'(nak));
      die[d].apb.write(REG_TMR_REPLAY, reg_data_t'(replay));
    end
  endtask

  // Flit errors from a window of corrupted words: one in F68 (RESYNC), one per data strobe in F256
  // (at most one strobe per cycle, plus the strobes in the channel when the window closes).
  localparam int CHANNEL_STROBES = 16;
  function longint window_errors_max(int cycles);
    return (expected_fmt == FORMAT_F256) ? longint'(cycles + CHANNEL_STROBES) : 1;
  endfunction

  function longint chg(int d, int i);
    return cnt_after[d][i] - cnt_before[d][i];
  endfunction

  function void expect_chg(string what_case, int d, int i, longint lo, longint hi, string what);
    if (chg(d, i) < lo || chg(d, i) > hi) begin
      fail($sformatf(
           "%s: die %s %s rose by %0d, expected %0d to %0d",
           what_case,
           die[d].name,
           what,
           chg(
               d, i
           ),
           lo,
           hi
           ));
    end
  endfunction

  task snapshot_before();
    foreach (die[d]) read_counters(die[d], cnt_before[d]);
  endtask

  task snapshot_after(string what_case);
    die[DIE_A].wait_lclk(QUIET_CYCLES);
    foreach (die[d]) read_counters(die[d], cnt_after[d]);
    foreach (die[d]) begin
      info($sformatf(
           "%s: die %s CRC errors %0d, naks sent %0d, received %0d, replays %0d, escalations %0d",
           what_case,
           die[d].name,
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
           chg(
               d, C_ESCALATION
           )
           ), 0);
      expect_chg(what_case, d, C_ESCALATION, 0, 0, "CNT_ESCALATION");
      expect_chg(what_case, d, C_RETRAIN, 0, 0, "CNT_RETRAIN");
    end
  endtask

  // Every word toward die d corrupted (one random bit of data lane 0 of module 0 per strobe)
  // for the given number of cycles.
  task corrupt_window(int d, int cycles);
    afe_vif_t vif;
    int lane;
    vif = die[d].afe_rx;
    lane = vif.data_lane(0, 0);
    vif.err_ppm[lane] = ALL_WORDS_PPM;
    die[d].wait_lclk(cycles);
    vif.err_ppm[lane] = 0;
  endtask

  // One word toward die d, its low byte of data lane 0 (RDI byte 0), at the next strobe but one;
  // returns whether that strobe carried data.
  task corrupt_word(int d, output bit on_data);
    afe_vif_t vif;
    longint index;
    int applied;
    vif = die[d].afe_rx;
    applied = vif.word_errors;
    index = vif.tx_words + 2;
    if (!vif.add_word_error(vif.data_lane(0, 0), index, 16'h0001)) fail("word error table full");
    while (vif.tx_words <= index) die[d].wait_lclk(1);
    die[d].wait_lclk(2);
    if (vif.word_errors != applied + 1) fail("the channel model did not apply the word error");
    on_data = (vif.last_word_err_valid != 16'h0000);
  endtask

  task case_nak_lost();
    string c;
    bit on_data;
    int attempts;
    c = "nak lost";
    set_timers(100_000, 400);
    die[DIE_A].wait_lclk(500);
    attempts = 0;
    do begin
      snapshot_before();
      fork
        corrupt_word(DIE_B, on_data);
        corrupt_window(DIE_A, 150);
      join
      snapshot_after(c);
      attempts++;
      if (!on_data && attempts >= MAX_ATTEMPTS) begin
        fail($sformatf("%s: %0d word errors toward B met no data strobe", c, attempts));
      end
      // Every attempt lasts the same number of cycles, so attempts at a fixed period can meet
      // the same phase of a periodic traffic pattern each time: a random delay breaks it.
      if (!on_data) die[DIE_A].wait_lclk(int'($urandom_range(RETRY_DELAY_MAX, 1)));
    end while (!on_data);
    expect_chg(c, DIE_B, C_CRC_ERR, 1, 1, "CNT_CRC_ERR");
    expect_chg(c, DIE_B, C_NAK_TX, 1, 1, "CNT_NAK_TX");
    expect_chg(c, DIE_A, C_NAK_RX, 0, 0, "CNT_NAK_RX");
    expect_chg(c, DIE_A, C_REPLAY, 1, 1, "CNT_REPLAY");
    expect_chg(c, DIE_A, C_CRC_ERR, 1, window_errors_max(150), "CNT_CRC_ERR");
    expect_chg(c, DIE_A, C_NAK_TX, 1, 1, "CNT_NAK_TX");
    expect_chg(c, DIE_B, C_NAK_RX, (expected_fmt == FORMAT_F68) ? 0 : 1, 1, "CNT_NAK_RX");
    expect_chg(c, DIE_B, C_REPLAY, 1, 2, "CNT_REPLAY");
  endtask

  task case_first_replayed_lost();
    string c;
    c = "first replayed flit lost";
    set_timers(600, 100_000);
    die[DIE_A].wait_lclk(500);
    // The window only tests the replay when flits cross toward die B while it is open.
    if (mst[DIE_A].pending() == 0) fail($sformatf("%s: no writes left toward die B", c));
    snapshot_before();
    corrupt_window(DIE_B, 250);
    snapshot_after(c);
    expect_chg(c, DIE_B, C_CRC_ERR, 1, window_errors_max(250), "CNT_CRC_ERR");
    expect_chg(c, DIE_B, C_NAK_TX, 2, 2, "CNT_NAK_TX");
    expect_chg(c, DIE_A, C_NAK_RX, 2, 2, "CNT_NAK_RX");
    expect_chg(c, DIE_A, C_REPLAY, 2, 2, "CNT_REPLAY");
    expect_chg(c, DIE_A, C_CRC_ERR, 0, 0, "CNT_CRC_ERR");
  endtask

  virtual task during_traffic();
    die[DIE_A].wait_lclk(1000);
    case_nak_lost();
    case_first_replayed_lost();
    if (mst[DIE_A].pending() == 0 || mst[DIE_B].pending() == 0) begin
      fail("the traffic ended before the cases did");
    end
  endtask

  // The cases check their own counters; over the whole run only the sums are checked.
  virtual task check_counters();
    foreach (die[d]) begin
      expect_delta(d, C_ESCALATION, 0, "CNT_ESCALATION");
      expect_delta(d, C_RETRAIN, 0, "CNT_RETRAIN");
    end
  endtask

endclass
