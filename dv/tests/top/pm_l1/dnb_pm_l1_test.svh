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
// Each entry is checked once it has settled (wait_settled): an entry may be undone at once by a
// credit return that waits behind the drain (see wait_settled), after which the link enters again.
class dnb_pm_l1_test extends dnb_regs_top_test_base;

  int pm_state = PM_L1;
  int num_writes = 40;  // per direction and phase, plusarg +NUM_WRITES
  longint pm_timeout = 60_000;  // cycles for one entry or exit (L2 exit trains the mainband)
  // An entry has settled when both dies are still in the power state this many cycles after
  // both were seen in it: more than the time a credit return held by the drain takes to wake the
  // link after the entry (at once) or a credit freed at the entry takes to become due
  // (TMR_CREDIT_RETURN, 32 cycles with the test-length timers).
  int pm_settle_cycles = 1000;
  int max_reentries = 3;  // exits by held credit returns tolerated per entry
  int reentries = 0;  // exits seen before an entry settled, over the whole test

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
      if (!in_pm_state(pm_state, lsm, ltsm, up)) begin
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

  // Wait until both dies are in the power state and still there pm_settle_cycles later. LSM_STATE
  // alone is not enough: it shows L1 (L2) also in L1.WAKE (L2.WAKE). And an entry may be undone
  // at once: the drain stops new flits at the FDI (pl_trdy low) from the start of ACTIVE.PM_DRAIN
  // or PM_REMOTE, but credits keep being freed by messages still arriving (the responses to the
  // last requests, which may come after the requester's transmit side has been idle for
  // PM_IDLE_CYCLES); their credit return waits at the FDI and wakes the link from L1.IDLE (L2.IDLE)
  // ("pending transfers wake the link", chapters "Protocol layer" and "Die-to-die adapter"). The
  // link then enters again after the idle time. Such an exit sets IRQ_STATUS.PM_EXIT, which is
  // cleared here so that a later exit check sees only its own exit. Fails after
  // max_reentries exits or (max_reentries + 1) * pm_timeout cycles.
  task wait_settled(string what);
    longint deadline;
    int lsm;
    int ltsm;
    bit up;
    bit settled;
    int exits;
    deadline = die[DIE_A].cycles() + longint'(max_reentries + 1) * pm_timeout;
    exits = 0;
    forever begin
      wait_both_pm(pm_state, deadline - die[DIE_A].cycles(), what);
      die[DIE_A].wait_lclk(pm_settle_cycles);
      settled = 1'b1;
      foreach (die[d]) begin
        reg_data_t s;
        read_lsm(d, lsm, ltsm, up);
        if (!in_pm_state(pm_state, lsm, ltsm, up)) settled = 1'b0;
        die[d].apb.read(REG_IRQ_STATUS, s);
        if (s[IRQ_PM_EXIT]) begin
          settled = 1'b0;
          die[d].apb.write(REG_IRQ_STATUS, 32'(1'b1) << IRQ_PM_EXIT);
        end
      end
      if (settled) break;
      exits++;
      reentries++;
      info($sformatf(
           "%s: the link left the power state again before it settled (exit %0d)", what, exits), 0);
      if (exits > max_reentries) begin
        fail($sformatf("%s: the link left the power state %0d times before it settled", what, exits
             ));
      end
    end
    info($sformatf("%s: settled in the power state at cycle %0d", what, die[DIE_A].cycles()), 0);
  endtask

  task enter(int requester, string what);
    set_pm_req(requester, pm_state);
    wait_settled(what);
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
    wait_settled("entry again after the idle time");
    check_in_state("entry again after the idle time");
    // 4: woken by the partner's traffic
    leave_by_traffic(DIE_A, "wake by traffic of the partner");
    wait_settled("entry again after the partner's traffic");
    check_in_state("entry again after the partner's traffic");
    // 5: left by die B
    set_pm_req(DIE_B, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by B");
    check_active("exit asked by B");
    traffic(num_writes, num_writes);
    expect_no_link_down("power-management entries and exits");
    info($sformatf(
         "%0d and %0d writes sent, %0d exits before an entry settled",
         writes_sent[DIE_A],
         writes_sent[DIE_B],
         reentries
         ), 0);
  endtask

endclass
