// pm_lost_rsp: the final response of the LTSM's PM handshake is lost (chapter "Link training
// state machine", rules H1 and H2, ACTIVE and L1; chapter "Sideband controller", "Receive checks,
// queues and acceptance"), RF-control pair, test-length timers. Die B asks for L1; after the
// adapters' entry both LTSMs send PM_REQ, and the sideband channel model gives a bad CRC to die
// A's PM_RSP, its answer to die B's PM_REQ. Die A, with its own PM_REQ answered, enters L1; die B
// drops the response and resends PM_REQ after TMR_RESEND_TIMEOUT; die A answers it from L1 with
// PM_RSP again, and die B enters L1. Expected: both dies settle in L1 (LSM and LTSM, PM_ENTRY on
// both), the entry took at least one TMR_RESEND_TIMEOUT, the checks of dnb_lost_rsp_test_base (die
// B drops one packet, sends PM_REQ twice, die A sends PM_RSP twice, die B's first error is
// ERR_SB_CRC with the header of PM_RSP, nothing stale, no TRAIN_ERROR or LINK_DOWN interrupt);
// then die B leaves L1 and writes run both ways (scoreboard) without the link going down.
class dnb_pm_lost_rsp_test extends dnb_lost_rsp_test_base;

  // Writes done, then this long without traffic before the request, so that no credit return
  // wakes the link during the entry (see pm_lost_ack).
  localparam int QUIET_CYCLES = 3000;
  longint pm_timeout = 60_000;

  virtual function string name();
    return "pm_lost_rsp";
  endfunction

  virtual task configure();
    super.configure();
    need_pair();
  endtask

  virtual task body();
    longint t0;
    longint took;
    traffic(10, 10);
    die[DIE_A].wait_lclk(QUIET_CYCLES);
    foreach (die[d]) begin
      clear_ferr(d);
      expect_irq(d, IRQ_PM_ENTRY, 1'b0, "PM_ENTRY before the request");
    end
    snapshot(SB_PM_REQ, SB_PM_RSP);
    arm_lost(DIE_A, SB_PM_RSP);
    t0 = die[DIE_A].cycles();
    set_pm_req(DIE_B, PM_L1);
    wait_pm_settled(PM_L1, pm_timeout, "L1 entry asked by B", 1);
    took = die[DIE_A].cycles() - t0;
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    if (took < RESEND_TIMEOUT_TEST) begin
      fail($sformatf("L1 after %0d cycles, before one resend timeout", took));
    end
    check_lost(DIE_A, "L1 entry");
    info($sformatf("both in L1 %0d cycles after the request", took), 0);
    set_pm_req(DIE_B, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by B");
    foreach (die[d]) expect_irq(d, IRQ_PM_EXIT, 1'b1, "PM_EXIT");
    traffic(20, 20);
    expect_no_link_down("writes after L1");
  endtask

endclass
