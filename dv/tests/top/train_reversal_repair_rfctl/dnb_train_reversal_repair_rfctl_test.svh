// train_reversal_repair_rfctl: a lane failing right after reversal detect: reversed wiring toward
// die B with receive lane 3 stuck at 0 (so it fails the lane ID check in the mirror orientation
// and every later compare), and toward die A straight wiring with lane 10 noisy. The order of the
// checks is fixed (clock, valid, reversal, lanes) and repair masks are in receive numbering, so
// die B shows REVERSED = 1 and repairs receive lane 3, die A repairs lane 10; full width, 4 GT/s;
// then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_reversal_repair_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_reversal_repair_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.reversed[0] = 1'b1;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 3)] = die[DIE_B].afe_rx.STUCK_LOW;
    die[DIE_A].afe_rx.err_ppm[die[DIE_A].afe_rx.data_lane(0, 10)] = 300_000;
    exp_reversed[DIE_B] = 1;
    expect_repair(DIE_B, 0, 3);
    expect_repair(DIE_A, 0, 10);
  endtask

endclass
