// pm_wake_timeout: the wake timeout (chapter "Die-to-die adapter", rows "L1.WAKE, L2.WAKE: resend
// timer expires while this die's LM_WAKE_REQ is unanswered" and "TMR_LSM_TIMEOUT expires while
// this die's LM_WAKE_REQ is unanswered": ERR_PM_TIMEOUT, LINKERROR; chapter "Errors", "PM or wake
// timeout"), RF-control pair. Both dies enter L1 (asked by die A). Then every LINKMGMT packet from
// die A to die B is dropped on the wire for a bad CRC (sideband channel model), the training
// messages still pass, and die A leaves L1 (PM_REQ = 0): its LM_WAKE_REQ is never answered while
// the L1 exit retrains the mainband. Checks: die A sends LM_WAKE_REQ once and again on every
// TMR_RESEND_TIMEOUT (1,000) up to TMR_RESEND_LIMIT (4) resends before TMR_LSM_TIMEOUT (5,000)
// expires, so 1 + 4 requests; die A captures ERR_PM_TIMEOUT (context: LSM state L1) no earlier
// than TMR_LSM_TIMEOUT after PM_REQ = 0; both dies report LINK_DOWN; CNT_SB_CRC_DROP of die B
// counts every packet dropped. The drops stop; the link trains again by itself on both dies
// (LINK_EN kept), and writes in both directions complete (scoreboard; nothing was outstanding).
class dnb_pm_wake_timeout_test extends dnb_case_test_base;

  longint pm_timeout = 60_000;

  virtual function string name();
    return "pm_wake_timeout";
  endfunction

  virtual task body();
    longint t0;
    longint took;
    longint wake0;
    longint wakes;
    longint drop0;
    longint drop1;
    int crc_err0;
    reg_data_t ctx;
    reg_data_t v;
    longint deadline;
    afe_vif_t a_to_b;
    a_to_b = die[DIE_A].afe_tx;
    traffic(20, 20);
    set_pm_req(DIE_A, PM_L1);
    wait_pm_settled(PM_L1, pm_timeout, "L1 asked by A");
    foreach (die[d]) begin
      expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
      die[d].apb.write(REG_IRQ_STATUS, (32'(1'b1) << IRQ_CAUSES) - 1);
      clear_ferr(d);
    end
    read_counter(DIE_B, CNT_SB_CRC_DROP, drop0);
    crc_err0 = a_to_b.sb_pkt_errors[a_to_b.SB_PKT_CRC];
    wake0 = a_to_b.sb_lm_code_pkts[0][LM_WAKE_REQ];
    // The link goes down with nothing outstanding.
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    model.link_lost();
    a_to_b.sb_class_err_kind[SB_LINKMGMT] = a_to_b.SB_PKT_CRC;
    t0 = die[DIE_A].cycles();
    set_pm_req(DIE_A, PM_NONE);
    wait_ferr(DIE_A, t0, 6 * LSM_TIMEOUT_TEST, "wake request never answered", took);
    if (took < LSM_TIMEOUT_TEST) begin
      fail($sformatf("die A: error %0d cycles after PM_REQ = 0, before TMR_LSM_TIMEOUT", took));
    end
    expect_ferr(DIE_A, ERR_PM_TIMEOUT_CODE, "wake timeout", ctx);
    if (int'(ctx[2:0]) != LSM_L1) begin
      fail($sformatf(
           "die A: ERR_PM_TIMEOUT context LSM state %0d, expected L1 (%0d)", ctx[2:0], LSM_L1));
    end
    info($sformatf("die A: ERR_PM_TIMEOUT %0d cycles after PM_REQ = 0", took), 0);
    foreach (die[d]) begin
      deadline = die[DIE_A].cycles() + 40_000;
      forever begin
        die[d].apb.read(REG_IRQ_STATUS, v);
        if (v[IRQ_LINK_DOWN]) break;
        if (die[DIE_A].cycles() > deadline) begin
          dump_status(die[d]);
          fail($sformatf("die %s: no LINK_DOWN after the wake timeout", die[d].name));
        end
        die[DIE_A].wait_lclk(50);
      end
    end
    a_to_b.sb_class_err_kind[SB_LINKMGMT] = a_to_b.SB_PKT_NONE;
    wakes = a_to_b.sb_lm_code_pkts[0][LM_WAKE_REQ] - wake0;
    info($sformatf("die A sent %0d LM_WAKE_REQ, all dropped", wakes), 0);
    if (wakes != 1 + RESEND_LIMIT_TEST) begin
      fail($sformatf(
           "die A sent %0d LM_WAKE_REQ before the wake timeout, expected %0d",
           wakes,
           1 + RESEND_LIMIT_TEST
           ));
    end
    foreach (die[d]) wait_link_status(die[d], 1'b1, cfg.link_up_timeout);
    wait_both_lsm(LSM_ACTIVE, 20_000, "trained again after the wake timeout");
    read_counter(DIE_B, CNT_SB_CRC_DROP, drop1);
    if (drop1 - drop0 != longint'(a_to_b.sb_pkt_errors[a_to_b.SB_PKT_CRC] - crc_err0)) begin
      fail($sformatf(
           "die B: CNT_SB_CRC_DROP rose by %0d, %0d packets were dropped on the wire",
           drop1 - drop0,
           a_to_b.sb_pkt_errors[a_to_b.SB_PKT_CRC] - crc_err0
           ));
    end
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    traffic(20, 20);
  endtask

endclass
