// train_sb_stale_rfctl: messages of an earlier attempt are discarded. As train_sb_delay_rfctl (the
// sideband from die B to die A 110 words late, TMR_RESEND_TIMEOUT 400, shorter than a round trip),
// and with random AXI4 writes running, data lane 9 toward die A sticks at 0 in ACTIVE. The retrain
// goes RETRAIN, DATATRAIN (lane 9 fails), MBTRAIN.REPAIR and DATATRAIN again; each backward
// transition raises the attempt number (rule A2), so the resent copies still on their way carry
// an older attempt and must be discarded (CNT_SB_STALE of die A grows across the retrain), while
// the LTSM checker asserts that no message is acted on outside its state and attempt. Expected:
// back to ACTIVE at 4 GT/s, full width, die A repairs lane 9, nothing lost or duplicated.
class dnb_train_sb_stale_rfctl_test extends dnb_train_test_base;

  localparam int LANE = 9;

  function new();
    num_writes = 300;
  endfunction

  virtual function string name();
    return "train_sb_stale_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    test_timers = 1'b0;
    timer_value[REG_TMR_RESEND_TIMEOUT] = 400;
    die[DIE_A].afe_rx.sb_delay_words[0] = 110;
  endtask

  virtual task stimulus();
    reg_data_t status;
    int stale_before;
    int stale_after;
    longint deadline;
    read_counter(die[DIE_A], CNT_SB_STALE, stale_before);
    die[DIE_A].wait_lclk(800);
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(0, LANE)] = die[DIE_A].afe_rx.STUCK_LOW;
    info($sformatf("lane %0d toward die A stuck at 0", LANE), 0);
    deadline = die[DIE_A].cycles() + 60_000;
    do begin
      die[DIE_A].wait_lclk(100);
      die[DIE_A].apb.read(REG_LINK_STATUS, status);
      if (die[DIE_A].cycles() > deadline) fail("die A did not leave ACTIVE");
    end while (int'(status[LINK_STATUS_LTSM_LSB+:5]) == LTSM_ACTIVE);
    do begin
      die[DIE_A].wait_lclk(100);
      die[DIE_A].apb.read(REG_LINK_STATUS, status);
      if (die[DIE_A].cycles() > deadline) fail("die A did not return to ACTIVE");
      if (int'(status[LINK_STATUS_LTSM_LSB+:5]) == LTSM_TRAINERROR)
        fail("TRAINERROR in the retrain");
    end while (int'(status[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE);
    read_counter(die[DIE_A], CNT_SB_STALE, stale_after);
    info($sformatf(
         "die A: CNT_SB_STALE %0d before the retrain, %0d after", stale_before, stale_after), 0);
    if (stale_after <= stale_before) fail("no stale message discarded in the retrain");
    expect_repair(DIE_A, 0, LANE);
  endtask

  virtual task check_after();
    foreach (die[i]) check_link(die[i]);
  endtask

endclass
