// train_repair_bbdfe: lane repair in either module of a Baseband-DFE pair (2 modules of 64 lanes
// plus 4 spares): toward die A lane 40 of module 1 stuck at 0 and lane 7 of module 0 noisy
// (30 % of words); toward die B four failures in module 1 (lanes 0, 21, 42 and 63, as many as the
// spares), none in module 0. Every module's region holds at most 4 failures, so the verdict is
// REPAIR: full width, 8 GT/s, F256, each receiving die's LANE_REPAIR and REPAIR_MAP show its
// failed lanes per module; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_repair_bbdfe_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_bbdfe";
  endfunction

  virtual task inject();
    int lanes[4] = '{0, 21, 42, 63};
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(1, 40)]  = die[DIE_A].afe_rx.STUCK_LOW;
    die[DIE_A].afe_rx.err_ppm[die[DIE_A].afe_rx.data_lane(0, 7)] = 300_000;
    expect_repair(DIE_A, 0, 7);
    expect_repair(DIE_A, 1, 40);
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(1, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_HIGH;
      expect_repair(DIE_B, 1, lanes[i]);
    end
  endtask

endclass
