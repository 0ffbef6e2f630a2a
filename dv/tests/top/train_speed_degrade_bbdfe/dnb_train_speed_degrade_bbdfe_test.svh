// train_speed_degrade_bbdfe: data training fails only at 8 GT/s on a Baseband-DFE pair. Toward die
// A every data and spare lane of both modules flips a bit in 20 % of its words while die B's
// transmit PLL runs at 8 GT/s. DATATRAIN at 8 GT/s fails every lane, the verdict is SPEED, and the
// link degrades to 4 GT/s, where DATATRAIN passes. Expected: 4 GT/s, full width, both modules,
// no repair, F256; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_speed_degrade_bbdfe_test extends dnb_train_test_base;

  virtual function string name();
    return "train_speed_degrade_bbdfe";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    die[DIE_A].afe_rx.rate_err_ppm[RATE_GT8] = 200_000;
    exp_rate = RATE_GT4;
    foreach (die[i]) exp_relocks_min[i] = 2;
  endtask

endclass
