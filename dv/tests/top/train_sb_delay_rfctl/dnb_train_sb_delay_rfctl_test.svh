// train_sb_delay_rfctl: sideband messages arriving ahead of the partner's state. The sideband from
// die B to die A is delayed by 110 words (about 550 link-clock cycles) against 2 words the other
// way, and TMR_RESEND_TIMEOUT is 400 cycles (TEST_TIMERS = 0, the other timers at their test
// values), shorter than a round trip: die B runs ahead, so die A's messages for a state reach it
// before it gets there, and the resent copies of both dies arrive after their state has passed.
// Expected by the acceptance rules of chapter "Link training state machine": messages wait until
// their state (the LTSM checker asserts that none is acted on in another state), the copies of
// earlier states are discarded (CNT_SB_STALE above 0 on some die) and the link trains to
// 4 GT/s, full width, F68; then random AXI4 writes pass the scoreboard.
class dnb_train_sb_delay_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_sb_delay_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    test_timers = 1'b0;
    timer_value[REG_TMR_RESEND_TIMEOUT] = 400;
    die[DIE_A].afe_rx.sb_delay_words[0] = 110;
  endtask

  virtual task check_after();
    int n[NUM_DIES];
    foreach (die[i]) begin
      read_counter(die[i], CNT_SB_STALE, n[i]);
      info($sformatf("die %s: CNT_SB_STALE = %0d", die[i].name, n[i]), 0);
    end
    if (n[DIE_A] + n[DIE_B] == 0) fail("no stale sideband message was discarded");
  endtask

endclass
