// train_retrain_repair_bbdfe: the retrain target on the configuration the requirement names. As
// train_retrain_repair_rfctl on a Baseband-DFE pair (two modules of 64 + 4 lanes, 8 GT/s, F256):
// with 300 random AXI4 writes running per direction, data lane 6 of module 0 toward die B sticks
// at 0 in ACTIVE; RETRAIN, DATATRAIN (lane 6 fails), MBTRAIN.REPAIR onto a spare, DATATRAIN,
// LINKINIT, ACTIVE at 8 GT/s and full width, die B LANE_REPAIR.M0 = 1, REPAIR_MAP_M0 lane 6;
// nothing lost or duplicated (scoreboard). "LATENCY retrain_repair cycles=N target=4000"; the
// test fails when the retrain takes longer (requirement: within 4,000 cycles with test-length
// timers).
class dnb_train_retrain_repair_bbdfe_test extends dnb_train_retrain_repair_rfctl_test;

  virtual function string name();
    return "train_retrain_repair_bbdfe";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
  endtask

endclass
