// train_track_lane_rfctl: the track lane toward die B stuck at 0. MBINIT.REPAIRCLK compares the
// track lane (CMP_TRACK); there is no spare track or clock lane, so the specification's outcome
// is TRAINERROR ERR_CLOCK_REPAIR (0x32), context [25:24] = module 0, and the link never comes
// up.
class dnb_train_track_lane_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_track_lane_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.track_lane(0)] = die[DIE_B].afe_rx.STUCK_LOW;
    exp_trainerror = 1'b1;
    exp_err_code = 8'h32;
    exp_err_context = 0;
    exp_err_context_mask = 32'h0300_0000;
  endtask

endclass
