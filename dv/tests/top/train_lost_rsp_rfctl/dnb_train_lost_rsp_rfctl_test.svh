// train_lost_rsp_rfctl: the final response of the first training is lost (chapter "Link training
// state machine", rules H1 and H2 and LINKINIT; chapter "Sideband controller", "Receive checks,
// queues and acceptance"), RF-control pair, test-length timers. The sideband channel model gives
// a bad CRC to die B's first LINKINIT_RSP, its answer to die A's LINKINIT_REQ. Die B, with its
// own LINKINIT_REQ answered by die A, completes the handshake and enters ACTIVE; die A drops the
// response and resends LINKINIT_REQ after TMR_RESEND_TIMEOUT; die B answers it from ACTIVE with
// LINKINIT_RSP again, and die A enters ACTIVE. Expected: the driver's bring-up succeeds with no
// TRAIN_ERROR interrupt, the checks of dnb_lost_rsp_test_base (die A drops one packet, sends
// LINKINIT_REQ twice, die B sends LINKINIT_RSP twice, die A's first error is ERR_SB_CRC with the
// header of LINKINIT_RSP), both LTSMs in ACTIVE, and writes in both directions complete
// (scoreboard) without the link going down. The stale count is not checked here: die B's adapter
// enters RESET.PARAM about one TMR_RESEND_TIMEOUT before die A's and resends its LM_PARAM_REQ
// after that interval, so both copies may reach die A, which answers both, and die B then
// discards the duplicate LM_PARAM_RSP as stale (chapter "Die-to-die adapter", "Sideband message
// acceptance"); that is also the one error die B may capture (ERR_SB_STALE).
class dnb_train_lost_rsp_rfctl_test extends dnb_lost_rsp_test_base;

  virtual function string name();
    return "train_lost_rsp_rfctl";
  endfunction

  virtual task configure();
    super.configure();
    need_pair();
    arm_lost(DIE_B, SB_LINKINIT_RSP);
  endtask

  virtual task body();
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE,
                   "LINK_STATUS.LTSM_STATE");
    end
    check_lost(DIE_B, "first training", 1'b0, ERR_SB_STALE_CODE);
    traffic(40, 40);
    expect_no_link_down("writes after the first training");
  endtask

endclass
