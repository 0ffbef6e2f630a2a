// train_sb_delay_retrain_rfctl: retrains across a slow sideband. The sideband is delayed by 110
// words (about 550 link-clock cycles) in both directions, with TMR_RESEND_TIMEOUT above the round
// trip (the other timers at their test values), so one die reaches ACTIVE after a retrain while
// its partner is still in LINKINIT. With random AXI4 writes running in both directions:
//   1. die B gets LINK_CMD.RETRAIN: both dies retrain and return to ACTIVE;
//   2. data lane 6 toward die B sticks at 0: the link retrains, repairs the lane onto a spare
//      (MBTRAIN.REPAIR) and returns to ACTIVE at the same rate and full width. From the moment
//      the lane sticks until die B leaves ACTIVE, each die's AXI4 manager is kept at least
//      STEP_PENDING writes busy (topped up as it drains), so that flits meet the stuck lane
//      whatever the configuration's bandwidth (a Baseband-DFE pair finishes the 400 writes of the
//      test before this step); the step fails if no write was pending when die B left ACTIVE.
// Expected (chapter "Die-to-die adapter", TR7 and TR12): the die that is ACTIVE first replays
// into a partner that cannot receive yet, and those replays do not count toward escalation until
// the first good flit from the partner arrives, so neither retrain ends in LINKERROR. The replay
// timer is 128 cycles (plusarg +REPLAY_TIMER), so that the replays of the die that is ACTIVE
// first reach TMR_ESCALATION_LIMIT (4) within the lag of its partner. Checks: the link stays up
// through both retrains (LINK_STATUS polled), both dies back in ACTIVE after each; the commanded
// retrain is one retrain (CNT_RETRAIN rises by 1 on both dies); after each retrain no escalation
// from the first die's return to ACTIVE to the end of a quiet time, and none to LINKERROR at all
// (the retry engine checker's record; die A may escalate once before it leaves ACTIVE, in the
// sideband transit before it learns of die B's retrain, which asks for the same retrain); die B's
// LANE_REPAIR.M0 = 1 with REPAIR_MAP_M0 lane 6; every write arrives once and in order
// (scoreboard). The lag between the two dies' returns to ACTIVE and the replays counted in each
// step are printed.
class dnb_train_sb_delay_retrain_rfctl_test extends dnb_train_test_base;

  localparam int SB_DELAY_WORDS = 110;  // about 550 link-clock cycles at 100 MHz sbclk
  localparam int LANE = 6;
  localparam int RETRAIN_TIMEOUT = 60_000;
  localparam int QUIET_CYCLES = 8000;
  localparam int STEP_PENDING = 16;  // writes per die kept pending through the lane-fault step

  int replay_timer = 128;
  // Cycle of the last rise of each die's retry engine link_active, and the lag printed per return.
  longint rise_cycle[NUM_DIES];
  bit risen[NUM_DIES];
  // Escalations counted when the first retry engine returned to ACTIVE after capture was armed.
  bit capture_armed = 1'b0;
  bit trace_replays = 1'b0;  // print every replay start (the steps of the commanded retrain)
  longint esc_at_return;
  // Traffic kept up through the lane-fault step: on while keep_busy, writes added per die, and the
  // writes pending per die when die B left ACTIVE.
  bit keep_busy = 1'b0;
  int step_added[NUM_DIES] = '{default: 0};
  int pending_at_leave[NUM_DIES] = '{default: 0};

  function new();
    num_writes = 400;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
    void'($value$plusargs("REPLAY_TIMER=%d", replay_timer));
  endfunction

  virtual function string name();
    return "train_sb_delay_retrain_rfctl";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_RF_CONTROL && die[DIE_B].cfg == dnb_pkg::CFG_RF_CONTROL;
  endfunction

  virtual task inject();
    if (!pair_ok()) fail("this test needs its two configurations; build it with that testbench");
    test_timers = 1'b0;
    timer_value[REG_TMR_RESEND_TIMEOUT] = 3000;
    timer_value[16'h0148] = replay_timer;  // TMR_REPLAY
    foreach (die[d]) begin
      for (int m = 0; m < die[d].cfg.num_modules; m++) begin
        die[d].afe_rx.sb_delay_words[m] = SB_DELAY_WORDS;
      end
    end
  endtask

  // Every cycle: the returns of the two retry engines to ACTIVE and their lag.
  task watch_returns();
    bit prev[NUM_DIES] = '{default: 1'b0};
    longint esc_seen = 0;
    string rep_seen = "";
    forever begin
      die[DIE_A].wait_lclk(1);
      if (trace_replays && replays_now() != rep_seen) begin
        rep_seen = replays_now();
        info($sformatf(
             "%s; link_active A %0b B %0b",
             rep_seen,
             dnb_adapter_sva_pkg::link_active[0],
             dnb_adapter_sva_pkg::link_active[1]
             ), 0);
      end
      if (escalations_now() != esc_seen) begin
        esc_seen = escalations_now();
        info($sformatf(
             "escalation: A %0d/%0d B %0d/%0d (retrain/link error), link_active A %0b B %0b; %s",
             dnb_adapter_sva_pkg::escalations[0][0],
             dnb_adapter_sva_pkg::escalations[0][1],
             dnb_adapter_sva_pkg::escalations[1][0],
             dnb_adapter_sva_pkg::escalations[1][1],
             dnb_adapter_sva_pkg::link_active[0],
             dnb_adapter_sva_pkg::link_active[1],
             replays_now()
             ), 0);
      end
      foreach (die[d]) begin
        bit now_active;
        now_active = dnb_adapter_sva_pkg::link_active[d];
        if (now_active && !prev[d]) begin
          rise_cycle[d] = die[DIE_A].cycles();
          risen[d] = 1'b1;
          if (capture_armed) begin
            esc_at_return = escalations_now();
            capture_armed = 1'b0;
          end
          if (risen[1-d]) begin
            info($sformatf(
                 "die %s ACTIVE %0d cycles after die %s",
                 die[d].name,
                 rise_cycle[d] - rise_cycle[1-d],
                 die[1-d].name
                 ), 0);
            risen[0] = 1'b0;
            risen[1] = 1'b0;
          end
        end
        if (!now_active && prev[d] && risen[d] && !risen[1-d]) risen[d] = 1'b0;
        prev[d] = now_active;
      end
    end
  endtask

  // Escalation requests of both dies so far (retrain and link error), and replays counted.
  function longint escalations_now();
    return dnb_adapter_sva_pkg::escalations[0][0] + dnb_adapter_sva_pkg::escalations[0][1] +
        dnb_adapter_sva_pkg::escalations[1][0] + dnb_adapter_sva_pkg::escalations[1][1];
  endfunction

  function string replays_now();
    return $sformatf(
        "replays by nak / timer / return: A %0d %0d %0d, B %0d %0d %0d",
        dnb_adapter_sva_pkg::replays[0][0],
        dnb_adapter_sva_pkg::replays[0][1],
        dnb_adapter_sva_pkg::replays[0][2],
        dnb_adapter_sva_pkg::replays[1][0],
        dnb_adapter_sva_pkg::replays[1][1],
        dnb_adapter_sva_pkg::replays[1][2]
    );
  endfunction

  // Poll die d until its LTSM leaves ACTIVE (leave = 1) or is back in ACTIVE (leave = 0); the link
  // must stay up throughout.
  task wait_ltsm(int d, bit leave, longint deadline, string what);
    reg_data_t status;
    int state;
    forever begin
      die[d].apb.read(REG_LINK_STATUS, status);
      state = int'(status[LINK_STATUS_LTSM_LSB+:5]);
      if (!status[LINK_STATUS_LINK_UP]) begin
        dump_status(die[d]);
        fail($sformatf("die %s: the link went down (%s)", die[d].name, what));
      end
      if (state == LTSM_TRAINERROR) begin
        dump_status(die[d]);
        fail($sformatf("die %s: TRAINERROR (%s)", die[d].name, what));
      end
      if (leave ? (state != LTSM_ACTIVE) : (state == LTSM_ACTIVE)) break;
      if (die[DIE_A].cycles() > deadline) begin
        dump_status(die[d]);
        fail($sformatf("die %s: %s not seen in time", die[d].name, what));
      end
      die[DIE_A].wait_lclk(20);
    end
  endtask

  // Both dies back in ACTIVE with the link up, then a quiet time in which the link must stay up
  // (an escalation of the replays toward the late partner would take it down here).
  task wait_back(string what);
    longint deadline;
    longint t0;
    deadline = die[DIE_A].cycles() + RETRAIN_TIMEOUT;
    t0 = die[DIE_A].cycles();
    foreach (die[d]) wait_ltsm(d, 1'b0, deadline, {what, ": return to ACTIVE"});
    info($sformatf("%s: both dies ACTIVE after %0d cycles", what, die[DIE_A].cycles() - t0), 0);
    deadline = die[DIE_A].cycles() + QUIET_CYCLES;
    while (die[DIE_A].cycles() < deadline) begin
      foreach (die[d]) begin
        reg_data_t status;
        die[d].apb.read(REG_LINK_STATUS, status);
        if (!status[LINK_STATUS_LINK_UP]) begin
          dump_status(die[d]);
          fail($sformatf("die %s: the link went down after the return (%s)", die[d].name, what));
        end
      end
      die[DIE_A].wait_lclk(50);
    end
  endtask

  // While keep_busy: every 8 cycles, each die's manager with fewer than STEP_PENDING transactions
  // pending gets random writes (as queue_writes draws them) up to STEP_PENDING.
  task keep_traffic();
    forever begin
      die[DIE_A].wait_lclk(8);
      if (!keep_busy) continue;
      foreach (die[d]) begin
        for (int i = mst[d].pending(); i < STEP_PENDING; i++) begin
          dnb_axi_txn t;
          t = new();
          t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * 64'(unsigned'(d + 1)), 64'h4_0000,
                            16, dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30,
                            ($urandom_range(1, 0) == 0) ? 7 : -1, 25);
          mst[d].put(t);
          step_added[d]++;
        end
      end
    end
  endtask

  // Both retry engines stopped (die B has left ACTIVE and the adapters have followed).
  task wait_stopped(longint deadline, string what);
    while (dnb_adapter_sva_pkg::link_active[0] || dnb_adapter_sva_pkg::link_active[1]) begin
      if (die[DIE_A].cycles() > deadline) fail({what, ": the retry engines did not stop"});
      die[DIE_A].wait_lclk(1);
    end
  endtask

  // No escalation from the first return of a retry engine to ACTIVE until now.
  function void check_no_escalation(string what);
    if (capture_armed) fail({what, ": no return to ACTIVE seen"});
    if (escalations_now() != esc_at_return) begin
      fail($sformatf(
           "%s: %0d escalations after the first die returned to ACTIVE",
           what,
           escalations_now() - esc_at_return
           ));
    end
  endfunction

  virtual task stimulus();
    longint deadline;
    longint esc0;
    int r0[NUM_DIES];
    int r1[NUM_DIES];
    fork
      watch_returns();
      keep_traffic();
    join_none
    die[DIE_A].wait_lclk(600);
    // 1. commanded retrain: one retrain, no escalation once a die is back in ACTIVE. Die A learns
    // of die B's retrain a sideband transit late and may escalate once before it leaves ACTIVE:
    // that only asks for the retrain already under way (printed, not an error).
    foreach (die[d]) read_counter(die[d], CNT_RETRAIN, r0[d]);
    esc0 = escalations_now();
    info({"before the commanded retrain: ", replays_now()}, 0);
    trace_replays = 1'b1;
    die[DIE_B].apb.write(REG_LINK_CMD, 32'd1 << LINK_CMD_RETRAIN);
    info("LINK_CMD.RETRAIN written on die B", 0);
    deadline = die[DIE_A].cycles() + RETRAIN_TIMEOUT;
    wait_ltsm(DIE_B, 1'b1, deadline, "commanded retrain: leave ACTIVE");
    wait_stopped(deadline, "commanded retrain");
    info($sformatf(
         "commanded retrain: %0d escalations before the retry engines stopped",
         escalations_now() - esc0
         ), 0);
    capture_armed = 1'b1;
    wait_back("commanded retrain");
    trace_replays = 1'b0;
    info({"after the commanded retrain: ", replays_now()}, 0);
    check_no_escalation("commanded retrain");
    foreach (die[d]) begin
      read_counter(die[d], CNT_RETRAIN, r1[d]);
      if (r1[d] - r0[d] != 1) begin
        fail($sformatf("die %s: %0d retrains for one LINK_CMD.RETRAIN", die[d].name, r1[d] - r0[d]
             ));
      end
    end
    // 2. retrain with a lane repair: the fault may escalate, the link after the repair must not
    keep_busy = 1'b1;
    die[DIE_A].wait_lclk(16);
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, LANE)] = die[DIE_B].afe_rx.STUCK_LOW;
    info($sformatf(
         "lane %0d toward die B stuck at 0 at cycle %0d; %0d and %0d transactions pending",
         LANE,
         die[DIE_A].cycles(),
         mst[DIE_A].pending(),
         mst[DIE_B].pending()
         ), 0);
    deadline = die[DIE_A].cycles() + RETRAIN_TIMEOUT;
    wait_ltsm(DIE_B, 1'b1, deadline, "lane fault: leave ACTIVE");
    keep_busy = 1'b0;
    foreach (die[d]) pending_at_leave[d] = mst[d].pending();
    info($sformatf(
         "lane fault: die B left ACTIVE; pending %0d and %0d, writes added %0d and %0d",
         pending_at_leave[DIE_A],
         pending_at_leave[DIE_B],
         step_added[DIE_A],
         step_added[DIE_B]
         ), 0);
    if (pending_at_leave[DIE_A] == 0) begin
      fail("lane fault: no write of die A pending when die B left ACTIVE");
    end
    wait_stopped(deadline, "lane fault");
    capture_armed = 1'b1;
    wait_back("retrain with a lane repair");
    info({"after the repair retrain: ", replays_now()}, 0);
    check_no_escalation("retrain with a lane repair");
    expect_repair(DIE_B, 0, LANE);
  endtask

  virtual task check_after();
    int n;
    foreach (die[i]) check_link(die[i]);
    foreach (die[i]) begin
      read_counter(die[i], CNT_RETRAIN, n);
      if (n < 2) fail($sformatf("die %s: CNT_RETRAIN = %0d after two retrains", die[i].name, n));
      if (dnb_adapter_sva_pkg::escalations[i][1] != 0) begin
        fail($sformatf("die %s: the retry engine asked for LINKERROR", die[i].name));
      end
      info($sformatf(
           "die %s: %0d retrains, %0d retrain escalations",
           die[i].name,
           n,
           dnb_adapter_sva_pkg::escalations[i][0]
           ), 0);
    end
  endtask

endclass
