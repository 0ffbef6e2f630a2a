// train_degrade_m2x16: failed lanes without spares at training, on a pair of two 16-lane
// modules with no spare lanes (test configuration dnb_tb_cfgs_pkg::cfg_m2x16). Toward die A
// module 0 lane 3 sticks at 0; toward die B module 1 lane 12 sticks at 1. With Sc = 0 no region
// of 16 lanes can be repaired, so the verdict of chapter "Link training state machine" is WIDTH
// (the width is the base width, 8 lanes are at least a quarter of 16, the gearbox 2 is at most 8,
// the half the record selects is clean, one failure is at most Lb / 4): every module of both
// dies runs half width (8 active lanes), module 0 toward die A on its upper half (its lower half
// holds the failure), module 1 toward die B on its lower half; 8 GT/s, F68, nothing repaired
// (LANE_REPAIR 0); lane skew as in the bring-up tests; then random AXI4 writes in both directions
// pass the scoreboard over the half-width striping (two strobes per RDI word).
class dnb_train_degrade_m2x16_test extends dnb_train_test_base;

  virtual function string name();
    return "train_degrade_m2x16";
  endfunction

  virtual task inject();
    need_pair(dnb_tb_cfgs_pkg::cfg_m2x16(), dnb_tb_cfgs_pkg::cfg_m2x16(),
              "two dies of two 16-lane modules without spares (dv/tb/tb_m2x16.f)");
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(0, 3)] = die[DIE_A].afe_rx.STUCK_LOW;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(1, 12)] = die[DIE_B].afe_rx.STUCK_HIGH;
    exp_width[DIE_A] = WIDTH_HALF;
    exp_width[DIE_B] = WIDTH_HALF;
  endtask

endclass
