// train_repair_half_bbdfe: one failure more than the spares in one module of a Baseband-DFE pair:
// toward die B lanes 2, 9, 17, 25 and 30 of module 0 stuck at 0 (5 failures, 4 spares) and lane 50
// of module 1. Module 0's low half region [0, 36) holds 5 failures, more than Sc = 4; the high
// half [32, 68) none, so its verdict is WIDTH (Lb / 2 = 32 >= 64 / 4, 5 failures <= Lb / 4 = 16).
// Every active module goes to half width: module 0 runs the upper half without repair; module 1
// (low [0, 36) clean) runs the lower half, which does not contain lane 50, so nothing is repaired
// there either. Expected on both dies: half width (32 lanes per module), 8 GT/s, F256,
// LANE_REPAIR 0; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_repair_half_bbdfe_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_half_bbdfe";
  endfunction

  virtual task inject();
    int lanes[5] = '{2, 9, 17, 25, 30};
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(1, 50)] = die[DIE_B].afe_rx.STUCK_LOW;
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
  endtask

endclass
