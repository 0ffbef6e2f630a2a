// pm_late_rsp: a response that arrives after the drain for an L1 entry has begun. Both dies'
// memories answer every write after LATE_B_CYCLES (80) aclk cycles, longer than the transmit
// idle time (PM_IDLE_CYCLES, 64) that starts the entry. Die B asks for L1 and the link enters;
// one write from die B wakes it; die B's transmit side is then idle for the idle time before the
// write's B comes back, so die B drains (pl_trdy low) while the B is still on its way. The B, or
// the credit return it frees, waits at an FDI during the handshake: it aborts the entry when it
// comes before the die's part of the handshake is complete, else it wakes the link from L1.IDLE
// at once ("PM entry abort", "pending transfers wake the link", chapters "Protocol layer" and
// "Die-to-die adapter"); the link enters again after the idle time. Checks: the B reaches die B's
// master (scoreboard), both dies settle in L1 with IRQ_STATUS.PM_ENTRY and standby power, at least
// one abort (CNT_PM_ABORT of either die) or exit happened before the entry settled (else the case
// was not reached and the test fails), the exit by PM_REQ = 0 and traffic in both directions
// afterwards, no LINK_DOWN.
class dnb_pm_late_rsp_test extends dnb_pm_l1_test;

  localparam int LATE_B_CYCLES = 80;

  virtual function string name();
    return "pm_late_rsp";
  endfunction

  virtual task configure();
    super.configure();
    foreach (die[d]) begin
      mem[d].b_lat_min = LATE_B_CYCLES;
      mem[d].b_lat_max = LATE_B_CYCLES;
    end
  endtask

  virtual task body();
    longint ab0[NUM_DIES];
    longint ab1[NUM_DIES];
    traffic(num_writes / 4, num_writes / 4);
    enter(DIE_B, "entry asked by B");
    reentries = 0;
    foreach (die[d]) read_counter(d, CNT_PM_ABORT, ab0[d]);
    writes(DIE_B, 1);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "wake by one write of B");
    wait_masters_idle(longint'(LATE_B_CYCLES) * 10 + pm_timeout);
    check_active("wake by one write of B");
    wait_settled("entry again with the B late");
    check_in_state("entry again with the B late");
    foreach (die[d]) read_counter(d, CNT_PM_ABORT, ab1[d]);
    if (reentries == 0 && ab1[DIE_A] == ab0[DIE_A] && ab1[DIE_B] == ab0[DIE_B]) begin
      fail("entry again with the B late: no abort or exit before the entry settled");
    end
    info($sformatf(
         "PM aborts during the late B: A %0d, B %0d",
         ab1[DIE_A] - ab0[DIE_A],
         ab1[DIE_B] - ab0[DIE_B]
         ), 0);
    set_pm_req(DIE_B, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by B");
    check_active("exit asked by B");
    traffic(num_writes / 4, num_writes / 4);
    expect_no_link_down("entry with a late response");
    info($sformatf("%0d exits before the entry settled", reentries), 0);
  endtask

endclass
