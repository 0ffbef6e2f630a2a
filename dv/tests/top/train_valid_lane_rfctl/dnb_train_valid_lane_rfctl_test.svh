// train_valid_lane_rfctl: the valid lane toward die A stuck at 0. MBINIT.REPAIRVAL checks the
// valid lane; there is no spare valid lane, so the outcome is TRAINERROR ERR_VALID_REPAIR (0x33),
// context [25:24] = module 0.
class dnb_train_valid_lane_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_valid_lane_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.valid_lane(0)] = die[DIE_A].afe_rx.STUCK_LOW;
    exp_trainerror = 1'b1;
    exp_err_code = 8'h33;
    exp_err_context = 0;
    exp_err_context_mask = 32'h0300_0000;
  endtask

endclass
