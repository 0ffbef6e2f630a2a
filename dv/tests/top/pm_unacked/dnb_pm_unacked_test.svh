// pm_unacked: a PM request while flits are still unacknowledged. Both channel directions have the
// longest latency of the channel model (48 cycles), so an ack takes about 100 cycles to come
// back, longer than the transmit idle time (PM_IDLE_CYCLES, 64) that starts a PM entry. Die A
// asks for L1 while its writes are in flight; the entry must wait in ACTIVE.PM_DRAIN until the
// retry buffer is empty and every received flit is acknowledged (TR13, "PM entry ordering"). The
// bound checker dnb_lsm_pm_sva asserts that LM_PM_REQ, LM_PM_ACK and the L1 request to the PHY
// leave only drained, and (plusarg +PM_EXPECT_DRAIN_WAIT) fails unless the requesting die did
// wait for the drain. Then both dies are in L1, every write has arrived once (scoreboard), die A
// leaves L1 and traffic runs in both directions.
class dnb_pm_unacked_test extends dnb_regs_top_test_base;

  int num_writes = 40;

  virtual function string name();
    return "pm_unacked";
  endfunction

  virtual task configure();
    super.configure();
    foreach (die[d]) die[d].afe_tx.latency_cycles = 48;
  endtask

  virtual task body();
    traffic(num_writes / 2, num_writes / 2);
    writes(DIE_A, num_writes);
    writes(DIE_B, num_writes / 4);
    // The request is made while the writes are still being sent.
    die[DIE_A].wait_lclk(100);
    set_pm_req(DIE_A, PM_L1);
    wait_masters_idle(longint'(num_writes) * 400 + 20_000);
    wait_both_lsm(LSM_L1, 60_000, "entry after the drain");
    // A credit return held back by the drain may wake the link once; it enters L1 again after
    // the idle time.
    wait_both_pm(PM_L1, 60_000, "in L1 after the drain");
    foreach (die[d]) begin
      expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
      expect_power(d, MB_STANDBY, "in L1");
    end
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, 60_000, "exit asked by A");
    traffic(num_writes, num_writes);
    expect_no_link_down("PM entry with flits unacknowledged");
  endtask

endclass
