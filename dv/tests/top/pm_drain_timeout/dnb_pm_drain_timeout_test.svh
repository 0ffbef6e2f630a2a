// pm_drain_timeout: the PM drain timeout (chapter "Die-to-die adapter", row "ACTIVE.PM_DRAIN,
// PM_WAIT: TMR_LSM_TIMEOUT expires": ERR_PM_TIMEOUT, pl_trdy released, back to ACTIVE.RUN;
// chapter "Errors", "PM or wake timeout": PM entry abandoned, the link stays up), RF-control
// pair. Both dies run the test-length timers with a replay timer of 12,000 cycles, longer than
// TMR_LSM_TIMEOUT (5,000), so that no replay and no escalation to retrain ends the drain first.
// With the valid lane toward die A held at idle (every flit and ack of die B lost), die A sends
// three writes and asks for L1: its flits are never acknowledged, so PM_DRAIN cannot complete.
// Checks: die A captures ERR_PM_TIMEOUT (context: LSM state ACTIVE) no earlier than
// TMR_LSM_TIMEOUT after the request; die A never sent LM_PM_REQ (sideband model); both dies
// ACTIVE with the link up. Then the valid lane is restored: the replays recover the lost flits and
// every write completes once (scoreboard); PM_REQ is still set, so die A enters L1 with both dies
// and IRQ_STATUS.PM_ENTRY; die A leaves it with PM_REQ = 0 (test-length timers again); writes in
// both directions; the link never went down.
class dnb_pm_drain_timeout_test extends dnb_case_test_base;

  localparam reg_data_t LONG_REPLAY = 12_000;
  longint pm_timeout = 60_000;

  virtual function string name();
    return "pm_drain_timeout";
  endfunction

  virtual task body();
    longint t0;
    longint took;
    longint pm_req0;
    longint replay0;
    longint replay1;
    reg_data_t ctx;
    int lsm;
    int ltsm;
    bit up;
    int valid_a;
    traffic(10, 10);
    foreach (die[d]) own_timers(d, LONG_REPLAY);
    foreach (die[d]) clear_ferr(d);
    read_counter(DIE_B, CNT_REPLAY, replay0);
    pm_req0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ];
    valid_a = die[DIE_A].afe_rx.valid_lane(0);
    die[DIE_A].afe_rx.stuck[valid_a] = die[DIE_A].afe_rx.STUCK_LOW;
    info("valid lane toward die A held at idle", 0);
    writes(DIE_A, 3);
    die[DIE_A].wait_lclk(400);
    if (mst[DIE_A].pending() == 0)
      fail("die A's writes completed with the valid lane toward A idle");
    t0 = die[DIE_A].cycles();
    set_pm_req_own_timers(DIE_A, PM_L1);
    wait_ferr(DIE_A, t0, 4 * LSM_TIMEOUT_TEST, "PM drain with unacknowledged flits", took);
    if (took < LSM_TIMEOUT_TEST) begin
      fail($sformatf("die A: error %0d cycles after the PM request, before TMR_LSM_TIMEOUT", took));
    end
    expect_ferr(DIE_A, ERR_PM_TIMEOUT_CODE, "PM drain timeout", ctx);
    if (int'(ctx[2:0]) != LSM_ACTIVE) begin
      fail(
          $sformatf(
          "die A: ERR_PM_TIMEOUT context LSM state %0d, expected ACTIVE (%0d)", ctx[2:0], LSM_ACTIVE
          ));
    end
    info($sformatf("die A: ERR_PM_TIMEOUT %0d cycles after the PM request", took), 0);
    if (die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ] != pm_req0) begin
      fail("die A sent LM_PM_REQ without having drained");
    end
    foreach (die[d]) begin
      read_lsm(d, lsm, ltsm, up);
      if (!up || lsm != LSM_ACTIVE) begin
        fail($sformatf(
             "die %s: LINK_UP %0b, LSM %0d after the drain timeout, expected up in ACTIVE",
             die[d].name,
             up,
             lsm
             ));
      end
    end
    die[DIE_A].afe_rx.stuck[valid_a] = die[DIE_A].afe_rx.STUCK_NONE;
    info("valid lane toward die A restored", 0);
    wait_masters_idle(4 * LONG_REPLAY + 20_000);
    read_counter(DIE_B, CNT_REPLAY, replay1);
    if (replay1 == replay0) fail("die B: no replay of the flits lost toward die A");
    // PM_REQ is still L1: die A asks again once idle, and the entry completes.
    wait_pm_settled(PM_L1, pm_timeout, "entry asked again after the drain timeout");
    if (die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ] == pm_req0) begin
      fail("die A entered L1 without LM_PM_REQ on the sideband");
    end
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    set_pm_req(DIE_A, PM_NONE);
    die[DIE_B].apb.write(REG_LINK_CTRL, link_ctrl_value(DIE_B));
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "exit asked by A");
    traffic(20, 20);
    expect_no_link_down("PM drain timeout, then entered");
  endtask

endclass
