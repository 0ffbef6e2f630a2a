// train_repair_spares_rfctl: as many failed lanes as spares in one module (RF-control: 2): toward
// die B lanes 0 (stuck at 0) and 15 (stuck at 1), the two ends of the region; toward die A lane 7
// stuck at 0 and lane 8 noisy (30 % of words). The region [0, 18) holds at most 2 failures, so
// the verdict is REPAIR: full width, both lanes of each direction shifted onto the spares
// (LANE_REPAIR.M0 = 2, REPAIR_MAP_M0 entries 0 and 1 the failed lanes ascending); 4 GT/s, F68;
// then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_repair_spares_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_spares_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 0)]   = die[DIE_B].afe_rx.STUCK_LOW;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 15)]  = die[DIE_B].afe_rx.STUCK_HIGH;
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(0, 7)]   = die[DIE_A].afe_rx.STUCK_LOW;
    die[DIE_A].afe_rx.err_ppm[die[DIE_A].afe_rx.data_lane(0, 8)] = 300_000;
    expect_repair(DIE_B, 0, 0);
    expect_repair(DIE_B, 0, 15);
    expect_repair(DIE_A, 0, 7);
    expect_repair(DIE_A, 0, 8);
  endtask

endclass
