// train_repair_over_rfctl: failures beyond half width: toward die B lanes 1, 4, 6 (low half) and
// 9, 12, 15 (high half) stuck at 0. Both half regions hold 3 failures, more than Sc = 2, and the
// module has 6 failed lanes, more than Lb / 4 = 4, so the record's verdict is SPEED, which in
// MBINIT.REPAIRMB (2 GT/s, the bottom of the ladder) is TRAINERROR ERR_LANE_REPAIR (0x35) with
// context [23:16] = 6 failed lanes and [25:24] = module 0. A same-configuration pair has no
// narrower width than half (quarter width is the base width of a mixed pair only).
class dnb_train_repair_over_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_over_rfctl";
  endfunction

  virtual task inject();
    int lanes[6] = '{1, 4, 6, 9, 12, 15};
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    exp_trainerror = 1'b1;
    exp_err_code = 8'h35;
    exp_err_context = 32'h0006_0000;
    exp_err_context_mask = 32'h03FF_0000;
  endtask

endclass
