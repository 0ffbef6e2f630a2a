// dnb_lsm_pm: power-management handshake of the adapter link state manager.
// Function: the PM part of ACTIVE.RUN (idle detection, the partner's request), PM_DRAIN (drain,
//   then LM_PM_REQ), PM_WAIT (one answer of each die: LM_PM_ACK or LM_PM_NAK, crossed requests),
//   PM_REMOTE (the responder drains, then LM_PM_ACK), PM_ENTER (the RDI request of L1 or L2;
//   LM_PM_ACK sent again at each resend timeout while the PHY has not entered the state),
//   the aborts on traffic at the FDI, L1 and L2 IDLE and WAKE (LM_WAKE_REQ/RSP with resends).
//   The link-error unit's ACTIVE.any row (retrain) takes precedence in the ACTIVE phases; a PM
//   timeout of its cycle is still reported. Holds the PM flags and registers the PM events.
// Latency: proposals are combinational; flags and events are registered (t+1).
// Handshakes: none of its own (messages through the LINKMGMT unit).
module dnb_lsm_pm (
    // Clock and reset
    input  logic                    clk,
    input  logic                    rst_n,
    // Shared LSM state and this unit's proposal
           dnb_lsm_state_if.pm_unit st,
           dnb_lsm_act_if.unit      pm_act,
    // RDI state, transmitter stop and FDI transmit activity
    input  dnb_pkg::rdi_sts_e       pl_state_sts,
    input  logic                    tx_idle,
    input  logic                    fdi_lp_valid,
    // Retry engine drain status (TR13)
    input  logic                    retry_empty,
    input  logic                    rx_all_acked,
    // LINK_CTRL.PM_REQ (register block)
    input  dnb_reg_pkg::pm_req_e    pm_ctrl,
    // Events, one cycle each
    output logic                    evt_pm_entry,
    output logic                    evt_pm_exit,
    output logic                    evt_pm_abort,
    output logic                    evt_pm_resend
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  pm_req_e pm_own_q;  // state this die asked for
  pm_req_e pm_state_q;  // agreed state
  logic    pm_stopped_q;  // PM_ENTER: transmitter stopped
  logic    pm_asked_q;  // L1/L2.IDLE: this die's PM_REQ asked for a state
  logic    pm_ack_sent_q;  // PM_WAIT: this die has answered LM_PM_ACK
  logic    pm_nak_sent_q;  // PM_WAIT: this die has answered LM_PM_NAK
  logic    wake_sent_q;  // this die sent LM_WAKE_REQ
  logic    wake_rsp_q;  // and received LM_WAKE_RSP
  logic    pm_entry_q;
  logic    pm_exit_q;
  logic    pm_abort_q;
  logic    pm_resend_q;

  logic    drained;
  logic    wake_done;
  logic    run_drain;  // ACTIVE.RUN or PM_DRAIN, no retrain
  logic    drain;

  // TR13: retry buffer empty, receiver NORMAL, no ack pending.
  assign drained   = retry_empty && rx_all_acked;
  assign wake_done = !wake_sent_q || wake_rsp_q;
  assign run_drain = (st.ph[PH_RUN] || st.ph[PH_PM_DRAIN]) && !st.retrain_go;
  assign drain     = st.ph[PH_PM_DRAIN];

  // -------------------------------------------------------------------------------------------
  // ACTIVE.RUN and PM_DRAIN
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_run;
  logic     run_pm_own;
  logic     run_pm_state;
  pm_req_e  run_pm_state_val;

  always_comb begin
    act_run          = '0;
    run_pm_own       = 1'b0;
    run_pm_state     = 1'b0;
    run_pm_state_val = PM_REQ_L1;
    if (run_drain) begin
      if (drain && st.lsm_expired) begin
        act_run.go           = 1'b1;
        act_run.nxt          = PH_RUN;
        act_run.perr         = 1'b1;
        act_run.perr_code    = ERR_PM_TIMEOUT;
        act_run.perr_ctx_msg = lm_idx(LM_PM_REQ);
      end else if (st.h_pm_req) begin
        act_run.pop      = 1'b1;
        act_run.go       = 1'b1;
        act_run.nxt      = PH_PM_REMOTE;
        run_pm_state     = 1'b1;
        run_pm_state_val = drain ? pm_agree(pm_own_q, st.head_pm) : st.head_pm;
      end else if (drain && fdi_lp_valid) begin
        // Traffic before the request left: the entry ends here, nothing was sent.
        act_run.go       = 1'b1;
        act_run.nxt      = PH_RUN;
        act_run.pm_abort = 1'b1;
      end else if (st.h_wake_req) begin
        // Both dies woke at once: the partner's request still gets its answer.
        if (st.can_send) begin
          act_run.pop     = 1'b1;
          act_run.snd     = 1'b1;
          act_run.snd_msg = lm_idx(LM_WAKE_RSP);
        end
      end else if (st.h_active_rsp) begin
        act_run.pop        = 1'b1;
        act_run.late_clear = 1'b1;
      end else if (st.h_pm_nak) begin
        // Both dies refused an entry at once: the partner's answer comes after this die's
        // own, which already ended the entry.
        act_run.pop = 1'b1;
      end else if (!drain) begin
        if (((pm_ctrl == PM_REQ_L1) || (pm_ctrl == PM_REQ_L2)) && st.idle_reached) begin
          act_run.go  = 1'b1;
          act_run.nxt = PH_PM_DRAIN;
          run_pm_own  = 1'b1;
        end
      end else if (drained && st.can_send) begin
        // Power-management entry starts only with the retry buffer empty.
        act_run.snd     = 1'b1;
        act_run.snd_msg = lm_idx(LM_PM_REQ);
        act_run.snd_sel = SD_PM_OWN;
        act_run.go      = 1'b1;
        act_run.nxt     = PH_PM_WAIT;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // ACTIVE.PM_WAIT
  // -------------------------------------------------------------------------------------------

  // This die answers once (LM_PM_ACK or LM_PM_NAK) and waits for the partner's one answer; the
  // entry is complete when both are LM_PM_ACK. Traffic before this die's answer makes it
  // LM_PM_NAK (abort). The initiator answers the responder's LM_PM_ACK; after crossed requests
  // each die answers the other's LM_PM_REQ; a responder arrives here with its LM_PM_ACK sent.
  lsm_act_t act_wait;
  logic     wait_pm_state;
  pm_req_e  wait_pm_state_val;
  logic     wait_ack_sent;
  logic     wait_nak_sent;
  logic     answered;

  assign answered = pm_ack_sent_q || pm_nak_sent_q;

  always_comb begin
    act_wait          = '0;
    wait_pm_state     = 1'b0;
    wait_pm_state_val = PM_REQ_L1;
    wait_ack_sent     = 1'b0;
    wait_nak_sent     = 1'b0;
    if (st.ph[PH_PM_WAIT] && !st.retrain_go) begin
      if (st.lsm_expired) begin
        act_wait.go           = 1'b1;
        act_wait.nxt          = PH_RUN;
        act_wait.perr         = 1'b1;
        act_wait.perr_code    = ERR_PM_TIMEOUT;
        act_wait.perr_ctx_msg = lm_idx(LM_PM_REQ);
      end else if (st.h_pm_nak) begin
        act_wait.pop = 1'b1;
        act_wait.go  = 1'b1;
        act_wait.nxt = PH_RUN;
      end else if (st.h_pm_ack && answered) begin
        act_wait.pop = 1'b1;
        act_wait.go  = 1'b1;
        if (pm_ack_sent_q) begin
          act_wait.nxt      = PH_PM_ENTER;
          wait_pm_state     = 1'b1;
          wait_pm_state_val = st.head_pm;
        end else begin
          act_wait.nxt = PH_RUN;
        end
      end else if (st.h_pm_ack) begin
        // The responder agreed; this die's answer decides.
        if (fdi_lp_valid && st.can_send) begin
          act_wait.pop      = 1'b1;
          act_wait.snd      = 1'b1;
          act_wait.snd_msg  = lm_idx(LM_PM_NAK);
          act_wait.snd_sel  = SD_PM_ABORT;
          act_wait.go       = 1'b1;
          act_wait.nxt      = PH_RUN;
          act_wait.pm_abort = 1'b1;
        end else if (!fdi_lp_valid && drained && st.can_send) begin
          act_wait.pop      = 1'b1;
          act_wait.snd      = 1'b1;
          act_wait.snd_msg  = lm_idx(LM_PM_ACK);
          act_wait.snd_sel  = SD_PM_HEAD;
          act_wait.go       = 1'b1;
          act_wait.nxt      = PH_PM_ENTER;
          wait_pm_state     = 1'b1;
          wait_pm_state_val = st.head_pm;
        end
      end else if (st.h_pm_req && answered) begin
        act_wait.pop = 1'b1;  // already answered by this die's LM_PM_NAK
      end else if (st.h_pm_req) begin
        // Both dies asked at once: answered once drained again; the partner's answer follows.
        if (fdi_lp_valid && st.can_send) begin
          act_wait.pop      = 1'b1;
          act_wait.snd      = 1'b1;
          act_wait.snd_msg  = lm_idx(LM_PM_NAK);
          act_wait.snd_sel  = SD_PM_ABORT;
          wait_nak_sent     = 1'b1;
          act_wait.pm_abort = 1'b1;
        end else if (!fdi_lp_valid && drained && st.can_send) begin
          act_wait.pop      = 1'b1;
          act_wait.snd      = 1'b1;
          act_wait.snd_msg  = lm_idx(LM_PM_ACK);
          act_wait.snd_sel  = SD_PM_AGREE;
          wait_ack_sent     = 1'b1;
          wait_pm_state     = 1'b1;
          wait_pm_state_val = pm_agree(pm_own_q, st.head_pm);
        end
      end else if (fdi_lp_valid && !answered && st.can_send) begin
        // Abort: the partner's answer is still awaited.
        act_wait.snd      = 1'b1;
        act_wait.snd_msg  = lm_idx(LM_PM_NAK);
        act_wait.snd_sel  = SD_PM_ABORT;
        wait_nak_sent     = 1'b1;
        act_wait.pm_abort = 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // ACTIVE.PM_REMOTE
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_remote;
  logic     remote_ack_sent;

  always_comb begin
    act_remote      = '0;
    remote_ack_sent = 1'b0;
    if (st.ph[PH_PM_REMOTE] && !st.retrain_go) begin
      if (st.lsm_expired) begin
        if (st.can_send) begin
          act_remote.snd          = 1'b1;
          act_remote.snd_msg      = lm_idx(LM_PM_NAK);
          act_remote.go           = 1'b1;
          act_remote.nxt          = PH_RUN;
          act_remote.perr         = 1'b1;
          act_remote.perr_code    = ERR_PM_TIMEOUT;
          act_remote.perr_ctx_msg = lm_idx(LM_PM_ACK);
        end
      end else if (st.h_pm_nak) begin
        // The initiator withdrew its request; it still waits for this die's answer.
        if (st.can_send) begin
          act_remote.pop     = 1'b1;
          act_remote.snd     = 1'b1;
          act_remote.snd_msg = lm_idx(LM_PM_NAK);
          act_remote.go      = 1'b1;
          act_remote.nxt     = PH_RUN;
        end
      end else if (fdi_lp_valid) begin
        if (st.can_send) begin
          act_remote.snd      = 1'b1;
          act_remote.snd_msg  = lm_idx(LM_PM_NAK);
          act_remote.snd_sel  = SD_PM_ABORT;
          act_remote.go       = 1'b1;
          act_remote.nxt      = PH_RUN;
          act_remote.pm_abort = 1'b1;
        end
      end else if (drained && st.can_send) begin
        act_remote.snd     = 1'b1;
        act_remote.snd_msg = lm_idx(LM_PM_ACK);
        act_remote.snd_sel = SD_PM_STATE;
        act_remote.go      = 1'b1;
        act_remote.nxt     = PH_PM_WAIT;
        remote_ack_sent    = 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // PM_ENTER: the RDI request of L1 or L2, and the resend of this die's LM_PM_ACK
  // -------------------------------------------------------------------------------------------

  // This die has sent LM_PM_ACK and received the partner's; if its own was lost, the partner
  // still waits in PM_WAIT and the PHY's entry cannot complete. Each resend timeout without the
  // power state sends LM_PM_ACK again (at most TMR_RESEND_LIMIT times): a partner in PM_WAIT
  // completes its entry with it, a partner that already has it pops it. The handshake timer
  // still ends PM_ENTER in LINKERROR.
  lsm_act_t act_enter;
  logic     enter_resend;

  always_comb begin
    act_enter    = '0;
    enter_resend = 1'b0;
    if (st.ph[PH_PM_ENTER]) begin
      if (st.h_pm_ack) begin
        act_enter.pop = 1'b1;  // the partner's LM_PM_ACK again
      end
      if (pl_state_sts == RDI_STS_L1) begin
        act_enter.go       = 1'b1;
        act_enter.nxt      = PH_L1_IDLE;
        act_enter.pm_entry = 1'b1;
      end else if (pl_state_sts == RDI_STS_L2) begin
        act_enter.go       = 1'b1;
        act_enter.nxt      = PH_L2_IDLE;
        act_enter.pm_entry = 1'b1;
      end else if (pl_state_sts == RDI_STS_RETRAIN) begin
        act_enter.go  = 1'b1;
        act_enter.nxt = PH_RETRAIN;
      end else if (st.lsm_expired) begin
        act_enter.le         = 1'b1;
        act_enter.le_report  = 1'b1;
        act_enter.le_code    = ERR_PM_TIMEOUT;
        act_enter.le_ctx_msg = lm_idx(LM_PM_ACK);
      end else if (st.resend_expired && st.resend_left && drained && st.can_send) begin
        act_enter.snd     = 1'b1;
        act_enter.snd_msg = lm_idx(LM_PM_ACK);
        act_enter.snd_sel = SD_PM_STATE;
        act_enter.resend  = 1'b1;
        enter_resend      = 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // L1.IDLE, L2.IDLE, L1.WAKE, L2.WAKE
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_idle;
  logic     idle_wake;
  logic     idle_wake_sent;
  logic     idle_l1;

  assign idle_l1 = st.ph[PH_L1_IDLE];

  always_comb begin
    act_idle       = '0;
    idle_wake      = 1'b0;
    idle_wake_sent = 1'b0;
    if (st.ph[PH_L1_IDLE] || st.ph[PH_L2_IDLE]) begin
      if (st.h_pm_ack) begin
        act_idle.pop = 1'b1;  // the partner's LM_PM_ACK again
      end
      if (st.h_wake_req) begin
        if (st.can_send) begin
          act_idle.pop     = 1'b1;
          act_idle.snd     = 1'b1;
          act_idle.snd_msg = lm_idx(LM_WAKE_RSP);
          idle_wake        = 1'b1;
          act_idle.go      = 1'b1;
          act_idle.nxt     = idle_l1 ? PH_L1_WAKE : PH_L2_WAKE;
        end
      end else if (fdi_lp_valid || (pm_asked_q && (pm_ctrl == PM_REQ_NONE)) || st.sw_retrain) begin
        if (st.can_send) begin
          act_idle.snd             = 1'b1;
          act_idle.snd_msg         = lm_idx(LM_WAKE_REQ);
          idle_wake                = 1'b1;
          idle_wake_sent           = 1'b1;
          act_idle.sw_retrain_done = 1'b1;
          act_idle.go              = 1'b1;
          act_idle.nxt             = idle_l1 ? PH_L1_WAKE : PH_L2_WAKE;
        end
      end
    end
  end

  lsm_act_t act_wake;
  logic     wake_rsp_rx;
  logic     wake_l2;

  assign wake_l2 = st.ph[PH_L2_WAKE];

  always_comb begin
    act_wake    = '0;
    wake_rsp_rx = 1'b0;
    if (st.ph[PH_L1_WAKE] || st.ph[PH_L2_WAKE]) begin
      // The handshake timer bounds the wake handshake only: once this die's LM_WAKE_REQ is
      // answered (or it answered the partner's), the PHY's retrain or full training is bounded
      // by the LTSM's own timers (TRAINERROR reports LINKERROR), and an L2 exit trains longer
      // than TMR_LSM_TIMEOUT.
      if (st.lsm_expired && !wake_done) begin
        act_wake.le         = 1'b1;
        act_wake.le_report  = 1'b1;
        act_wake.le_code    = ERR_PM_TIMEOUT;
        act_wake.le_ctx_msg = lm_idx(LM_WAKE_REQ);
      end else if (wake_l2 && st.h_param_req) begin
        // The partner lost its state: link down, then the exchange anew (the REQ waits).
        act_wake.go  = 1'b1;
        act_wake.nxt = PH_TRAIN;
      end else if ((pl_state_sts == RDI_STS_ACTIVE) && wake_done) begin
        if (!wake_l2) begin
          act_wake.go      = 1'b1;
          act_wake.nxt     = PH_RUN;
          act_wake.pm_exit = 1'b1;
        end else if (st.can_send) begin
          act_wake.snd     = 1'b1;
          act_wake.snd_msg = lm_idx(LM_ACTIVE_REQ);
          act_wake.go      = 1'b1;
          act_wake.nxt     = PH_L2_ACTIVATE;
        end
      end else if (st.h_wake_req) begin
        if (st.can_send) begin
          act_wake.pop     = 1'b1;
          act_wake.snd     = 1'b1;
          act_wake.snd_msg = lm_idx(LM_WAKE_RSP);
        end
      end else if (st.h_wake_rsp) begin
        act_wake.pop = 1'b1;
        wake_rsp_rx  = 1'b1;
      end else if (st.resend_expired && !wake_done && st.resend_left && st.can_send) begin
        act_wake.snd     = 1'b1;
        act_wake.snd_msg = lm_idx(LM_WAKE_REQ);
        act_wake.resend  = 1'b1;
      end
    end
  end

  // A PM handshake timeout in the cycle the ACTIVE.any row abandons the entry: the retrain
  // applies (the proposals above are held off), and the timeout is still reported.
  lsm_act_t act_abandon;

  always_comb begin
    act_abandon = '0;
    if (st.retrain_go && st.lsm_expired &&
        (st.ph[PH_PM_DRAIN] || st.ph[PH_PM_WAIT] || st.ph[PH_PM_REMOTE])) begin
      act_abandon.perr         = 1'b1;
      act_abandon.perr_code    = ERR_PM_TIMEOUT;
      act_abandon.perr_ctx_msg = st.ph[PH_PM_REMOTE] ? lm_idx(LM_PM_ACK) : lm_idx(LM_PM_REQ);
    end
  end

  assign
      pm_act.act = act_run | act_wait | act_remote | act_enter | act_idle | act_wake | act_abandon;

  // -------------------------------------------------------------------------------------------
  // Flags
  // -------------------------------------------------------------------------------------------

  pm_req_e pm_own_d;
  pm_req_e pm_state_d;
  logic    pm_stopped_d;
  logic    pm_asked_d;
  logic    pm_ack_sent_d;
  logic    pm_nak_sent_d;
  logic    wake_sent_d;
  logic    wake_rsp_d;

  always_comb begin
    pm_own_d   = run_pm_own ? ((pm_ctrl == PM_REQ_L2) ? PM_REQ_L2 : PM_REQ_L1) : pm_own_q;
    pm_state_d = pm_state_q;
    if (run_pm_state) begin
      pm_state_d = run_pm_state_val;
    end else if (wait_pm_state) begin
      pm_state_d = wait_pm_state_val;
    end
  end

  always_comb begin
    pm_stopped_d = (pm_stopped_q || tx_idle) && (st.phase == PH_PM_ENTER);
    if (st.enter) begin
      pm_stopped_d = 1'b0;
    end
  end

  // "Setting PM_REQ to 0 starts the exit": only a die whose PM_REQ asked for a power state (at
  // entry or while in it) wakes on PM_REQ = NONE; a responder whose PM_REQ stayed 0 waits for
  // traffic, LINK_CMD.RETRAIN or the partner's LM_WAKE_REQ.
  always_comb begin
    pm_asked_d = 1'b0;
    if ((st.phase_d == PH_L1_IDLE) || (st.phase_d == PH_L2_IDLE)) begin
      pm_asked_d = (pm_asked_q && (st.phase == st.phase_d)) || (pm_ctrl != PM_REQ_NONE);
    end
  end

  // The answers of this die in the PM handshake, kept while it waits in PM_WAIT for the partner's.
  always_comb begin
    pm_ack_sent_d = 1'b0;
    pm_nak_sent_d = 1'b0;
    if (st.phase_d == PH_PM_WAIT) begin
      pm_ack_sent_d = pm_ack_sent_q || wait_ack_sent || remote_ack_sent;
      pm_nak_sent_d = pm_nak_sent_q || wait_nak_sent;
    end
  end

  always_comb begin
    wake_sent_d = idle_wake ? idle_wake_sent : wake_sent_q;
    wake_rsp_d  = idle_wake ? 1'b0 : (wake_rsp_q || wake_rsp_rx);
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pm_own_q      <= PM_REQ_L1;
      pm_state_q    <= PM_REQ_L1;
      pm_stopped_q  <= 1'b0;
      pm_asked_q    <= 1'b0;
      pm_ack_sent_q <= 1'b0;
      pm_nak_sent_q <= 1'b0;
      wake_sent_q   <= 1'b0;
      wake_rsp_q    <= 1'b0;
      pm_entry_q    <= 1'b0;
      pm_exit_q     <= 1'b0;
      pm_abort_q    <= 1'b0;
      pm_resend_q   <= 1'b0;
    end else begin
      pm_own_q      <= pm_own_d;
      pm_state_q    <= pm_state_d;
      pm_stopped_q  <= pm_stopped_d;
      pm_asked_q    <= pm_asked_d;
      pm_ack_sent_q <= pm_ack_sent_d;
      pm_nak_sent_q <= pm_nak_sent_d;
      wake_sent_q   <= wake_sent_d;
      wake_rsp_q    <= wake_rsp_d;
      pm_entry_q    <= st.act.pm_entry;
      pm_exit_q     <= st.act.pm_exit;
      pm_abort_q    <= st.act.pm_abort && !st.act.le;
      pm_resend_q   <= enter_resend && st.act.snd;
    end
  end

  assign st.pm_own     = pm_own_q;
  assign st.pm_state   = pm_state_q;
  assign st.pm_stopped = pm_stopped_q;

  assign evt_pm_entry  = pm_entry_q;
  assign evt_pm_exit   = pm_exit_q;
  assign evt_pm_abort  = pm_abort_q;
  assign evt_pm_resend = pm_resend_q;

endmodule
