// train_pll_timeout_rfctl: a relock longer than the timer in force. Both transmit PLLs relock
// after 1,200 cycles while TMR_PLL_RELOCK keeps its test-length value of 200 (TEST_TIMERS = 1).
// Lock is checked at the end of the timer, so the speed change fails: TRAINERROR ERR_PLL_LOCK
// (0x37), context [17:16] = 1 (4 GT/s requested). The link never comes up.
class dnb_train_pll_timeout_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_pll_timeout_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    foreach (die[i]) die[i].afe_tx.pll_relock_cycles = 1200;
    exp_trainerror = 1'b1;
    exp_err_code = 8'h37;
    exp_err_context = 32'h0001_0000;
    exp_err_context_mask = 32'h0003_0000;
  endtask

endclass
