// err_nop_idle_f68: a flit error on an idle link, RF-control pair in F68 (err_nop_idle_f256 runs
// the same cases in F256 on a Baseband-DFE pair). Rules of the chapter "Die-to-die adapter": TF5
// (a NOP carries the transmitter's next sequence number, and a nak with nothing to replay is
// answered with such a NOP at once), TR9 (NAK_SENT and the nak timer) and TR13 (PM entry needs
// the receiver NORMAL). Two cases, each on a link that has gone quiet after a short burst of
// writes, then ten nak timeouts (TMR_NAK 128, the test-length value) without traffic:
//   1. A corrupted NOP. The ack interval is raised to 3,000 cycles, so that the last ack of the
//      burst leaves alone in a NOP well after every payload flit; the first NOP either die sends
//      after the burst is corrupted toward its partner (every word of one data lane for 12
//      cycles). The partner enters NAK_SENT and naks; the sender has nothing to replay and
//      answers with a NOP carrying its next sequence number, which ends NAK_SENT.
//   2. A corrupted last payload flit of a burst: on the quiet link die A issues one write of one
//      beat, whose flit is the last (and only) payload flit of its burst; that flit is corrupted
//      toward B. B naks, A replays it once and B accepts it.
// Checks per case: the window hit (a CRC error on the receiver; else the case is tried again, at
// most 8 times); in case 1 the sender took no FDI beat after the corrupted NOP (the link stayed
// idle: a new payload flit would end NAK_SENT by itself; else the case is tried again). In case 2
// a flit that follows (the write's data, a credit return) is a sequence gap for the receiver and
// keeps NAK_SENT, so only the replay can end it. Then: the receiver sent exactly one nak (no
// nak-timer expiry), the sender received one and
// replayed none (case 1) or one (case 2); no escalation and no retrain on either die; the
// receiver entered NAK_SENT once and left it within the bound of the chapter (NAK_SENT_BOUND
// link-clock cycles from its entry; the time is taken by the observer dnb_adapter_sva_nop). Then
// die A asks for L1: both dies enter it and settle, leave it, and writes run both ways (scoreboard:
// nothing lost, duplicated or reordered). On the old rule (NAK_SENT ended only by a payload flit,
// a retrain or a link reset) case 1 fails: the nak timer expires every 128 cycles and the fourth
// expiry escalates to a retrain.
class dnb_err_nop_idle_f68_test extends dnb_case_test_base;

  // Link counters (index from REG_CNT_BASE, chapter "Register map")
  localparam int CNT_ESCALATION = 6;
  localparam int NUM_CNT_READ = 14;
  // Timer registers (chapter "Register map", "Timers") and the values of the cases
  localparam reg_data_t ACK_HOLD = 3000;
  localparam reg_data_t REPLAY_LONG = 100_000;
  localparam int TMR_NAK_TEST = 128;
  localparam int NAK_TIMEOUTS = 10;
  // Chapter "Die-to-die adapter", TR9: NAK_SENT after a flit error on an idle link ends within
  // this many link-clock cycles (one nak round trip).
  localparam longint NAK_SENT_BOUND = 96;
  localparam int WINDOW_CYCLES = 12;
  localparam int ALL_WORDS_PPM = 1_000_000;
  localparam int MAX_ATTEMPTS = 8;
  localparam int TRIGGER_WAIT = 6000;  // cycles to wait for the flit to corrupt
  localparam int CASE_NOP = 0;
  localparam int CASE_PAYLOAD = 1;

  string test_name = "err_nop_idle_f68";
  int expected_format = FORMAT_F68;
  int num_writes = 8;  // per direction for the burst before each case, plusarg +NUM_WRITES
  longint cnt0[NUM_DIES][NUM_CNT_READ];
  longint cnt1[NUM_DIES][NUM_CNT_READ];

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return test_name;
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_RF_CONTROL && die[DIE_B].cfg == dnb_pkg::CFG_RF_CONTROL;
  endfunction

  task snapshot(output longint v[NUM_DIES][NUM_CNT_READ]);
    foreach (die[d]) for (int i = 0; i < NUM_CNT_READ; i++) read_counter(d, i, v[d][i]);
  endtask

  function longint chg(int d, int i);
    return cnt1[d][i] - cnt0[d][i];
  endfunction

  function void expect_chg(string c, int d, int i, longint lo, longint hi, string what);
    if (chg(d, i) < lo || chg(d, i) > hi) begin
      fail($sformatf(
           "%s: die %s %s rose by %0d, expected %0d to %0d", c, die[d].name, what, chg(d, i), lo, hi
           ));
    end
  endfunction

  // Every word toward die d on data lane 0 of module 0 corrupted for WINDOW_CYCLES cycles.
  task corrupt_toward(int d);
    afe_vif_t vif;
    int lane;
    vif = die[d].afe_rx;
    lane = vif.data_lane(0, 0);
    vif.err_ppm[lane] = ALL_WORDS_PPM;
    die[d].wait_lclk(WINDOW_CYCLES);
    vif.err_ppm[lane] = 0;
  endtask

  // One write of one beat from die A (the burst of case 2).
  function void one_beat_write();
    dnb_axi_txn t;
    t = new();
    t.randomize_write(die[DIE_A].cfg, 64'h0000_0040_0000_0000, 64'h4_0000, 1,
                      dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
    mst[DIE_A].put(t);
    writes_sent[DIE_A]++;
    beats_sent[DIE_A] += longint'(t.len) + 1;
  endfunction

  // Wait for the flit of the case: the first NOP of either die (case 1) or the first payload
  // flit of die A (case 2, its one-beat write, issued here) that the retry engine hands to its
  // gearbox; returns its sender.
  task wait_trigger(int kind, string c, output int sender, output bit found);
    longint nop0[NUM_DIES];
    longint pl0;
    foreach (die[d]) nop0[d] = dnb_adapter_sva_pkg::nop_tx[d];
    pl0 = dnb_adapter_sva_pkg::payload_tx[DIE_A];
    found = 1'b0;
    sender = DIE_A;
    if (kind == CASE_PAYLOAD) one_beat_write();
    for (int t = 0; t < TRIGGER_WAIT && !found; t++) begin
      die[DIE_A].wait_lclk(1);
      if (kind == CASE_PAYLOAD) begin
        if (dnb_adapter_sva_pkg::payload_tx[DIE_A] != pl0) found = 1'b1;
      end else begin
        foreach (die[d]) begin
          if (!found && dnb_adapter_sva_pkg::nop_tx[d] != nop0[d]) begin
            found  = 1'b1;
            sender = d;
          end
        end
      end
    end
    if (!found) info($sformatf("%s: no flit to corrupt within %0d cycles", c, TRIGGER_WAIT), 0);
  endtask

  // The timers of the case on both dies (LINK_CTRL.TEST_TIMERS = 0, every timer register at its
  // test-length value but TMR_REPLAY, and TMR_ACK_INTERVAL in case 1).
  task case_timers(int kind);
    foreach (die[d]) begin
      own_timers(d, REPLAY_LONG);
      if (kind == CASE_NOP) die[d].apb.write(R_TMR_ACK_INTERVAL, ACK_HOLD);
    end
  endtask

  task test_timers();
    foreach (die[d]) die[d].apb.write(REG_LINK_CTRL, link_ctrl_value(d));
  endtask

  task run_case(int kind);
    string c;
    int s;
    int p;
    bit found;
    bit done;
    longint beats0;
    longint longest;
    c = (kind == CASE_NOP) ? "corrupted NOP on an idle link" :
        "corrupted last payload flit of a burst";
    done = 1'b0;
    for (int attempt = 1; attempt <= MAX_ATTEMPTS && !done; attempt++) begin
      case_timers(kind);
      writes(DIE_A, num_writes);
      writes(DIE_B, num_writes);
      wait_masters_idle(longint'(2 * num_writes) * 400 + 20_000);
      // quiet: the last credit returns and acks of the burst have gone (case 2)
      die[DIE_A].wait_lclk((kind == CASE_NOP) ? 200 : 2000);
      snapshot(cnt0);
      wait_trigger(kind, c, s, found);
      p = 1 - s;
      beats0 = dnb_adapter_sva_pkg::beats_taken[s];
      dnb_adapter_sva_pkg::nak_sent_clear(p);
      if (found) corrupt_toward(p);
      die[DIE_A].wait_lclk(NAK_TIMEOUTS * TMR_NAK_TEST);
      snapshot(cnt1);
      if (!found) begin
        test_timers();
        die[DIE_A].wait_lclk(2000);
        continue;
      end
      longest = dnb_adapter_sva_pkg::nak_sent_longest_now(p);
      info($sformatf(
           "%s, attempt %0d: flit of die %s corrupted; die %s CRC errors %0d, naks sent %0d; %s",
           c,
           attempt,
           die[s].name,
           die[p].name,
           chg(
               p, CNT_CRC_ERR
           ),
           chg(
               p, CNT_NAK_TX
           ),
           $sformatf(
               "naks received %0d, replays %0d; NAK_SENT entered %0d times, longest %0d cycles",
               chg(
                   s, CNT_NAK_RX
               ),
               chg(
                   s, CNT_REPLAY
               ),
               dnb_adapter_sva_pkg::nak_sent_entries[p],
               longest
           )
           ), 0);
      if (chg(p, CNT_CRC_ERR) == 0) begin
        info($sformatf("%s: the window missed the flit, trying again", c), 0);
      end else if (kind == CASE_NOP && dnb_adapter_sva_pkg::beats_taken[s] != beats0) begin
        info($sformatf("%s: die %s sent more flits after it, trying again", c, die[s].name), 0);
      end else begin
        done = 1'b1;
      end
      test_timers();
      if (!done) die[DIE_A].wait_lclk(2000);
    end
    if (!done) fail($sformatf("%s: no attempt of %0d corrupted a last flit", c, MAX_ATTEMPTS));
    wait_masters_idle(20_000);
    expect_chg(c, p, CNT_NAK_TX, 1, 1, "CNT_NAK_TX");
    expect_chg(c, s, CNT_NAK_RX, 1, 1, "CNT_NAK_RX");
    expect_chg(c, s, CNT_REPLAY, (kind == CASE_NOP) ? 0 : 1, (kind == CASE_NOP) ? 0 : 1,
               "CNT_REPLAY");
    foreach (die[d]) begin
      expect_chg(c, d, CNT_ESCALATION, 0, 0, "CNT_ESCALATION");
      expect_chg(c, d, CNT_RETRAIN, 0, 0, "CNT_RETRAIN");
    end
    if (dnb_adapter_sva_pkg::nak_sent_entries[p] != 1) begin
      fail($sformatf(
           "%s: die %s entered NAK_SENT %0d times, expected once",
           c,
           die[p].name,
           dnb_adapter_sva_pkg::nak_sent_entries[p]
           ));
    end
    if (dnb_adapter_sva_pkg::in_nak_sent[p] || longest > NAK_SENT_BOUND) begin
      fail($sformatf(
           "%s: die %s stayed in NAK_SENT %0d cycles%s, the bound is %0d",
           c,
           die[p].name,
           longest,
           dnb_adapter_sva_pkg::in_nak_sent[p] ? " and is still in it" : "",
           NAK_SENT_BOUND
           ));
    end
  endtask

  virtual task body();
    reg_data_t v;
    if (!pair_ok()) fail({"this test does not run on the ", TB_PAIR_NAME});
    foreach (die[d]) begin
      die[d].apb.read(REG_LINK_PARAMS, v);
      if (int'(v[LINK_PARAMS_FORMAT_LSB+:2]) != expected_format) begin
        fail($sformatf(
             "die %s: format %0d, expected %0d",
             die[d].name,
             v[LINK_PARAMS_FORMAT_LSB+:2],
             expected_format
             ));
      end
    end
    traffic(num_writes, num_writes);
    run_case(CASE_NOP);
    run_case(CASE_PAYLOAD);
    // PM entry on the link that had the flit errors (TR13: both receivers NORMAL).
    set_pm_req(DIE_A, PM_L1);
    wait_pm_settled(PM_L1, 60_000, "L1 entry after the flit errors");
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, 60_000, "L1 exit");
    traffic(num_writes, num_writes);
    expect_no_link_down("flit errors on an idle link");
  endtask

endclass
