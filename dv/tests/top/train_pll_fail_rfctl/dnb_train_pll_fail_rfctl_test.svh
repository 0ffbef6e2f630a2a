// train_pll_fail_rfctl: a relock that never comes. Die A's transmit PLL locks at 2 GT/s at power-up
// and never locks again after the relock request of MBTRAIN.SPEEDCHANGE (to 4 GT/s). At the end
// of TMR_PLL_RELOCK the PLL is not locked, so die A enters TRAINERROR with ERR_PLL_LOCK (0x37),
// context [17:16] = the rate requested (1, 4 GT/s); die B follows on the notify. The link never
// comes up.
class dnb_train_pll_fail_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_pll_fail_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    exp_trainerror = 1'b1;
    exp_err_code = 8'h37;
    exp_err_context = 32'h0001_0000;
    exp_err_context_mask = 32'h0003_0000;
    fork
      begin
        wait (die[DIE_A].afe_tx.pll_locked);
        die[DIE_A].afe_tx.pll_fail = 1'b1;
      end
    join_none
  endtask

endclass
