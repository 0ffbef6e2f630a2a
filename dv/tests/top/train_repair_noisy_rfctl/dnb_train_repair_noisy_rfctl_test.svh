// train_repair_noisy_rfctl: a noisy data lane in each direction of an RF-control pair: lane 3
// toward die A and lane 14 toward die B flip a bit in 30 % of their words, so the lane fails the
// MBINIT.REPAIRMB compare (LANE_ERR_LIMIT 0; 32 words per compare at 2 GT/s, no error in all of
// them has a probability of 1e-5). Expected: each receiving die replaces the lane by a spare at
// full width, 4 GT/s, F68; random AXI4 writes in both directions then pass the scoreboard (the
// noisy lane carries no data).
class dnb_train_repair_noisy_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_noisy_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_A].afe_rx.err_ppm[die[DIE_A].afe_rx.data_lane(0, 3)]  = 300_000;
    die[DIE_B].afe_rx.err_ppm[die[DIE_B].afe_rx.data_lane(0, 14)] = 300_000;
    expect_repair(DIE_A, 0, 3);
    expect_repair(DIE_B, 0, 14);
  endtask

endclass
