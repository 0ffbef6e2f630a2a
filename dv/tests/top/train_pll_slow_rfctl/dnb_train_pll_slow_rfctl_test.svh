// train_pll_slow_rfctl: a speed change that waits on a PLL relock longer than the default timer.
// The transmit PLLs of both dies take 1,200 cycles to relock, six times the test-length
// TMR_PLL_RELOCK of 200; software runs with LINK_CTRL.TEST_TIMERS = 0, writes every timer with its
// test-length value and TMR_PLL_RELOCK with 1,500. MBTRAIN.SPEEDCHANGE must wait for lock at the
// end of that timer, so the pair trains to 4 GT/s, full width, F68, and the PLL model shows one
// relock of at least 1,200 cycles per die; random AXI4 writes then pass the scoreboard. (With the
// test-length 200 the same relock is TRAINERROR ERR_PLL_LOCK: train_pll_fail_rfctl.)
class dnb_train_pll_slow_rfctl_test extends dnb_train_test_base;

  localparam int RELOCK = 1200;

  virtual function string name();
    return "train_pll_slow_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    test_timers = 1'b0;
    timer_value[REG_TMR_PLL_RELOCK] = 1500;
    foreach (die[i]) die[i].afe_tx.pll_relock_cycles = RELOCK;
  endtask

  virtual task body();
    foreach (die[i]) begin
      longint took;
      took = die[i].afe_tx.last_lock_rise_cycle - die[i].afe_tx.last_relock_req_cycle;
      info($sformatf("die %s: PLL relock took %0d cycles", die[i].name, took), 0);
      if (die[i].afe_tx.relock_requests != 1 || took < RELOCK) begin
        fail(
            $sformatf(
            "die %s: %0d relocks, last %0d cycles", die[i].name, die[i].afe_tx.relock_requests, took
            ));
      end
    end
    super.body();
  endtask

endclass
