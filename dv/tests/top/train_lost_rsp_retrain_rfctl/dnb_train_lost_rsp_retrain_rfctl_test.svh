// train_lost_rsp_retrain_rfctl: the final response of a retrain under traffic is lost (chapter
// "Link training state machine", rules H1 and H2, RETRAIN and LINKINIT; chapter "Sideband
// controller", "Receive checks, queues and acceptance"), RF-control pair, test-length timers.
// After bring-up, with random AXI4 writes queued in both directions, the sideband channel model
// is armed to give a bad CRC to die B's next LINKINIT_RSP and die A gets LINK_CMD.RETRAIN. Both
// dies go RETRAIN, DATATRAIN and LINKINIT; die B enters ACTIVE with its handshake complete, die A
// drops die B's LINKINIT_RSP, resends LINKINIT_REQ after TMR_RESEND_TIMEOUT and is answered again
// from ACTIVE. Expected: one retrain on each die (CNT_RETRAIN + 1), both LTSMs back in ACTIVE,
// the checks of dnb_lost_rsp_test_base (die A drops one packet, sends LINKINIT_REQ twice, die B
// sends LINKINIT_RSP twice, ERR_SB_CRC at die A with the header of LINKINIT_RSP, nothing stale,
// no TRAIN_ERROR or LINK_DOWN interrupt, no SLVERR for link loss), and every write completes as
// the scoreboard expects (nothing lost or duplicated). Die B's adapter resumes at once (chapter
// "Die-to-die adapter", RETRAIN row) and sends flits die A cannot take until its LTSM is answered,
// so die B's replay timer expires (TR7, ERR_REPLAY_TIMEOUT, the one error die B may capture) and
// its replays are held from escalating until a good flit arrives ("Escalation hold"): one retrain.
class dnb_train_lost_rsp_retrain_rfctl_test extends dnb_lost_rsp_test_base;

  localparam int ERR_REPLAY_TIMEOUT_CODE = 'h14;  // chapter "Register map", error codes
  int num_writes = 150;  // per direction, queued before the retrain

  virtual function string name();
    return "train_lost_rsp_retrain_rfctl";
  endfunction

  virtual task configure();
    super.configure();
    need_pair();
  endtask

  virtual task body();
    longint deadline;
    longint n;
    traffic(20, 20);
    foreach (die[d]) clear_ferr(d);
    snapshot(SB_LINKINIT_REQ, SB_LINKINIT_RSP);
    arm_lost(DIE_B, SB_LINKINIT_RSP);
    writes(DIE_A, num_writes);
    writes(DIE_B, num_writes);
    die[DIE_A].wait_lclk(400);
    if (mst[DIE_A].pending() == 0 || mst[DIE_B].pending() == 0) begin
      fail("writes done before the retrain: the retrain would not run under traffic");
    end
    die[DIE_A].apb.write(REG_LINK_CMD, 32'd1 << LINK_CMD_RETRAIN);
    info("LINK_CMD.RETRAIN written on die A", 0);
    deadline = die[DIE_A].cycles() + 40_000;
    foreach (die[d]) begin
      do begin
        die[DIE_A].wait_lclk(50);
        read_counter(d, CNT_RETRAIN_IDX, n);
        if (die[DIE_A].cycles() > deadline) fail($sformatf("die %s: no retrain", die[d].name));
      end while (n == retrain0[d]);
    end
    wait_both_lsm(LSM_ACTIVE, 40_000, "back from the retrain");
    wait_masters_idle(longint'(num_writes) * 800 + 40_000);
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE,
                   "LINK_STATUS.LTSM_STATE");
      read_counter(d, CNT_RETRAIN_IDX, n);
      expect_rise(d, "CNT_RETRAIN", retrain0[d], n, 1, "retrain");
    end
    check_lost(DIE_B, "retrain under traffic", 1'b1, ERR_REPLAY_TIMEOUT_CODE);
    traffic(20, 20);
    expect_no_link_down("writes after the retrain");
  endtask

endclass
