// pm_abort: traffic offered at the FDI while a PM entry is under way (chapter "Die-to-die adapter",
// "PM entry abort"). A write is queued on a die the moment the LSM of the die named below reaches
// a step of the handshake (its phase as the PM checker publishes it, dnb_adapter_sva_pkg), for L1
// and L2, with the entry asked by die A and then by die B (r the requester, o its partner); both
// channel directions have the longest latency of the channel model (48 cycles), so that a drain
// waits for acks. Steps and the outcome the chapter gives:
//   drain:  r's write when r is in ACTIVE.PM_DRAIN (before its LM_PM_REQ): r aborts there;
//   wait:   r's write when r is in PM_WAIT (LM_PM_REQ sent, no answer yet): r answers LM_PM_NAK;
//   remote: a burst of writes from o timed to the arrival of r's LM_PM_REQ, so that o is busy when
//           the request arrives: o refuses it in PM_REMOTE with LM_PM_NAK. The burst is queued
//           LEAD cycles before the request is due at o: the transit from r's PM_WAIT to o's
//           PM_REMOTE as this test observed it in the wait step of the same entry (where r's
//           NAK follows the request, so o enters PM_REMOTE and leaves it again). Queued at r's
//           PM_WAIT instead, the burst leaves before the request arrives on a pair that sends
//           a flit a cycle (Baseband-DFE, F256), o is drained and answers LM_PM_ACK;
//   late:   o's write once o has answered LM_PM_ACK (o in PM_WAIT): o's part of the handshake is
//           complete, so the entry goes on and the normal wake follows.
// Checks per abort step: neither die reaches PM_ENTER or the power state while PM_REQ is set,
// both are back in ACTIVE.RUN, the aborting die decided in that phase (checker record) and its
// CNT_PM_ABORT rose, IRQ_STATUS.PM_ENTRY is clear on both. For the late step: both dies entered
// (IRQ_STATUS.PM_ENTRY), o's CNT_PM_ABORT did not change, the link woke and both return to ACTIVE.
// Throughout: every write arrives once and in order (scoreboard), the PM checker asserts one
// answer per die and handshake and the same outcome on both dies, and the link never goes down.
class dnb_pm_abort_test extends dnb_regs_top_test_base;

  localparam int STEP_DRAIN = 0;
  localparam int STEP_WAIT = 1;
  localparam int STEP_REMOTE = 2;
  localparam int STEP_LATE = 3;
  localparam longint STEP_TIMEOUT = 60_000;
  localparam int BURST = 12;  // writes of the remote step
  localparam int LEAD = 16;  // cycles before the request's arrival at which the burst is queued

  // Trigger: when die trig_die has been in phase trig_phase for trig_delay cycles, queue trig_n
  // writes on die trig_traffic.
  bit trig_armed = 1'b0;
  bit trig_fired = 1'b0;
  int trig_die;
  int trig_phase;
  int trig_traffic;
  int trig_n;
  longint trig_delay;
  longint trig_cycle;
  // Phase of each die in the previous cycle and the cycle it entered its current phase
  int prev_phase[NUM_DIES] = '{default: -1};
  longint phase_since[NUM_DIES];
  // Cycle die d last entered PM_WAIT and PM_REMOTE, and the request transit (r's PM_WAIT to o's
  // PM_REMOTE) last measured with requester r, -1 while not measured
  longint wait_entry[NUM_DIES];
  longint remote_entry[NUM_DIES];
  longint req_transit[NUM_DIES] = '{default: -1};
  // Phases seen since the last clear, per die
  bit saw_enter[NUM_DIES];
  bit saw_idle[NUM_DIES];
  int steps_run = 0;

  virtual function string name();
    return "pm_abort";
  endfunction

  virtual task configure();
    super.configure();
    foreach (die[d]) die[d].afe_tx.latency_cycles = 48;
  endtask

  function int phase_of(int d);
    return dnb_adapter_sva_pkg::lsm_phase_of(d);
  endfunction

  // Every cycle: record PM_ENTER and the idle power states, fire the armed trigger.
  task monitor();
    forever begin
      die[DIE_A].wait_lclk(1);
      foreach (die[d]) begin
        int ph;
        ph = phase_of(d);
        if (ph != prev_phase[d]) begin
          phase_since[d] = die[DIE_A].cycles();
          if (ph == int'(dnb_lsm_pkg::PH_PM_WAIT)) wait_entry[d] = die[DIE_A].cycles();
          if (ph == int'(dnb_lsm_pkg::PH_PM_REMOTE)) remote_entry[d] = die[DIE_A].cycles();
          prev_phase[d] = ph;
        end
        if (ph == int'(dnb_lsm_pkg::PH_PM_ENTER)) saw_enter[d] = 1'b1;
        if (ph == int'(dnb_lsm_pkg::PH_L1_IDLE) || ph == int'(dnb_lsm_pkg::PH_L2_IDLE)) begin
          saw_idle[d] = 1'b1;
        end
      end
      if (trig_armed && phase_of(
              trig_die
          ) == trig_phase && die[DIE_A].cycles() - phase_since[trig_die] >= trig_delay) begin
        writes(trig_traffic, trig_n);
        trig_armed = 1'b0;
        trig_fired = 1'b1;
        trig_cycle = die[DIE_A].cycles();
      end
    end
  endtask

  function void arm(int d, dnb_lsm_pkg::lsm_phase_e ph, int traffic_die, int n, longint delay = 0);
    trig_die = d;
    trig_delay = delay;
    trig_phase = int'(ph);
    trig_traffic = traffic_die;
    trig_n = n;
    trig_fired = 1'b0;
    trig_armed = 1'b1;
    foreach (die[i]) begin
      saw_enter[i] = 1'b0;
      saw_idle[i]  = 1'b0;
    end
  endfunction

  task read_aborts(output longint c[NUM_DIES]);
    foreach (die[d]) read_counter(d, CNT_PM_ABORT, c[d]);
  endtask

  // Wait until the armed trigger has fired, or fail after STEP_TIMEOUT cycles.
  task wait_fired(string what);
    longint deadline;
    deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
    while (!trig_fired) begin
      if (die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail($sformatf(
             "%s: the trigger phase %0d of die %s never came", what, trig_phase, die[trig_die].name
             ));
      end
      die[DIE_A].wait_lclk(1);
    end
  endtask

  // Both dies in ACTIVE.RUN (checker record).
  task wait_both_run(string what);
    longint deadline;
    deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
    while (phase_of(
        DIE_A
    ) != int'(dnb_lsm_pkg::PH_RUN) || phase_of(
        DIE_B
    ) != int'(dnb_lsm_pkg::PH_RUN)) begin
      if (die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail($sformatf(
             "%s: phases %0d and %0d, not both ACTIVE.RUN", what, phase_of(DIE_A), phase_of(DIE_B)
             ));
      end
      die[DIE_A].wait_lclk(1);
    end
  endtask

  // The link quiet: writes done and acks and credit returns sent.
  task settle();
    wait_masters_idle(longint'(BURST + 4) * 400 + 20_000);
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) begin
      die[d].apb.write(REG_IRQ_STATUS, (32'(1'b1) << IRQ_PM_ENTRY) | (32'(1'b1) << IRQ_PM_EXIT));
    end
  endtask

  // One abort step: the entry asked by r; n writes queued on die traffic_die when die t is in
  // phase ph; die d must abort in the phase of checker slot slot (0 PM_DRAIN, 1 PM_WAIT,
  // 2 PM_REMOTE).
  task abort_step(int pm, int r, int step, int t, dnb_lsm_pkg::lsm_phase_e ph, int traffic_die,
                  int n, int d, int slot);
    string what;
    longint c0[NUM_DIES];
    longint c1[NUM_DIES];
    int in0;
    int o;
    longint delay;
    longint deadline;
    o = (r == DIE_A) ? DIE_B : DIE_A;
    what = $sformatf("%s asked by %s, step %0d", (pm == PM_L2) ? "L2" : "L1", die[r].name, step);
    settle();
    read_aborts(c0);
    in0   = dnb_adapter_sva_pkg::pm_aborts_of(d, slot);
    delay = 0;
    if (step == STEP_REMOTE) begin
      if (req_transit[r] < 0) fail({what, ": no request transit measured in the wait step"});
      delay = (req_transit[r] > LEAD) ? req_transit[r] - LEAD : 0;
    end
    wait_entry[r]   = -1;
    remote_entry[o] = -1;
    arm(t, ph, traffic_die, n, delay);
    if (step == STEP_DRAIN) writes(r, 2);  // flits in flight: the drain waits for their acks
    set_pm_req(r, pm);
    wait_fired(what);
    // The abort by die d in that phase, then both dies in ACTIVE.RUN
    deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
    while (dnb_adapter_sva_pkg::pm_aborts_of(
        d, slot
    ) == in0) begin
      if (die[DIE_A].cycles() > deadline || saw_enter[DIE_A] || saw_enter[DIE_B]) begin
        foreach (die[x]) dump_status(die[x]);
        fail($sformatf(
             "%s: die %s did not abort in checker slot %0d (entry seen: %0b %0b)",
             what,
             die[d].name,
             slot,
             saw_enter[DIE_A],
             saw_enter[DIE_B]
             ));
      end
      die[DIE_A].wait_lclk(1);
    end
    wait_both_run(what);
    set_pm_req(r, PM_NONE);
    if (step == STEP_WAIT) begin
      if (wait_entry[r] < 0 || remote_entry[o] < wait_entry[r]) begin
        fail($sformatf("%s: die %s never entered PM_REMOTE after the request", what, die[o].name));
      end
      req_transit[r] = remote_entry[o] - wait_entry[r];
    end
    if (saw_enter[DIE_A] || saw_enter[DIE_B] || saw_idle[DIE_A] || saw_idle[DIE_B]) begin
      fail($sformatf("%s: a die reached PM_ENTER or the power state after the abort", what));
    end
    settle();
    read_aborts(c1);
    if (c1[d] <= c0[d]) begin
      fail($sformatf("%s: die %s CNT_PM_ABORT %0d, was %0d", what, die[d].name, c1[d], c0[d]));
    end
    foreach (die[x]) begin
      int lsm;
      int ltsm;
      bit up;
      read_lsm(x, lsm, ltsm, up);
      if (!up || lsm != LSM_ACTIVE)
        fail($sformatf("%s: die %s not up in ACTIVE", what, die[x].name));
    end
    info($sformatf(
         {
           "%s: die %s aborted (slot %0d, trigger at cycle %0d, %0d cycles into the phase); ",
           "request transit %0d cycles; CNT_PM_ABORT A %0d B %0d"
         },
         what,
         die[d].name,
         slot,
         trig_cycle,
         delay,
         req_transit[r],
         c1[DIE_A],
         c1[DIE_B]
         ), 0);
    steps_run++;
  endtask

  // The late step: o's write after o answered LM_PM_ACK; the entry completes, then the wake.
  task late_step(int pm, int r);
    string what;
    int o;
    longint c0[NUM_DIES];
    longint c1[NUM_DIES];
    longint deadline;
    o = (r == DIE_A) ? DIE_B : DIE_A;
    what = $sformatf("%s asked by %s, late step", (pm == PM_L2) ? "L2" : "L1", die[r].name);
    settle();
    read_aborts(c0);
    arm(o, dnb_lsm_pkg::PH_PM_WAIT, o, 1);
    set_pm_req(r, pm);
    wait_fired(what);
    deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
    while (!(saw_idle[DIE_A] && saw_idle[DIE_B])) begin
      if (die[DIE_A].cycles() > deadline) begin
        foreach (die[x]) dump_status(die[x]);
        fail($sformatf(
             "%s: the entry did not complete (PM_ENTER %0b %0b)",
             what,
             saw_enter[DIE_A],
             saw_enter[DIE_B]
             ));
      end
      die[DIE_A].wait_lclk(1);
    end
    set_pm_req(r, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, STEP_TIMEOUT, {what, ": wake"});
    foreach (die[x]) begin
      expect_irq(x, IRQ_PM_ENTRY, 1'b1, {what, ": PM_ENTRY"});
    end
    settle();
    read_aborts(c1);
    if (c1[o] != c0[o]) begin
      fail($sformatf(
           "%s: die %s counted an abort after its LM_PM_ACK (%0d, was %0d)",
           what,
           die[o].name,
           c1[o],
           c0[o]
           ));
    end
    info($sformatf(
         "%s: entry completed and woke; CNT_PM_ABORT A %0d B %0d", what, c1[DIE_A], c1[DIE_B]), 0);
    steps_run++;
  endtask

  virtual task body();
    int pms[2] = '{PM_L1, PM_L2};
    fork
      monitor();
    join_none
    traffic(20, 20);
    foreach (pms[i]) begin
      for (int r = 0; r < NUM_DIES; r++) begin
        int o;
        o = (r == DIE_A) ? DIE_B : DIE_A;
        abort_step(pms[i], r, STEP_DRAIN, r, dnb_lsm_pkg::PH_PM_DRAIN, r, 1, r, 0);
        abort_step(pms[i], r, STEP_WAIT, r, dnb_lsm_pkg::PH_PM_WAIT, r, 1, r, 1);
        abort_step(pms[i], r, STEP_REMOTE, r, dnb_lsm_pkg::PH_PM_WAIT, o, BURST, o, 2);
        late_step(pms[i], r);
      end
    end
    traffic(20, 20);
    expect_no_link_down("PM entries aborted by traffic");
    info($sformatf(
         "%0d steps, %0d and %0d writes sent", steps_run, writes_sent[DIE_A], writes_sent[DIE_B]),
         0);
  endtask

endclass
