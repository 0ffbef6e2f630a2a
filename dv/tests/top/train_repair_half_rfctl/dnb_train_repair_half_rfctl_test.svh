// train_repair_half_rfctl: one failed lane more than the spares in one module: toward die B lanes
// 1, 4 and 6 stuck at 0 (RF-control: 16 lanes, 2 spares). Repair records of chapter "Link
// training state machine": the low half region [0, 10) holds 3 failures, more than Sc = 2, the
// high half region [8, 18) none, so half_upper = 1 and the verdict is WIDTH (Lb / 2 = 8 is at
// least 16 / 4, 3 failures are at most Lb / 4 = 4). Expected on both dies: half width (WIDTH 1,
// 8 active lanes), 4 GT/s, F68; die B runs the upper half, which holds no failed lane, so
// LANE_REPAIR is 0 on both dies; then random AXI4 writes in both directions pass the
// scoreboard over the half-width link.
class dnb_train_repair_half_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_half_rfctl";
  endfunction

  virtual task inject();
    int lanes[3] = '{1, 4, 6};
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
  endtask

endclass
