// train_clock_lane_rfctl: the forwarded clock toward die A never locks (afe_rx_clk_lock of module
// 0 stays 0). MBINIT.REPAIRCLK checks forwarded-clock lock and the track lane; there is no spare
// clock lane, so the outcome is TRAINERROR ERR_CLOCK_REPAIR (0x32), context [25:24] = module 0.
class dnb_train_clock_lane_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_clock_lane_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_A].afe_rx.fwd_lock_fail[0] = 1'b1;
    exp_trainerror = 1'b1;
    exp_err_code = 8'h32;
    exp_err_context = 0;
    exp_err_context_mask = 32'h0300_0000;
  endtask

endclass
