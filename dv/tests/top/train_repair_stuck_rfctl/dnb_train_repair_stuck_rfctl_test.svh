// train_repair_stuck_rfctl: a stuck data lane in each direction of an RF-control pair (16 lanes
// plus 2 spares): lane 5 toward die B stuck at 0, lane 12 toward die A stuck at 1. Each fails the
// MBINIT.REPAIRMB compare (or an earlier lane check, which adds it to the same failed mask), and
// the specification's verdict is REPAIR: each receiving die replaces its lane by a spare at full
// width (LANE_REPAIR.M0 = 1, REPAIR_MAP_M0 entry 0 = the lane), at 4 GT/s and F68; then random
// AXI4 writes in both directions pass the scoreboard.
class dnb_train_repair_stuck_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_stuck_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 5)]  = die[DIE_B].afe_rx.STUCK_LOW;
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(0, 12)] = die[DIE_A].afe_rx.STUCK_HIGH;
    expect_repair(DIE_B, 0, 5);
    expect_repair(DIE_A, 0, 12);
  endtask

endclass
