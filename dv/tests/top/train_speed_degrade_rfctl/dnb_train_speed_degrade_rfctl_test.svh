// train_speed_degrade_rfctl: data training fails only at the top rate. Toward die B every data and
// spare lane flips a bit in 20 % of its words while die A's transmit PLL runs at 4 GT/s, and is
// clean at 2 GT/s. MBINIT.REPAIRMB (2 GT/s) passes; MBTRAIN.DATATRAIN at 4 GT/s fails all 18
// lanes, more than Lb / 4, so the verdict is SPEED: MBTRAIN.SPEEDDEGRADE, SPEEDCHANGE back to
// 2 GT/s (a second relock on each die), DATATRAIN passes. Expected: 2 GT/s, full width, no repair
// (the failures seen only at speed are forgotten), F68; random AXI4 writes then pass the
// scoreboard.
class dnb_train_speed_degrade_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_speed_degrade_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.rate_err_ppm[RATE_GT4] = 200_000;
    exp_rate = RATE_GT2;
    foreach (die[i]) exp_relocks_min[i] = 2;
  endtask

endclass
