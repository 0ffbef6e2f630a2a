// sb_corrupt: sideband packets corrupted on the wire (chapter "Sideband controller", "Receive
// checks": a bad CRC is dropped and counted, CNT_SB_CRC_DROP and ERR_SB_CRC with the received
// header bits 15:0; an unknown code is dropped, ERR_SB_UNKNOWN; chapter "Errors": the handshakes'
// resends and timeouts recover), RF-control pair. The sideband channel model corrupts chosen
// packets: a bad CRC (one bit of the CRC flipped) or an unknown code (code 0xEE, good CRC).
//   1. Training: TRAIN packets 1, 4 (bad CRC) and 7 (unknown) from die A, 2 (bad CRC) and 5
//      (unknown) from die B; the link trains (LTSM resends) to the negotiated rate and format;
//      each die's first error is ERR_SB_CRC naming the first corrupted header it received, with
//      further errors counted.
//   2. PM: die A's LM_PM_REQ dropped for a bad CRC: die A's entry times out (ERR_PM_TIMEOUT),
//      die B captures ERR_SB_CRC with LM_PM_REQ's header, and the entry asked again completes;
//      die A's LM_WAKE_REQ with an unknown code: die B captures ERR_SB_UNKNOWN, die A resends it
//      and leaves L1 without an error.
//   3. Mailbox: a REG_RD_REQ dropped for a bad CRC and a REG_RD_CPL with an unknown code: each
//      access ends in a timeout (ERR_CODE timeout, ERR_REMOTE_TIMEOUT with the address), with
//      ERR_SB_CRC or ERR_SB_UNKNOWN at the receiver; then a remote write and read of the
//      partner's SCRATCH complete with the written value.
// Throughout: CNT_SB_CRC_DROP of each die equals the packets the model corrupted toward it with a
// bad CRC (unknown codes are not counted there), every corruption armed was applied, the link
// never went down, and writes in both directions complete (scoreboard).
class dnb_sb_corrupt_test extends dnb_case_test_base;

  // Received header bits 11:0 ({code, has_data and class}) of the packets hit (chapter
  // "Sideband controller", header and message set)
  localparam logic [11:0] HDR_LM_PM_REQ = 12'h055;  // LINKMGMT, data, code 0x05
  localparam logic [11:0] HDR_UNKNOWN_LM = 12'hEE1;  // LINKMGMT, no data, code 0xEE
  localparam logic [11:0] HDR_REG_RD_REQ = 12'h012;  // REGREQ, no data, code 0x01
  localparam logic [11:0] HDR_UNKNOWN_RD_CPL = 12'hEE7;  // REGCPL, data, code 0xEE
  localparam int TRAIN_CRC_A[2] = '{1, 4};
  localparam int TRAIN_UNKNOWN_A = 7;
  localparam int TRAIN_CRC_B = 2;
  localparam int TRAIN_UNKNOWN_B = 5;

  longint pm_timeout = 60_000;
  int armed[NUM_DIES][3] = '{default: '{default: 0}};  // per transmitting die and kind

  function new();
    sw_bring_up = 1'b0;
  endfunction

  virtual function string name();
    return "sb_corrupt";
  endfunction

  // Corrupt the packet of class cls number index (from time zero) sent by die d.
  function void arm(int d, int cls, longint index, int kind);
    if (!die[d].afe_tx.add_sb_pkt_error(0, cls, index, kind)) fail("sideband error table full");
    armed[d][kind]++;
  endfunction

  // Corrupt the next packet of class cls sent by die d.
  function void arm_next(int d, int cls, int kind);
    arm(d, cls, die[d].afe_tx.sb_class_pkts[0][cls], kind);
  endfunction

  virtual task configure();
    super.configure();
    foreach (TRAIN_CRC_A[i])
      arm(DIE_A, SB_TRAIN, longint'(TRAIN_CRC_A[i]), die[DIE_A].afe_tx.SB_PKT_CRC);
    arm(DIE_A, SB_TRAIN, longint'(TRAIN_UNKNOWN_A), die[DIE_A].afe_tx.SB_PKT_UNKNOWN);
    arm(DIE_B, SB_TRAIN, longint'(TRAIN_CRC_B), die[DIE_B].afe_tx.SB_PKT_CRC);
    arm(DIE_B, SB_TRAIN, longint'(TRAIN_UNKNOWN_B), die[DIE_B].afe_tx.SB_PKT_UNKNOWN);
  endtask

  // Every corruption armed was applied, and CNT_SB_CRC_DROP of each die counts the bad-CRC ones
  // sent toward it.
  task check_drops(string what);
    foreach (die[d]) begin
      int o;
      longint drops;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      for (int k = 1; k < 3; k++) begin
        if (die[o].afe_tx.sb_pkt_errors[k] != armed[o][k]) begin
          fail($sformatf(
               "%s: %0d packet errors of kind %0d applied from die %s, %0d armed",
               what,
               die[o].afe_tx.sb_pkt_errors[k],
               k,
               die[o].name,
               armed[o][k]
               ));
        end
      end
      read_counter(d, CNT_SB_CRC_DROP, drops);
      if (drops != longint'(armed[o][die[o].afe_tx.SB_PKT_CRC])) begin
        fail($sformatf(
             "die %s: %s: CNT_SB_CRC_DROP %0d, %0d packets sent to it with a bad CRC",
             die[d].name,
             what,
             drops,
             armed[o][die[o].afe_tx.SB_PKT_CRC]
             ));
      end
      info($sformatf("die %s: %s: CNT_SB_CRC_DROP %0d", die[d].name, what, drops), 0);
    end
  endtask

  // The first error of die d has code exp and received header bits 11:0 hdr in its context.
  task expect_sb_ferr(int d, int exp, logic [11:0] hdr, string what);
    reg_data_t ctx;
    expect_ferr(d, exp, what, ctx);
    if (ctx[11:0] != hdr) begin
      fail($sformatf(
           "die %s: %s: context header bits 11:0 0x%03h, expected 0x%03h",
           die[d].name,
           what,
           ctx[11:0],
           hdr
           ));
    end
  endtask

  task training_phase();
    foreach (die[d]) begin
      reg_data_t more;
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, expect_rate(),
                   "LINK_PARAMS.RATE");
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, expect_format(),
                   "LINK_PARAMS.FORMAT");
      expect_sb_ferr(d, ERR_SB_CRC_CODE,
                     die[o].afe_tx.sb_first_err_hdr[die[o].afe_tx.SB_PKT_CRC][11:0], "training");
      die[d].apb.read(R_FERR_MORE_COUNT, more);
      if (more < reg_data_t'(armed[o][1] + armed[o][2] - 1)) begin
        fail($sformatf(
             "die %s: FERR_MORE_COUNT %0d after %0d corrupted packets",
             die[d].name,
             more,
             armed[o][1] + armed[o][2]
             ));
      end
    end
    check_drops("training");
  endtask

  task pm_phase();
    reg_data_t ctx;
    traffic(10, 10);
    foreach (die[d]) clear_ferr(d);
    arm_next(DIE_A, SB_LINKMGMT, die[DIE_A].afe_tx.SB_PKT_CRC);
    set_pm_req(DIE_A, PM_L1);
    wait_pm_settled(PM_L1, pm_timeout, "L1 entry asked again after a lost LM_PM_REQ");
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    expect_ferr(DIE_A, ERR_PM_TIMEOUT_CODE, "LM_PM_REQ dropped", ctx);
    expect_sb_ferr(DIE_B, ERR_SB_CRC_CODE, HDR_LM_PM_REQ, "LM_PM_REQ dropped");
    foreach (die[d]) clear_ferr(d);
    arm_next(DIE_A, SB_LINKMGMT, die[DIE_A].afe_tx.SB_PKT_UNKNOWN);
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, "L1 left after a lost LM_WAKE_REQ");
    foreach (die[d]) expect_irq(d, IRQ_PM_EXIT, 1'b1, "PM_EXIT");
    expect_no_ferr(DIE_A, "LM_WAKE_REQ resent");
    expect_sb_ferr(DIE_B, ERR_SB_UNKNOWN_CODE, HDR_UNKNOWN_LM, "LM_WAKE_REQ with an unknown code");
    check_drops("PM");
    traffic(10, 10);
  endtask

  // A remote read by die A that must time out; ERR_REMOTE_TIMEOUT is then a further error or the
  // first one.
  task lost_access(reg_addr_t addr, string what);
    longint t0;
    longint took;
    t0 = die[DIE_A].cycles();
    expect_remote(DIE_A, 1'b0, addr, '0, MBOX_TIMEOUT);
    took = die[DIE_A].cycles() - t0;
    if (took < REMOTE_TIMEOUT_TEST) begin
      fail($sformatf("%s: the access ended after %0d cycles, before TMR_REMOTE_TIMEOUT", what, took
           ));
    end
    info($sformatf("%s: timeout after %0d cycles", what, took), 0);
  endtask

  task mailbox_phase();
    reg_data_t ctx;
    reg_data_t value;
    reg_data_t back;
    int err_code;
    foreach (die[d]) clear_ferr(d);
    arm_next(DIE_A, SB_REGREQ, die[DIE_A].afe_tx.SB_PKT_CRC);
    lost_access(REG_SCRATCH, "REG_RD_REQ dropped");
    expect_ferr(DIE_A, ERR_REMOTE_TIMEOUT_CODE, "REG_RD_REQ dropped", ctx);
    if (ctx[15:0] != 16'(REG_SCRATCH)) begin
      fail($sformatf(
           "die A: ERR_REMOTE_TIMEOUT context 0x%04h, expected the address 0x%04h",
           ctx[15:0],
           REG_SCRATCH
           ));
    end
    expect_sb_ferr(DIE_B, ERR_SB_CRC_CODE, HDR_REG_RD_REQ, "REG_RD_REQ dropped");
    foreach (die[d]) clear_ferr(d);
    arm_next(DIE_B, SB_REGCPL, die[DIE_B].afe_tx.SB_PKT_UNKNOWN);
    lost_access(REG_SCRATCH, "REG_RD_CPL with an unknown code");
    expect_sb_ferr(DIE_A, ERR_SB_UNKNOWN_CODE, HDR_UNKNOWN_RD_CPL,
                   "REG_RD_CPL with an unknown code");
    expect_no_ferr(DIE_B, "REG_RD_CPL with an unknown code");
    value = $urandom();
    expect_remote(DIE_A, 1'b1, REG_SCRATCH, value, MBOX_OK);
    expect_remote(DIE_A, 1'b0, REG_SCRATCH, '0, MBOX_OK, value, 1'b1);
    die[DIE_B].apb.read(REG_SCRATCH, back);
    if (back != value) begin
      fail($sformatf("die B: SCRATCH 0x%08h after the remote write of 0x%08h", back, value));
    end
    remote_access(DIE_B, 1'b0, REG_VERSION, '0, err_code, back);
    if (err_code != MBOX_OK || back != VERSION_VALUE) begin
      fail($sformatf("die B: remote read of VERSION: ERR_CODE %0d, 0x%08h", err_code, back));
    end
    check_drops("mailbox");
  endtask

  virtual task body();
    training_phase();
    pm_phase();
    mailbox_phase();
    traffic(20, 20);
    expect_no_link_down("sideband packets corrupted");
  endtask

endclass
