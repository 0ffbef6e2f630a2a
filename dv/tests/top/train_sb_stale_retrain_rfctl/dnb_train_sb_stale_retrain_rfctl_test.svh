// train_sb_stale_retrain_rfctl: stale sideband messages are not a partner reset (chapter "Link
// training state machine", "Partner reset", PR3: messages of an earlier training attempt are
// packets and follow the acceptance rules, and no training message is taken as a reset notice;
// "Message acceptance": an older attempt is popped, discarded and counted in CNT_SB_STALE). The
// scenario of train_sb_stale_rfctl (the sideband toward die A 110 words late, TMR_RESEND_TIMEOUT
// 400, shorter than a round trip, random AXI4 writes, data lane 9 toward die A stuck at 0 in
// ACTIVE: a retrain with a lane repair whose resent copies arrive with an older attempt), then a
// second retrain commanded on die B (LINK_CMD.RETRAIN) across the same late sideband. Checks,
// besides those of train_sb_stale_rfctl: CNT_SB_STALE of die A grows in each retrain;
// CNT_PARTNER_RESET stays 0 on both dies through both retrains; the link never goes down (no
// LINK_DOWN interrupt, the retrain helper polls LINK_STATUS); each die counts the commanded retrain
// in CNT_RETRAIN; back in ACTIVE at 4 GT/s, full width, lane 9 repaired.
class dnb_train_sb_stale_retrain_rfctl_test extends dnb_train_sb_stale_rfctl_test;

  localparam int CNT_PARTNER_RESET = 20;

  virtual function string name();
    return "train_sb_stale_retrain_rfctl";
  endfunction

  task expect_no_partner_reset(string what);
    int n;
    foreach (die[d]) begin
      read_counter(die[d], CNT_PARTNER_RESET, n);
      info($sformatf("die %s: %s: CNT_PARTNER_RESET %0d", die[d].name, what, n), 0);
      if (n != 0) begin
        fail($sformatf("die %s: %s: CNT_PARTNER_RESET = %0d, expected 0", die[d].name, what, n));
      end
    end
  endtask

  virtual task stimulus();
    int stale0;
    int stale1;
    int retr0[NUM_DIES];
    int retr1[NUM_DIES];
    longint deadline;
    reg_data_t status;
    reg_data_t irq;
    expect_no_partner_reset("before the retrains");
    foreach (die[d]) die[d].apb.write(REG_IRQ_STATUS, 32'd1 << IRQ_LINK_DOWN);
    super.stimulus();
    expect_no_partner_reset("after the repair retrain");
    read_counter(die[DIE_A], CNT_SB_STALE, stale0);
    foreach (die[d]) read_counter(die[d], CNT_RETRAIN, retr0[d]);
    retrain(die[DIE_B], 60_000);
    // Die A back in ACTIVE too (the helper waits for die B's adapter only).
    deadline = die[DIE_A].cycles() + 60_000;
    forever begin
      die[DIE_A].apb.read(REG_LINK_STATUS, status);
      if (int'(status[LINK_STATUS_LSM_LSB+:3]) == LSM_ACTIVE) break;
      if (die[DIE_A].cycles() > deadline) fail("die A: not back in ACTIVE after the retrain");
      die[DIE_A].wait_lclk(50);
    end
    foreach (die[d]) begin
      read_counter(die[d], CNT_RETRAIN, retr1[d]);
      if (retr1[d] - retr0[d] != 1) begin
        fail($sformatf(
             "die %s: CNT_RETRAIN rose by %0d for one commanded retrain",
             die[d].name,
             retr1[d] - retr0[d]
             ));
      end
    end
    read_counter(die[DIE_A], CNT_SB_STALE, stale1);
    info($sformatf("die A: CNT_SB_STALE %0d before the commanded retrain, %0d after", stale0, stale1
         ), 0);
    if (stale1 <= stale0) fail("no stale message discarded in the commanded retrain");
    expect_no_partner_reset("after the commanded retrain");
    foreach (die[d]) begin
      die[d].apb.read(REG_IRQ_STATUS, irq);
      if (irq[IRQ_LINK_DOWN]) fail($sformatf("die %s: the link went down", die[d].name));
    end
  endtask

endclass
