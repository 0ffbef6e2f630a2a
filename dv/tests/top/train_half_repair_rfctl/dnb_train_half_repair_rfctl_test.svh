// train_half_repair_rfctl: a spare used at half width. Toward die B lanes 1, 4 and 6 stuck at 0
// (MBINIT.REPAIRMB gives WIDTH, die B on the upper half [8, 18) as in train_repair_half_rfctl),
// and lane 12 flips a bit in 30 % of its words while die A's transmit PLL runs at 4 GT/s. Repair
// records of chapter "Link training state machine": in MBTRAIN.DATATRAIN at 4 GT/s lane 12
// carries a logical lane and the current region [8, 18) holds one failure, at most Sc = 2, so the
// verdict is REPAIR: MBTRAIN.REPAIR shifts lane 12 onto a spare of the upper half, DATATRAIN
// again passes. Expected: 4 GT/s, half width on both dies, die B LANE_REPAIR.M0 = 1 and
// REPAIR_MAP_M0 entry 0 = lane 12 (the stuck lanes lie outside the active region), die A nothing
// repaired, F68; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_half_repair_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_half_repair_rfctl";
  endfunction

  virtual task inject();
    int stuck_lanes[3] = '{1, 4, 6};
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (stuck_lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, stuck_lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    die[DIE_B].afe_rx.fast_err_ppm[die[DIE_B].afe_rx.data_lane(0, 12)] = 300_000;
    die[DIE_B].afe_rx.fast_err_rate = RATE_GT4;
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
    expect_repair(DIE_B, 0, 12);
  endtask

endclass
