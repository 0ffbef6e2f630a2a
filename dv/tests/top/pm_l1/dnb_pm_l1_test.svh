// pm_l1: L1 entry and exit between two dies, requested by either die through LINK_CTRL.PM_REQ,
// with random AXI4 writes in both directions before, between and after, all checked by the
// scoreboard (nothing lost, duplicated or reordered). pm_l2 runs the same sequence with L2
// (pm_state). Sequence (chapter "Die-to-die adapter", transition table and "PM entry ordering"):
//   1. traffic; die A asks for the state: both LSMs reach it (LINK_STATUS.LSM_STATE, LTSM_STATE),
//      IRQ_STATUS.PM_ENTRY on both, the front-end power of both dies' modules follows (L1:
//      standby, L2: off), and both stay there while idle;
//   2. die A sets PM_REQ = 0: both return to ACTIVE, IRQ_STATUS.PM_EXIT on both, power on;
//      traffic;
//   3. die B asks for the state (the other side); both enter it. Writes queued on die B (the
//      die that asked) wake the link; with PM_REQ still set, die B enters again after the idle
//      time (PM_IDLE_CYCLES) once its traffic is done;
//   4. writes queued on die A (the partner, whose PM_REQ is 0) wake the link; die B enters
//      again after the traffic;
//   5. die B sets PM_REQ = 0: both ACTIVE; traffic. The link never went down.
class dnb_pm_l1_test extends dnb_regs_top_test_base;

  int pm_state = PM_L1;
  int num_writes = 40;  // per direction and phase, plusarg +NUM_WRITES
  longint pm_timeout = 60_000;  // cycles for one entry or exit (L2 exit trains the mainband)

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return "pm_l1";
  endfunction

  function int lsm_of(int pm);
    return (pm == PM_L2) ? LSM_L2 : LSM_L1;
  endfunction

  // Both dies in the power state: LSM and LTSM states, interrupt, front-end power.
  task check_in_state(string what);
    int lsm;
    int ltsm;
    bit up;
    foreach (die[d]) begin
      read_lsm(d, lsm, ltsm, up);
      if (!up || lsm != lsm_of(pm_state) || ltsm != ((pm_state == PM_L2) ? LTSM_L2 : LTSM_L1)) begin
        fail($sformatf(
             "die %s: %s: LINK_UP %0b, LSM %0d, LTSM %0d", die[d].name, what, up, lsm, ltsm));
      end
      expect_irq(d, IRQ_PM_ENTRY, 1'b1, {what, ": PM_ENTRY"});
      expect_power(d, (pm_state == PM_L2) ? MB_OFF : MB_STANDBY, what);
    end
  endtask

  task check_active(string what);
    foreach (die[d]) begin
      expect_irq(d, IRQ_PM_EXIT, 1'b1, {what, ": PM_EXIT"});
      expect_power(d, MB_ON, what);
    end
  endtask

  task enter(int requester, string what);
    set_pm_req(requester, pm_state);
    wait_both_lsm(lsm_of(pm_state), pm_timeout, what);
    check_in_state(what);
  endtask

  task leave_by_traffic(int d, string what);
    writes(d, num_writes / 2);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, what);
    wait_masters_idle(longint'(num_writes) * 400 + pm_timeout);
    check_active(what);
  endtask

  virtual task body();
    traffic(num_writes, num_writes);
    // 1 and 2: entered and left by die A
    enter(DIE_A, "entry asked by A");
    die[DIE_A].wait_lclk(1000);
    wait_both_lsm(lsm_of(pm_state), 1, "idle link stays in the power state");
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by A");
    check_active("exit asked by A");
    traffic(num_writes, num_writes);
    // 3: entered by die B, woken by die B's traffic, entered again by the idle time
    enter(DIE_B, "entry asked by B");
    leave_by_traffic(DIE_B, "wake by traffic of the die that asked");
    wait_both_lsm(lsm_of(pm_state), pm_timeout, "entry again after the idle time");
    check_in_state("entry again after the idle time");
    // 4: woken by the partner's traffic
    leave_by_traffic(DIE_A, "wake by traffic of the partner");
    wait_both_lsm(lsm_of(pm_state), pm_timeout, "entry again after the partner's traffic");
    check_in_state("entry again after the partner's traffic");
    // 5: left by die B
    set_pm_req(DIE_B, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by B");
    check_active("exit asked by B");
    traffic(num_writes, num_writes);
    expect_no_link_down("power-management entries and exits");
    info($sformatf("%0d and %0d writes sent", writes_sent[DIE_A], writes_sent[DIE_B]), 0);
  endtask

endclass
