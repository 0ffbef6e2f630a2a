// train_half_degrade_rfctl: a failure beyond half width. Toward die B lanes 1, 4 and 6 stuck at 0
// (as train_repair_half_rfctl: MBINIT.REPAIRMB gives WIDTH, die B on the upper half [8, 18)), and
// lanes 9, 12 and 15 of that half flip a bit in 30 % of their words while die A's transmit PLL
// runs at 4 GT/s (clean at 2 GT/s). Repair records of chapter "Link training state machine": in
// MBTRAIN.DATATRAIN at 4 GT/s the current region [8, 18) holds 3 failures, more than Sc = 2, and
// the width is no longer the base width (rule 4: no narrower width below half in a pair of equal
// configurations), so the verdict is SPEED: MBTRAIN.SPEEDDEGRADE to 2 GT/s with F = F_hard and
// width_hard (half), where DATATRAIN passes. Expected on both dies: 2 GT/s, half width (8 active
// lanes), nothing repaired, two relocks per die, F68; then random AXI4 writes in both directions
// pass the scoreboard.
class dnb_train_half_degrade_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_half_degrade_rfctl";
  endfunction

  virtual task inject();
    int stuck_lanes[3] = '{1, 4, 6};
    int fast_lanes [3] = '{9, 12, 15};
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (stuck_lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, stuck_lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    foreach (fast_lanes[i]) begin
      die[DIE_B].afe_rx.fast_err_ppm[die[DIE_B].afe_rx.data_lane(0, fast_lanes[i])] = 300_000;
    end
    die[DIE_B].afe_rx.fast_err_rate = RATE_GT4;
    exp_rate = RATE_GT2;
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
    foreach (die[i]) exp_relocks_min[i] = 2;
  endtask

endclass
