// train_crossed_rfctl: crossed lanes: toward die B receive lanes 2 and 9 swap their sources. In
// MBINIT.REVERSAL the identity still wins (16 of 18 lanes), and the two crossed lanes fail the lane
// ID check in that orientation and are added to the failed mask: with 2 spares die B repairs both
// (LANE_REPAIR.M0 = 2, REPAIR_MAP_M0 lanes 2 and 9) at full width; die A sees a straight channel.
// Then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_crossed_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_crossed_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.cross_en[0] = 1'b1;
    die[DIE_B].afe_rx.cross_a[0]  = die[DIE_B].afe_rx.data_lane(0, 2);
    die[DIE_B].afe_rx.cross_b[0]  = die[DIE_B].afe_rx.data_lane(0, 9);
    expect_repair(DIE_B, 0, 2);
    expect_repair(DIE_B, 0, 9);
  endtask

endclass
