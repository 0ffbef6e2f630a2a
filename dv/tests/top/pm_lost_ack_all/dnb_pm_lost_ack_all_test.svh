// pm_lost_ack_all: every resend of a lost final LM_PM_ACK lost too (chapter "Die-to-die adapter",
// "Lost PM acknowledge", the PM entry rows of the transition table; chapter "Register map",
// CNT_PM_RESEND and the test-length timers: resend 1,000 cycles, limit 4, TMR_LSM_TIMEOUT 5,000),
// RF-control pair. Die A asks for L1 on a quiet link; die B answers LM_PM_ACK and waits in
// PM_WAIT; the sideband channel model drops (bad CRC) die A's LM_PM_ACK and each of its resends.
// Expected: die A's entry completes (PM_ENTER) and it sends LM_PM_ACK again at each resend timeout,
// TMR_RESEND_LIMIT times (CNT_PM_RESEND of die A +4, of die B +0; 5 LM_PM_ACK sent, all dropped at
// die B: CNT_SB_CRC_DROP +5, first error ERR_SB_CRC with the header of LM_PM_ACK); die B never
// completes its entry and leaves PM_WAIT for ACTIVE.RUN on its own handshake timeout; die A's
// entry ends TMR_LSM_TIMEOUT after it completed with ERR_PM_TIMEOUT (its first error) and
// LINKERROR, one LM_LINKERROR from die A (die B may send one too, when die A's TRAINERROR notice
// reaches its PHY first); neither die enters L1 (no PM_ENTRY interrupt); both dies train again and
// writes run both ways after it (scoreboard). Nothing is outstanding when the link goes down.
class dnb_pm_lost_ack_all_test extends dnb_case_test_base;

  localparam int LM_PM_ACK = 'h06;
  localparam logic [11:0] HDR_LM_PM_ACK = 12'h065;  // header bits 11:0 of LM_PM_ACK
  localparam int QUIET_CYCLES = 3000;
  localparam longint STEP_TIMEOUT = 40_000;
  // The timeout is counted in die A's link clock; the phase changes are seen once a cycle.
  localparam int TIMEOUT_SLACK = 4;

  // First cycle of each phase change seen by the monitor, -1 until seen.
  longint enter_cycle[NUM_DIES] = '{default: -1};  // PH_PM_ENTER
  longint linkerror_cycle[NUM_DIES] = '{default: -1};  // PH_LINKERROR
  longint wait_to_run_cycle[NUM_DIES] = '{default: -1};  // PH_PM_WAIT to PH_RUN

  virtual function string name();
    return "pm_lost_ack_all";
  endfunction

  task monitor();
    int prev[NUM_DIES] = '{default: -1};
    forever begin
      die[DIE_A].wait_lclk(1);
      foreach (die[d]) begin
        int ph;
        ph = dnb_adapter_sva_pkg::lsm_phase_of(d);
        if (ph != prev[d]) begin
          if (ph == int'(dnb_lsm_pkg::PH_PM_ENTER) && enter_cycle[d] < 0) begin
            enter_cycle[d] = die[DIE_A].cycles();
          end
          if (ph == int'(dnb_lsm_pkg::PH_LINKERROR) && linkerror_cycle[d] < 0) begin
            linkerror_cycle[d] = die[DIE_A].cycles();
          end
          if (ph == int'(dnb_lsm_pkg::PH_RUN) && prev[d] == int'(dnb_lsm_pkg::PH_PM_WAIT) &&
              wait_to_run_cycle[d] < 0) begin
            wait_to_run_cycle[d] = die[DIE_A].cycles();
          end
          prev[d] = ph;
        end
      end
    end
  endtask

  virtual task body();
    longint resend0[NUM_DIES];
    longint resend1[NUM_DIES];
    longint lmerr0[NUM_DIES];
    longint crc_drop0;
    longint crc_drop1;
    longint acks0;
    longint acks;
    longint next;
    longint t0;
    longint deadline;
    int applied0;
    int applied;
    reg_data_t v;
    reg_data_t ctx;
    traffic(10, 10);
    die[DIE_A].wait_lclk(QUIET_CYCLES);
    foreach (die[d]) begin
      clear_ferr(d);
      die[d].apb.write(REG_IRQ_STATUS, (32'(1'b1) << IRQ_CAUSES) - 1);
      read_counter(d, CNT_PM_RESEND, resend0[d]);
      lmerr0[d] = die[d].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR];
    end
    read_counter(DIE_B, CNT_SB_CRC_DROP, crc_drop0);
    applied0 = die[DIE_A].afe_tx.sb_pkt_errors[die[DIE_A].afe_tx.SB_PKT_CRC];
    acks0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK];
    // Die A's next LINKMGMT packet is its LM_PM_REQ, then its LM_PM_ACK and the resends.
    next = die[DIE_A].afe_tx.sb_class_pkts[0][SB_LINKMGMT];
    for (int k = 0; k <= RESEND_LIMIT_TEST; k++) begin
      if (!die[DIE_A].afe_tx.add_sb_pkt_error(
              0, SB_LINKMGMT, next + 1 + longint'(k), die[DIE_A].afe_tx.SB_PKT_CRC
          )) begin
        fail("sideband error table full");
      end
    end
    fork
      monitor();
    join_none
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    model.link_lost();
    t0 = die[DIE_A].cycles();
    set_pm_req(DIE_A, PM_L1);
    deadline = t0 + STEP_TIMEOUT;
    while (linkerror_cycle[DIE_A] < 0) begin
      if (die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail("die A: no LINKERROR after its LM_PM_ACK and every resend were lost");
      end
      die[DIE_A].wait_lclk(10);
    end
    // The retraining that follows asks for no power state.
    set_pm_req(DIE_A, PM_NONE);
    info($sformatf(
         "die A: PM_ENTER at %0d, LINKERROR at %0d (%0d cycles later); die B back in RUN at %0d",
         enter_cycle[DIE_A],
         linkerror_cycle[DIE_A],
         linkerror_cycle[DIE_A] - enter_cycle[DIE_A],
         wait_to_run_cycle[DIE_B]
         ), 0);
    if (enter_cycle[DIE_A] < 0) fail("die A: its entry never completed (no PM_ENTER)");
    if (enter_cycle[DIE_B] >= 0) fail("die B: PM_ENTER without die A's LM_PM_ACK");
    if (linkerror_cycle[DIE_A] - enter_cycle[DIE_A] < longint'(LSM_TIMEOUT_TEST) - TIMEOUT_SLACK ||
        linkerror_cycle[DIE_A] - enter_cycle[DIE_A] >
        longint'(LSM_TIMEOUT_TEST) + TIMEOUT_SLACK) begin
      fail($sformatf(
           "die A: LINKERROR %0d cycles after its entry completed, expected TMR_LSM_TIMEOUT %0d",
           linkerror_cycle[DIE_A] - enter_cycle[DIE_A],
           LSM_TIMEOUT_TEST
           ));
    end
    if (wait_to_run_cycle[DIE_B] < 0 || wait_to_run_cycle[DIE_B] > linkerror_cycle[DIE_A]) begin
      fail("die B: did not leave PM_WAIT for ACTIVE.RUN on its timeout before die A's LINKERROR");
    end
    // Die A: ERR_PM_TIMEOUT first; four resends, five LM_PM_ACK, all dropped at die B.
    expect_ferr(DIE_A, ERR_PM_TIMEOUT_CODE, "every LM_PM_ACK lost", ctx);
    info($sformatf("die A: ERR_PM_TIMEOUT context LSM state %0d", ctx[2:0]), 0);
    foreach (die[d]) read_counter(d, CNT_PM_RESEND, resend1[d]);
    read_counter(DIE_B, CNT_SB_CRC_DROP, crc_drop1);
    acks = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK] - acks0;
    applied = die[DIE_A].afe_tx.sb_pkt_errors[die[DIE_A].afe_tx.SB_PKT_CRC] - applied0;
    if (resend1[DIE_A] - resend0[DIE_A] != longint'(RESEND_LIMIT_TEST)) begin
      fail($sformatf(
           "die A: CNT_PM_RESEND rose by %0d, expected TMR_RESEND_LIMIT %0d",
           resend1[DIE_A] - resend0[DIE_A],
           RESEND_LIMIT_TEST
           ));
    end
    if (resend1[DIE_B] != resend0[DIE_B]) begin
      fail($sformatf("die B: CNT_PM_RESEND rose by %0d, expected 0", resend1[DIE_B] - resend0[DIE_B]
           ));
    end
    if (acks != longint'(RESEND_LIMIT_TEST + 1)) begin
      fail($sformatf("die A: %0d LM_PM_ACK sent, expected %0d", acks, RESEND_LIMIT_TEST + 1));
    end
    if (applied != RESEND_LIMIT_TEST + 1 || crc_drop1 - crc_drop0 != longint'(applied)) begin
      fail($sformatf(
           "%0d packets corrupted toward die B, %0d dropped (CNT_SB_CRC_DROP), expected %0d",
           applied,
           crc_drop1 - crc_drop0,
           RESEND_LIMIT_TEST + 1
           ));
    end
    expect_ferr(DIE_B, ERR_SB_CRC_CODE, "every LM_PM_ACK lost", ctx);
    if (ctx[11:0] != HDR_LM_PM_ACK) begin
      fail($sformatf(
           "die B: ERR_SB_CRC header 0x%03h, expected LM_PM_ACK 0x%03h", ctx[11:0], HDR_LM_PM_ACK));
    end
    // The link down on both dies, LM_LINKERROR from die A only; no power state entered.
    foreach (die[d]) begin
      deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
      forever begin
        die[d].apb.read(REG_IRQ_STATUS, v);
        if (v[IRQ_LINK_DOWN]) break;
        if (die[DIE_A].cycles() > deadline) fail($sformatf("die %s: no LINK_DOWN", die[d].name));
        die[DIE_A].wait_lclk(50);
      end
      expect_irq(d, IRQ_PM_ENTRY, 1'b0, "PM_ENTRY");
    end
    // Die A sends LM_LINKERROR as it enters LINKERROR. Die B sends one too when its PHY reports
    // LINKERROR (die A's SB_TRAINERROR_NOTIFY, which the sideband sends before a LINKMGMT packet
    // pending at the same time) before die A's LM_LINKERROR reaches its LSM.
    if (die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR] - lmerr0[DIE_A] != 1 ||
        die[DIE_B].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR] - lmerr0[DIE_B] > 1) begin
      fail($sformatf(
           "LM_LINKERROR sent: die A %0d, die B %0d; expected 1 and at most 1",
           die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR] - lmerr0[DIE_A],
           die[DIE_B].afe_tx.sb_lm_code_pkts[0][LM_LINKERROR] - lmerr0[DIE_B]
           ));
    end
    // Both dies train again (LINK_EN stays 1).
    foreach (die[d]) wait_link_status(die[d], 1'b1, cfg.link_up_timeout);
    wait_both_lsm(LSM_ACTIVE, STEP_TIMEOUT, "after the link error");
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    traffic(20, 20);
  endtask

endclass
