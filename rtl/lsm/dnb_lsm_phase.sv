// dnb_lsm_phase: phase register and transitions of the adapter link state manager.
// Function: combines the actions the units propose for their phases (one owner per phase, so an
//   OR), applies the LINKERROR row over them (link-down conditions from the link-error unit; a
//   phase code outside the encoding also goes to LINKERROR) and registers the next phase. Holds
//   the handshake, resend and idle timers (dnb_lsm_timers) with their restarts and the resend
//   count of the current phase, and decodes the controls of the retry engine, the gearboxes and
//   the RDI state request from the phase register.
// Latency: a decision in cycle t is the phase register in t+1; the controls decode the register.
// Handshakes: none (the RDI state request is held by the phase until pl_state_sts answers).
module dnb_lsm_phase (
    // Clock and reset
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Shared LSM state (this unit drives the phase, the final actions and the timers)
           dnb_lsm_state_if.phase_unit                            st,
    // Proposals of the parameter-exchange, PM and link-error units
           dnb_lsm_act_if.phase                                   px_act,
           dnb_lsm_act_if.phase                                   pm_act,
           dnb_lsm_act_if.phase                                   err_act,
    // RDI state, FDI transmit activity and the timer values (register block)
    input  dnb_pkg::rdi_sts_e                                     pl_state_sts,
    input  logic                                                  fdi_lp_valid,
    input  logic                       [dnb_reg_pkg::TIMER_W-1:0] lsm_timeout,
    input  logic                       [dnb_reg_pkg::TIMER_W-1:0] resend_timeout,
    input  logic                       [dnb_reg_pkg::LIMIT_W-1:0] resend_limit,
    // Controls decoded from the phase register
    output logic                                                  tx_open,
    output logic                                                  link_active,
    output logic                                                  tx_hold,
    output logic                                                  link_reset,
    output logic                                                  rx_run,
    output dnb_pkg::rdi_req_e                                     lp_state_req
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_lsm_pkg::*;

  lsm_phase_e                  phase_q;
  lsm_phase_e                  phase_d;
  logic       [NUM_PHASES-1:0] ph;
  logic                        phase_legal;
  logic                        enter;
  lsm_act_t                    raw;
  lsm_act_t                    act;
  logic                        le_send;
  logic       [   LIMIT_W-1:0] resend_cnt_q;
  logic       [   LIMIT_W-1:0] resend_cnt_d;

  // One-hot form of the phase for the units: each branch then selects on one bit, not on a
  // compare of the phase code per assigned signal. A phase code outside the encoding (only from
  // a random state before reset) takes the LINKERROR branch, so that exactly one branch matches
  // in every state.
  assign phase_legal = (phase_q <= PH_LE_FLUSH);
  assign ph = NUM_PHASES'(1'b1) << (phase_legal ? phase_q : PH_LINKERROR);

  // -------------------------------------------------------------------------------------------
  // Transitions: the proposals, then the LINKERROR row over them
  // -------------------------------------------------------------------------------------------

  assign raw = px_act.act | pm_act.act | err_act.act;

  // The LINKERROR row comes first. It replaces a phase's own entry into LINKERROR of the same
  // cycle, whose error the link-error unit still reports from the proposals (st.prop).
  always_comb begin
    act     = raw;
    le_send = 1'b1;
    if (st.down) begin
      act.le          = 1'b1;
      act.le_report   = st.down_report;
      act.le_code     = st.down_code;
      act.le_ctx_kind = (st.down_code == ERR_PARTNER_LINKERROR) ? CTX_PARTNER_LE : CTX_STATE_MSG;
      act.le_ctx_msg  = '0;
      act.pop         = st.down_pop;
      act.snd         = 1'b0;
      le_send         = st.down_send;
    end
    if (act.le) begin
      act.pm_exit  = 1'b0;
      act.pm_entry = 1'b0;
    end
  end

  always_comb begin
    phase_d = raw.go ? raw.nxt : phase_q;
    if (!phase_legal || act.le) begin
      phase_d = PH_LINKERROR;
    end
  end

  assign enter = (phase_d != phase_q);

  // -------------------------------------------------------------------------------------------
  // Timers and the resend count
  // -------------------------------------------------------------------------------------------

  logic lsm_restart;
  logic resend_restart;

  assign lsm_restart = enter;
  assign resend_restart = act.resend ||
      (enter && ((phase_d == PH_PARAM) || (phase_d == PH_ACTIVATE) || (phase_d == PH_L2_ACTIVATE) ||
                 (phase_d == PH_L1_WAKE) || (phase_d == PH_L2_WAKE) || (phase_d == PH_PM_ENTER)));

  dnb_lsm_timers u_timers (
      .clk           (clk),
      .rst_n         (rst_n),
      .lsm_restart   (lsm_restart),
      .lsm_timeout   (lsm_timeout),
      .lsm_expired   (st.lsm_expired),
      .lsm_elapsed   (st.lsm_elapsed),
      .resend_restart(resend_restart),
      .resend_timeout(resend_timeout),
      .resend_expired(st.resend_expired),
      .idle_count    ((phase_q == PH_RUN) && !fdi_lp_valid),
      .idle_reached  (st.idle_reached)
  );

  always_comb begin
    resend_cnt_d = resend_cnt_q;
    if (enter) begin
      resend_cnt_d = '0;
    end else if (act.resend && (resend_cnt_q != '1)) begin
      resend_cnt_d = resend_cnt_q + 1'b1;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q      <= PH_IDLE;
      resend_cnt_q <= '0;
    end else begin
      phase_q      <= phase_d;
      resend_cnt_q <= resend_cnt_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Controls decoded from the phase register
  // -------------------------------------------------------------------------------------------

  logic active_phase;

  assign active_phase = (phase_q == PH_RUN) || (phase_q == PH_PM_DRAIN) ||
      (phase_q == PH_PM_WAIT) || (phase_q == PH_PM_REMOTE);
  assign tx_open = active_phase;
  assign link_active = active_phase || (phase_q == PH_RETRAIN_STOP) ||
      ((phase_q == PH_PM_ENTER) && !st.pm_stopped);
  assign tx_hold = (phase_q != PH_RUN);
  assign link_reset = (phase_q == PH_IDLE) || (phase_q == PH_TRAIN) || (phase_q == PH_PARAM) ||
      (phase_q == PH_LINKERROR) || (phase_q == PH_LE_FLUSH);

  // The receive gearbox counts the partner's stream from its first word after the PHY left
  // ACTIVE (retrain, wake), so that words arriving before this die is ACTIVE keep the offsets.
  always_comb begin
    case (phase_q)
      PH_ACTIVATE, PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_PM_ENTER, PH_RETRAIN_STOP,
          PH_L2_ACTIVATE:
      rx_run = 1'b1;
      PH_RETRAIN:
      rx_run = (pl_state_sts == RDI_STS_RETRAIN) ||
          (st.phy_left && (pl_state_sts == RDI_STS_ACTIVE));
      PH_L1_WAKE, PH_L2_WAKE:
      rx_run = (pl_state_sts == RDI_STS_RETRAIN) || (pl_state_sts == RDI_STS_ACTIVE);
      PH_IDLE, PH_TRAIN, PH_PARAM, PH_L1_IDLE, PH_L2_IDLE, PH_LINKERROR, PH_LE_FLUSH: rx_run = 1'b0;
      default: rx_run = 1'b0;
    endcase
  end

  always_comb begin
    case (phase_q)
      PH_TRAIN, PH_PARAM, PH_ACTIVATE, PH_L1_WAKE, PH_L2_WAKE: lp_state_req = RDI_REQ_ACTIVE;
      PH_RETRAIN_STOP, PH_RETRAIN: lp_state_req = st.req_retrain ? RDI_REQ_RETRAIN : RDI_REQ_NOP;
      PH_PM_ENTER: lp_state_req = (st.pm_state == PM_REQ_L2) ? RDI_REQ_L2 : RDI_REQ_L1;
      PH_LINKERROR: lp_state_req = RDI_REQ_LINKERROR;
      PH_IDLE, PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_L1_IDLE, PH_L2_IDLE,
          PH_L2_ACTIVATE, PH_LE_FLUSH:
      lp_state_req = RDI_REQ_NOP;
      default: lp_state_req = RDI_REQ_NOP;
    endcase
  end

  // -------------------------------------------------------------------------------------------
  // Shared state
  // -------------------------------------------------------------------------------------------

  assign st.phase        = phase_q;
  assign st.ph           = ph;
  assign st.phase_d      = phase_d;
  assign st.enter        = enter;
  assign st.act          = act;
  assign st.prop         = raw;
  assign st.le_send      = le_send;
  assign st.active_phase = active_phase;
  assign st.link_reset   = link_reset;
  assign st.resend_left  = resend_cnt_q < ((resend_limit == '0) ? LIMIT_W'(1) : resend_limit);
  assign st.tx_hold      = tx_hold;
  assign st.lp_state_req = lp_state_req;

endmodule
