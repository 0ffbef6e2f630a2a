// failover_bbdfe: module failover from ACTIVE and rejoin on a Baseband-DFE pair (chapter "Link
// training state machine", section "Module failover"), under AXI4 writes, reads and stream
// transfers in both directions (as retrain_traffic). In order:
// 1. the forwarded clock of module 1 toward die B stops (its receive clock unlocks, its strobes
//    stop): die B's module 1 FIFOs underflow, the link retrains, RETRAIN ends after its clock
//    wait without module 1, DATATRAIN finds module 1 unaligned (valid_fail) and both dies fail
//    it over: ACTIVE on module 0 alone (mask 0x1), FAILOVER_STATUS failed 0x2, reason of module 1
//    CLOCK on die B and VALID found by the partner (0xA) on die A;
// 2. the clock is repaired in the model and FAILOVER_CMD.REJOIN is written on die A: module 1
//    rejoins (mask 0x3, failed 0);
// 3. five data lanes of module 0 toward die A stick at 0 (more than its 4 spares): the replay
//    escalation retrains the link and module 0 is failed over: ACTIVE on module 1 alone (mask
//    0x2, the striping over a subset that does not start at module 0), reason of module 0 LANES
//    on die A and LANES found by the partner (0x9) on die B;
// 4. the lanes are repaired in the model and LINK_CMD.RETRAIN is written on die B: module 0
//    rejoins at that retrain (mask 0x3).
// After each step both dies must be ACTIVE with the link never down; LINK_PARAMS.MODULE_MASK,
// FAILOVER_STATUS, FAILOVER_REASON, CNT_MODULE_FAILOVER (one per failover) and
// IRQ_STATUS.MODULE_FAILOVER are checked against the values the chapter gives. The scoreboard
// checks every byte: nothing lost, duplicated, reordered or answered with an error.
class dnb_failover_bbdfe_test extends dnb_retrain_traffic_test;

  // Registers of the module failover region and the counter and interrupt (chapter "Register
  // map")
  localparam reg_addr_t REG_FAILOVER_STATUS = 16'h0A00;
  localparam reg_addr_t REG_FAILOVER_REASON = 16'h0A04;
  localparam reg_addr_t REG_FAILOVER_CMD = 16'h0A08;
  localparam int CNT_MODULE_FAILOVER = 24;
  localparam int IRQ_MODULE_FAILOVER = 15;
  localparam int REASON_LANES = 1;
  localparam int REASON_VALID = 2;
  localparam int REASON_CLOCK = 3;
  localparam int REASON_PARTNER = 8;
  localparam int STEP_CYCLES = 60_000;

  int failovers = 0;  // failovers so far (CNT_MODULE_FAILOVER expected on both dies)
  int exp_reason[NUM_DIES][4] = '{default: '{default: 0}};

  virtual function string name();
    return "failover_bbdfe";
  endfunction

  virtual task configure();
    super.configure();
    check_cfg();
  endtask

  virtual function void check_cfg();
    if (die[DIE_A].cfg != dnb_pkg::CFG_BASEBAND_DFE) begin
      fail("this test needs two Baseband-DFE dies (dv/tb/tb_bbdfe.f)");
    end
  endfunction

  // Wait until both dies counted n failovers and are ACTIVE again (adapter and LTSM) with the
  // link never down; then check the failover registers of both dies.
  task wait_failover(int n, int exp_active, int exp_failed, string what);
    reg_data_t cnt;
    reg_data_t v;
    longint deadline;
    longint start;
    bit done;
    start = die[DIE_A].cycles();
    deadline = start + STEP_CYCLES;
    done = 1'b0;
    while (!done) begin
      done = 1'b1;
      foreach (die[d]) begin
        read_counter(die[d], CNT_MODULE_FAILOVER, cnt);
        die[d].apb.read(REG_LINK_STATUS, v);
        if (!v[LINK_STATUS_LINK_UP]) fail($sformatf("die %s: link down (%s)", die[d].name, what));
        if (int'(v[LINK_STATUS_LTSM_LSB+:5]) == LTSM_TRAINERROR) begin
          dump_status(die[d]);
          fail($sformatf("die %s: TRAINERROR (%s)", die[d].name, what));
        end
        if (int'(cnt) < n || int'(v[LINK_STATUS_LSM_LSB+:3]) != LSM_ACTIVE ||
            int'(v[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE) begin
          done = 1'b0;
        end
      end
      if (!done && die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail($sformatf(
             "%s: not back in ACTIVE with %0d failovers within %0d cycles", what, n, STEP_CYCLES));
      end
      if (!done) repeat (cfg.poll_interval) @(posedge die[DIE_A].clk.pclk);
    end
    info($sformatf("%s: ACTIVE again after about %0d cycles", what, die[DIE_A].cycles() - start),
         0);
    failovers = n;
    check_modules(exp_active, exp_failed, 1'b1, what);
  endtask

  // Both dies' module masks, failover status and reasons, counter and interrupt (set when a
  // failover happened since the last check, which clears it).
  task check_modules(int exp_active, int exp_failed, bit exp_irq, string what);
    reg_data_t v;
    int neg;
    neg = (1 << die[DIE_A].cfg.num_modules) - 1;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4, exp_active, {
                   "LINK_PARAMS.MODULE_MASK ", what});
      die[d].apb.read(REG_FAILOVER_STATUS, v);
      if (int'(v[3:0]) != exp_active || int'(v[7:4]) != exp_failed || int'(v[11:8]) != neg) begin
        fail($sformatf(
             "die %s (%s): FAILOVER_STATUS 0x%03h, expected active 0x%0h failed 0x%0h neg 0x%0h",
             die[d].name,
             what,
             v,
             exp_active,
             exp_failed,
             neg
             ));
      end
      die[d].apb.read(REG_FAILOVER_REASON, v);
      for (int m = 0; m < die[d].cfg.num_modules; m++) begin
        if (int'(v[4*m+:4]) != exp_reason[d][m]) begin
          fail($sformatf(
               "die %s (%s): FAILOVER_REASON.M%0d = 0x%0h, expected 0x%0h",
               die[d].name,
               what,
               m,
               v[4*m+:4],
               exp_reason[d][m]
               ));
        end
      end
      read_counter(die[d], CNT_MODULE_FAILOVER, v);
      if (int'(v) != failovers) begin
        fail($sformatf(
             "die %s (%s): CNT_MODULE_FAILOVER %0d, expected %0d", die[d].name, what, v, failovers
             ));
      end
      die[d].apb.read(REG_IRQ_STATUS, v);
      if (v[IRQ_MODULE_FAILOVER] != exp_irq) begin
        fail($sformatf(
             "die %s (%s): IRQ_STATUS.MODULE_FAILOVER %0d, expected %0d",
             die[d].name,
             what,
             v[IRQ_MODULE_FAILOVER],
             exp_irq
             ));
      end
      if (v[IRQ_LINK_DOWN]) fail($sformatf("die %s (%s): IRQ_STATUS.LINK_DOWN", die[d].name, what));
      // Clear the interrupt for the next step.
      die[d].apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_MODULE_FAILOVER);
    end
    info($sformatf(
         "%s: module mask 0x%0h, failed 0x%0h, %0d failovers, as expected",
         what,
         exp_active,
         exp_failed,
         failovers
         ), 0);
  endtask

  // Keep traffic queued, as retrain_traffic does, while the failover steps run.
  virtual task start_traffic();
    foreach (die[d]) begin
      for (int i = 0; i < num_txns; i++) mst[d].put(random_txn(d));
      for (int i = 0; i < num_stream; i++) src[d].put(random_stream(die[d], 20, 20));
    end
    feeding = 1'b1;
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        feed(dd);
      join_none
    end
  endtask

  virtual task finish_traffic();
    feeding = 1'b0;
    wait_masters_idle(longint'(num_txns) * 300 + 40_000);
    wait_streams_idle(longint'(num_stream) * 50 + 40_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

  // Stuck-at-0 data lanes of module m toward die r (on), or repaired (off).
  function void stick_lanes(int r, int m, int lanes[$], bit on);
    foreach (lanes[i]) begin
      die[r].afe_rx.stuck[die[r].afe_rx.data_lane(m, lanes[i])] = on ? die[r].afe_rx.STUCK_LOW :
          die[r].afe_rx.STUCK_NONE;
    end
  endfunction

  virtual task steps();
    int lanes[$] = '{3, 10, 20, 33, 47};
    // 1. Clock of module 1 toward die B.
    check_modules(3, 0, 1'b0, "before the faults");
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 500)));
    die[DIE_B].afe_rx.fwd_lock_drop[1] = 1'b1;
    info($sformatf("forwarded clock of module 1 toward die B lost at cycle %0d", die[DIE_A].cycles()
         ), 0);
    exp_reason[DIE_B][1] = REASON_CLOCK;
    exp_reason[DIE_A][1] = REASON_PARTNER | REASON_VALID;
    wait_failover(1, 'h1, 'h2, "clock of module 1 lost");
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 1000)));
    // 2. Repaired; rejoin by the register command.
    die[DIE_B].afe_rx.fwd_lock_drop[1] = 1'b0;
    info("module 1 clock repaired; FAILOVER_CMD.REJOIN on die A", 0);
    die[DIE_A].apb.write(REG_FAILOVER_CMD, 32'h1);
    wait_rejoin(3, "rejoin by FAILOVER_CMD");
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 1000)));
    // 3. More failed lanes than spares in module 0 toward die A.
    stick_lanes(DIE_A, 0, lanes, 1'b1);
    info($sformatf(
         "five lanes of module 0 toward die A stuck at 0 at cycle %0d", die[DIE_A].cycles()), 0);
    exp_reason[DIE_A][0] = REASON_LANES;
    exp_reason[DIE_B][0] = REASON_PARTNER | REASON_LANES;
    wait_failover(2, 'h2, 'h1, "five lanes of module 0 stuck");
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 1000)));
    // 4. Repaired; rejoin at the next retrain.
    stick_lanes(DIE_A, 0, lanes, 1'b0);
    info("module 0 lanes repaired; LINK_CMD.RETRAIN on die B", 0);
    retrain(die[DIE_B]);
    wait_rejoin(3, "rejoin at a retrain");
  endtask

  // After a rejoin: both dies ACTIVE on exp_active with nothing failed, no new failover.
  task wait_rejoin(int exp_active, string what);
    reg_data_t v;
    longint deadline;
    bit done;
    deadline = die[DIE_A].cycles() + STEP_CYCLES;
    done = 1'b0;
    while (!done) begin
      done = 1'b1;
      foreach (die[d]) begin
        die[d].apb.read(REG_FAILOVER_STATUS, v);
        if (int'(v[3:0]) != exp_active) done = 1'b0;
        die[d].apb.read(REG_LINK_STATUS, v);
        if (!v[LINK_STATUS_LINK_UP]) fail($sformatf("die %s: link down (%s)", die[d].name, what));
        if (int'(v[LINK_STATUS_LSM_LSB+:3]) != LSM_ACTIVE ||
            int'(v[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE) begin
          done = 1'b0;
        end
      end
      if (!done && die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail($sformatf("%s: modules 0x%0h not back within %0d cycles", what, exp_active, STEP_CYCLES
             ));
      end
      if (!done) repeat (cfg.poll_interval) @(posedge die[DIE_A].clk.pclk);
    end
    check_modules(exp_active, 0, 1'b0, what);
  endtask

  virtual task body();
    start_traffic();
    info($sformatf(
         "%0d AXI4 requests and %0d stream transfers queued per direction", num_txns, num_stream),
         0);
    steps();
    if (mst[DIE_A].pending() == 0 && mst[DIE_B].pending() == 0) begin
      fail("traffic ended before the last step: the failovers did not all run under traffic");
    end
    finish_traffic();
  endtask

endclass
