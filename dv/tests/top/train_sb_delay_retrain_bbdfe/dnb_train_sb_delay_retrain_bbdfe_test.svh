// train_sb_delay_retrain_bbdfe: the test train_sb_delay_retrain_rfctl (a commanded retrain and a
// retrain with a lane repair across a sideband delayed by about 550 link-clock cycles in both
// directions, with traffic and nothing lost) on a Baseband-DFE pair: two modules of 64 + 4
// lanes, 8 GT/s, F256; lane 6 of module 0 toward die B fails.
class dnb_train_sb_delay_retrain_bbdfe_test extends dnb_train_sb_delay_retrain_rfctl_test;

  virtual function string name();
    return "train_sb_delay_retrain_bbdfe";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
