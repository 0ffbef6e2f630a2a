// train_repair_half_bbdfe: more failures than spares in both modules of a Baseband-DFE pair, so
// that no module is left to fail over to and the width degrades (chapter "Link training state
// machine", degrade rules: repair, module failover, half width, speed). Toward die B lanes 2, 9,
// 17, 25 and 30 of module 0 and lanes 36, 41, 50, 57 and 63 of module 1 stuck at 0 (5 failures
// each, 4 spares). Module 0's low half region [0, 36) holds 5 failures, more than Sc = 4; its high
// half [32, 68) none, so its verdict is WIDTH (Lb / 2 = 32 >= 64 / 4, 5 failures <= Lb / 4 = 16);
// module 1's low half [0, 36) is clean, so its verdict is WIDTH with the lower half. Both modules
// are unrepairable, no module failover applies, and every active module goes to half width:
// module 0 runs the upper half without repair, module 1 the lower half without repair. Expected
// on both dies: half width (32 lanes per module), both modules, 8 GT/s, F256, LANE_REPAIR 0; then
// random AXI4 writes in both directions pass the scoreboard. failover_train_bbdfe covers the case
// with a healthy module left (module failover instead of half width).
class dnb_train_repair_half_bbdfe_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_half_bbdfe";
  endfunction

  virtual task inject();
    int lanes[5] = '{2, 9, 17, 25, 30};
    int upper[5] = '{36, 41, 50, 57, 63};
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    foreach (upper[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(1, upper[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
  endtask

endclass
