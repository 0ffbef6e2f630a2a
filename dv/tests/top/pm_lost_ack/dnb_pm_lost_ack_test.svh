// pm_lost_ack: recovery from a lost final LM_PM_ACK (chapter "Die-to-die adapter", "Lost PM
// acknowledge", the transition rows of the PM entry and the message acceptance table; chapter
// "Register map", CNT_PM_RESEND). Die A asks for L1; die B, the responder, answers LM_PM_ACK and
// waits in PM_WAIT for die A's LM_PM_ACK, which the sideband channel model drops (bad CRC).
//   1. One drop: die A, with its entry complete and its PHY unable to enter L1, sends its
//      LM_PM_ACK again after TMR_RESEND_TIMEOUT; die B completes its entry with it. Both dies
//      reach L1 and stay there, die A's CNT_PM_RESEND rose by 1 and die B's by 0, die A sent
//      LM_PM_ACK twice, die B dropped one packet (CNT_SB_CRC_DROP, first error ERR_SB_CRC with
//      the header of LM_PM_ACK), die A captured no error, no message was counted stale, and the
//      entry took at least one TMR_RESEND_TIMEOUT.
//   2. Two drops in a row (the LM_PM_ACK and its first resend): with the test-length timers
//      (resend 1,000 cycles, limit 4, handshake 5,000 cycles) the second resend completes the
//      entry: the same checks with CNT_PM_RESEND +2, three LM_PM_ACK sent, two packets dropped,
//      at least two TMR_RESEND_TIMEOUT.
// After each entry die A leaves L1 (PM_REQ = 0) and writes run both ways (scoreboard); the link
// never went down. Expected values are those of the specification (test-length timer values of
// chapter "Register map", "Timers"), not read from the design.
class dnb_pm_lost_ack_test extends dnb_case_test_base;

  localparam int LM_PM_ACK = 'h06;
  // Received header bits 11:0 of LM_PM_ACK ({code, has_data, class}, chapter "Sideband
  // controller"), as ERR_SB_CRC records them.
  localparam logic [11:0] HDR_LM_PM_ACK = 12'h065;
  localparam int CNT_SB_STALE_IDX = 9;
  // Writes done, then this long without traffic before the request: the credit returns of the
  // writes are out (TMR_CREDIT_RETURN 32 cycles), so no lp_valid can abort the entry and die A's
  // LINKMGMT packets of the entry are exactly LM_PM_REQ, then LM_PM_ACK and its resends.
  localparam int QUIET_CYCLES = 3000;
  longint pm_timeout = 60_000;

  virtual function string name();
    return "pm_lost_ack";
  endfunction

  // Die B's first error is ERR_SB_CRC of a dropped LM_PM_ACK.
  task expect_ack_dropped(string what);
    reg_data_t ctx;
    expect_ferr(DIE_B, ERR_SB_CRC_CODE, what, ctx);
    if (ctx[11:0] != HDR_LM_PM_ACK) begin
      fail($sformatf(
           "die B: %s: ERR_SB_CRC header 0x%03h, expected LM_PM_ACK 0x%03h",
           what,
           ctx[11:0],
           HDR_LM_PM_ACK
           ));
    end
  endtask

  // One L1 entry asked by die A with die A's next drops LM_PM_ACK packets dropped, then the exit.
  task lost_ack_entry(int drops, string what);
    longint resend0[NUM_DIES];
    longint resend1[NUM_DIES];
    longint stale0[NUM_DIES];
    longint stale1[NUM_DIES];
    longint crc_drop0;
    longint crc_drop1;
    int applied0;
    int applied;
    longint acks0;
    longint acks;
    longint next;
    longint t0;
    longint took;
    traffic(10, 10);
    die[DIE_A].wait_lclk(QUIET_CYCLES);
    foreach (die[d]) begin
      clear_ferr(d);
      read_counter(d, CNT_PM_RESEND, resend0[d]);
      read_counter(d, CNT_SB_STALE_IDX, stale0[d]);
      expect_irq(d, IRQ_PM_ENTRY, 1'b0, "PM_ENTRY before the request");
    end
    read_counter(DIE_B, CNT_SB_CRC_DROP, crc_drop0);
    applied0 = die[DIE_A].afe_tx.sb_pkt_errors[die[DIE_A].afe_tx.SB_PKT_CRC];
    acks0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK];
    // Die A's next LINKMGMT packet is its LM_PM_REQ; the one after it its LM_PM_ACK.
    next = die[DIE_A].afe_tx.sb_class_pkts[0][SB_LINKMGMT];
    for (int k = 0; k < drops; k++) begin
      if (!die[DIE_A].afe_tx.add_sb_pkt_error(
              0, SB_LINKMGMT, next + 1 + longint'(k), die[DIE_A].afe_tx.SB_PKT_CRC
          )) begin
        fail("sideband error table full");
      end
    end
    t0 = die[DIE_A].cycles();
    set_pm_req(DIE_A, PM_L1);
    wait_pm_settled(PM_L1, pm_timeout, what, 1);
    took = die[DIE_A].cycles() - t0;
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    foreach (die[d]) begin
      read_counter(d, CNT_PM_RESEND, resend1[d]);
      read_counter(d, CNT_SB_STALE_IDX, stale1[d]);
    end
    read_counter(DIE_B, CNT_SB_CRC_DROP, crc_drop1);
    acks = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK] - acks0;
    applied = die[DIE_A].afe_tx.sb_pkt_errors[die[DIE_A].afe_tx.SB_PKT_CRC] - applied0;
    if (resend1[DIE_A] - resend0[DIE_A] != longint'(drops)) begin
      fail($sformatf(
           "die A: %s: CNT_PM_RESEND rose by %0d, expected %0d",
           what,
           resend1[DIE_A] - resend0[DIE_A],
           drops
           ));
    end
    if (resend1[DIE_B] != resend0[DIE_B]) begin
      fail($sformatf(
           "die B: %s: CNT_PM_RESEND rose by %0d, expected 0", what, resend1[DIE_B] - resend0[DIE_B]
           ));
    end
    if (acks != longint'(drops + 1)) begin
      fail($sformatf("die A: %s: %0d LM_PM_ACK sent, expected %0d", what, acks, drops + 1));
    end
    if (applied != drops || crc_drop1 - crc_drop0 != longint'(drops)) begin
      fail($sformatf(
           "%s: %0d packets corrupted toward die B, %0d dropped (CNT_SB_CRC_DROP), expected %0d",
           what,
           applied,
           crc_drop1 - crc_drop0,
           drops
           ));
    end
    foreach (die[d]) begin
      if (stale1[d] != stale0[d]) begin
        fail($sformatf(
             "die %s: %s: CNT_SB_STALE rose by %0d, expected 0",
             die[d].name,
             what,
             stale1[d] - stale0[d]
             ));
      end
    end
    if (took < longint'(drops) * RESEND_TIMEOUT_TEST) begin
      fail($sformatf("%s: L1 after %0d cycles, before %0d resend timeouts", what, took, drops));
    end
    expect_ack_dropped(what);
    expect_no_ferr(DIE_A, what);
    info($sformatf(
         "%s: both in L1 %0d cycles after the request; die A CNT_PM_RESEND +%0d, %0d LM_PM_ACK",
         what,
         took,
         resend1[DIE_A] - resend0[DIE_A],
         acks
         ), 0);
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, {what, ": exit asked by A"});
    foreach (die[d]) expect_irq(d, IRQ_PM_EXIT, 1'b1, "PM_EXIT");
    traffic(10, 10);
  endtask

  virtual task body();
    lost_ack_entry(1, "one LM_PM_ACK lost");
    lost_ack_entry(2, "LM_PM_ACK and its first resend lost");
    expect_no_link_down("lost PM acknowledges recovered");
  endtask

endclass
