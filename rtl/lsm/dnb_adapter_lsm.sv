// dnb_adapter_lsm: adapter link state manager (chapter "Die-to-die adapter", LSM transition table,
//   sideband message acceptance, parameter exchange, PM entry ordering, link status bundle).
// Function: phases RESET.IDLE/TRAIN/PARAM/ACTIVATE, ACTIVE.RUN/PM_DRAIN/PM_WAIT/PM_REMOTE and
//   PM_ENTER, RETRAIN (with RETRAIN_STOP while the transmitter stops), L1 and L2 IDLE/WAKE (and
//   L2's ACTIVE handshake), LINKERROR (with the receive-queue flush). Drives the RDI state request
//   and the stall acknowledge, the LINKMGMT client (one message held for the sideband at a time;
//   the head of the receive queue is acted on, left waiting or discarded as stale by the phase),
//   the retry engine's link_active, tx_hold and link_reset, the gearboxes' open and run, and the
//   link status bundle (link_up, credits_load, format, epoch). PM requests and acks leave only
//   with the retry buffer empty and every received flit acknowledged; a PM entry is complete once
//   this die has sent and received LM_PM_ACK, and traffic at the FDI before that aborts it (the
//   die answers LM_PM_NAK instead, or leaves PM_DRAIN before asking).
// Latency: a decision in cycle t is the phase register in t+1; controls decode the phase register.
// Handshakes: sideband valid/ready both ways (a message waits in its register for tx_ready); RDI
//   lp_state_req held until pl_state_sts answers; lp_stall_ack registered, only while
//   pl_stall_req is high and the transmitter is stopped at a flit boundary.
module dnb_adapter_lsm #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    // RDI state handshake, and receive activity for the implied LM_ACTIVE_RSP
    output dnb_pkg::rdi_req_e                                                lp_state_req,
    input  dnb_pkg::rdi_sts_e                                                pl_state_sts,
    input  logic                                                             pl_stall_req,
    output logic                                                             lp_stall_ack,
    input  logic                                                             mb_rx_valid,
    input  logic                                                             mb_rx_frame_err,
    // LINKMGMT sideband class
           dnb_sb_msg_if.client                                              sb,
    // Link status bundle toward the protocol layer
           dnb_link_if.lsm                                                   link,
    // Retry engine control and status
    output dnb_pkg::flit_fmt_e                                               flit_fmt,
    output logic                                                             link_active,
    output logic                                                             tx_hold,
    output logic                                                             link_reset,
    input  logic                                                             retry_empty,
    input  logic                                                             rx_all_acked,
    input  logic                                                             escalate_retrain,
    input  logic                                                             escalate_linkerror,
    // Gearbox control and status
    output logic                                                             tx_open,
    input  logic                                                             tx_idle,
    output logic                                                             rx_run,
    output logic                          [     dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    // FDI transmit activity (PM idle detection, wake on pending traffic)
    input  logic                                                             fdi_lp_valid,
    // Control (register block); the loopback and training limits of ctrl_link_t are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  dnb_reg_pkg::ctrl_link_t                                          link_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          [        dnb_reg_pkg::TIMER_W-1:0] lsm_timeout,
    input  logic                          [        dnb_reg_pkg::TIMER_W-1:0] resend_timeout,
    input  logic                          [        dnb_reg_pkg::LIMIT_W-1:0] resend_limit,
    // PHY status: the partner's capabilities (protocol data width) and the training attempt
    /* verilator lint_off UNUSEDSIGNAL */
    input  dnb_reg_pkg::partner_phy_cap_t                                    phy_partner,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          [dnb_reg_pkg::ATTEMPT_FIELD_W-1:0] phy_attempt,
    // Status, events (one cycle each) and error report
    output dnb_reg_pkg::status_adapter_t                                     status,
    output logic                                                             evt_pm_entry,
    output logic                                                             evt_pm_exit,
    output logic                                                             evt_stale_msg,
    output logic                                                             evt_pm_abort,
    output dnb_reg_pkg::err_report_t                                         err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  localparam logic [AXI_DATA_W_FIELD_W-1:0] LOCAL_AXI_W = AXI_DATA_W_FIELD_W'(CFG.axi_data_w);
  localparam logic LOCAL_FDI_256 = (CFG.fdi_bytes == F256_BYTES);

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_adapter_lsm: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (!LM_CODES_FIT) begin : g_bad_lm_code
    $error("dnb_adapter_lsm: a LINKMGMT code does not fit in LM_IDX_W bits");
  end

  // -------------------------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------------------------

  lsm_phase_e                      phase_q;
  lsm_phase_e                      phase_d;
  logic                            enter;

  // Handshake flags of the phases
  logic                            peer_act_q;  // partner's LM_ACTIVE_REQ answered
  logic                            own_act_q;  // own LM_ACTIVE_REQ answered (or implied)
  logic                            late_rsp_q;  // the real LM_ACTIVE_RSP is still to come
  logic        [      LIMIT_W-1:0] resend_cnt_q;
  pm_req_e                         pm_own_q;  // state this die asked for
  pm_req_e                         pm_state_q;  // agreed state
  logic                            req_retrain_q;  // this die asks the PHY for RETRAIN
  logic                            phy_left_q;  // the PHY has left ACTIVE since the retrain began
  logic                            pm_stopped_q;  // PM_ENTER: transmitter stopped
  logic                            pm_asked_q;  // L1/L2.IDLE: this die's PM_REQ asked for a state
  logic                            pm_ack_sent_q;  // PM_WAIT: this die has answered LM_PM_ACK
  logic                            pm_nak_sent_q;  // PM_WAIT: this die has answered LM_PM_NAK
  logic                            wake_sent_q;  // this die sent LM_WAKE_REQ
  logic                            wake_rsp_q;  // and received LM_WAKE_RSP
  logic                            le_send_q;  // LM_LINKERROR still to send
  logic        [   ERR_CODE_W-1:0] le_reason_q;
  // Requests that arrive as pulses and wait for a phase that acts on them
  logic                            sw_retrain_q;
  logic                            sw_linkerror_q;
  logic                            esc_retrain_q;
  logic                            esc_linkerror_q;
  // Values fixed for the time the link is up
  flit_fmt_e                       sel_fmt_q;
  logic        [   RDI_CODE_W-1:0] gran_code_q;
  logic                            width_mismatch_q;
  logic        [NARROW_LOG2_W-1:0] narrow_log2_q;
  logic        [      EPOCH_W-1:0] epoch_q;
  logic                            credits_load_q;
  logic                            stall_ack_q;
  // Registered events and error report
  logic                            pm_entry_q;
  logic                            pm_exit_q;
  logic                            stale_q;
  logic                            pm_abort_q;
  err_report_t                     err_q;

  // -------------------------------------------------------------------------------------------
  // LINKMGMT client: head of the receive queue, transmit register
  // -------------------------------------------------------------------------------------------

  logic                            head_act;
  logic                            head_valid;
  logic        [              7:0] head_code;
  logic        [              7:0] head_attempt;
  lm_param_t                       head_param;
  logic                            act_pop;
  logic                            stale_pop;
  logic                            snd;
  logic        [              7:0] snd_code;
  logic        [     LM_IDX_W-1:0] snd_msg;  // the LM_* code to send, low bits
  logic        [             63:0] snd_data;
  logic                            can_send;
  logic        [   FMT_MASK_W-1:0] local_mask;
  pm_req_e                         head_pm;
  logic                            h_param_req;
  logic                            h_param_rsp;
  logic                            h_active_req;
  logic                            h_active_rsp;
  logic                            h_pm_req;
  logic                            h_pm_ack;
  logic                            h_pm_nak;
  logic                            h_wake_req;
  logic                            h_wake_rsp;
  logic                            h_retrain_req;
  logic                            h_linkerror;
  logic                            w_active_req;
  logic        [   FMT_MASK_W-1:0] head_sel;

  dnb_lsm_sb u_sb (
      .clk         (clk),
      .rst_n       (rst_n),
      .sb          (sb),
      .phase       (phase_q),
      .late_rsp    (late_rsp_q),
      .head_act    (head_act),
      .head_valid  (head_valid),
      .head_code   (head_code),
      .head_attempt(head_attempt),
      .head_data   (head_param),
      .act_pop     (act_pop),
      .stale_pop   (stale_pop),
      .snd         (snd),
      .snd_code    (snd_code),
      .snd_data    (snd_data),
      .attempt     (phy_attempt),
      .flush       (phase_q == PH_LE_FLUSH),
      .can_send    (can_send)
  );

  assign local_mask = link_ctrl.format_mask & CFG.formats;
  assign head_pm = (head_param[LM_PM_STATE_W-1:0] == PM_REQ_L2) ? PM_REQ_L2 : PM_REQ_L1;
  assign h_param_req = head_act && (head_code == LM_PARAM_REQ);
  assign h_param_rsp = head_act && (head_code == LM_PARAM_RSP);
  assign h_active_req = head_act && (head_code == LM_ACTIVE_REQ);
  assign h_active_rsp = head_act && (head_code == LM_ACTIVE_RSP);
  assign h_pm_req = head_act && (head_code == LM_PM_REQ);
  assign h_pm_ack = head_act && (head_code == LM_PM_ACK);
  assign h_pm_nak = head_act && (head_code == LM_PM_NAK);
  assign h_wake_req = head_act && (head_code == LM_WAKE_REQ);
  assign h_wake_rsp = head_act && (head_code == LM_WAKE_RSP);
  assign h_retrain_req = head_act && (head_code == LM_RETRAIN_REQ);
  assign h_linkerror = head_act && (head_code == LM_LINKERROR);
  // An LM_ACTIVE_REQ waiting at the head in RESET.PARAM.
  assign w_active_req = head_valid && (head_code == LM_ACTIVE_REQ);
  // Selection for the answer to the partner's LM_PARAM_REQ at the head.
  assign head_sel = fmt_select(local_mask, head_param.formats, head_param.fdi_256 == LOCAL_FDI_256);

  // -------------------------------------------------------------------------------------------
  // Parameter exchange record and timers
  // -------------------------------------------------------------------------------------------

  logic                       param_clear;
  logic                       record_req;
  logic                       record_rsp;
  logic      [FMT_MASK_W-1:0] record_rsp_fmt;
  logic                       partner_valid;
  logic      [FMT_MASK_W-1:0] partner_formats;
  logic                       partner_stack_id;
  credits_t                   partner_pools;
  logic      [RDI_CODE_W-1:0] param_gran_code;
  logic                       own_rsp;
  logic      [FMT_MASK_W-1:0] sel_mask;
  logic                       rsp_mismatch;
  lm_param_t                  offer_data;

  logic                       lsm_restart;
  logic                       lsm_expired;
  logic                       lsm_elapsed;
  logic                       resend_restart;
  logic                       resend_expired;
  logic                       idle_reached;

  dnb_lsm_param #(
      .CFG(CFG)
  ) u_param (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (param_clear),
      .record_req      (record_req),
      .req_data        (head_param),
      .record_rsp      (record_rsp),
      .rsp_formats     (record_rsp_fmt),
      .local_mask      (local_mask),
      .local_stack_id  (link_ctrl.local_stack_id),
      .partner_valid   (partner_valid),
      .partner_formats (partner_formats),
      .partner_stack_id(partner_stack_id),
      .partner_pools   (partner_pools),
      .gran_code       (param_gran_code),
      .rsp_valid       (own_rsp),
      .sel_mask        (sel_mask),
      .rsp_mismatch    (rsp_mismatch),
      .own_data        (offer_data)
  );

  dnb_lsm_timers u_timers (
      .clk           (clk),
      .rst_n         (rst_n),
      .lsm_restart   (lsm_restart),
      .lsm_timeout   (lsm_timeout),
      .lsm_expired   (lsm_expired),
      .lsm_elapsed   (lsm_elapsed),
      .resend_restart(resend_restart),
      .resend_timeout(resend_timeout),
      .resend_expired(resend_expired),
      .idle_count    ((phase_q == PH_RUN) && !fdi_lp_valid),
      .idle_reached  (idle_reached)
  );

  // -------------------------------------------------------------------------------------------
  // Conditions shared by the phases
  // -------------------------------------------------------------------------------------------

  logic    paused;
  logic    drained;
  logic    mb_seen;
  logic    resend_left;
  logic    wake_done;
  pm_req_e pm_ctrl;

  // RESET.PARAM and RESET.ACTIVATE pause while the PHY retrains: no message is sent.
  assign paused      = (pl_state_sts == RDI_STS_RETRAIN);
  // TR13: retry buffer empty, receiver NORMAL, no ack pending.
  assign drained     = retry_empty && rx_all_acked;
  // A good mainband word: the partner is ACTIVE, so it has received this die's LM_ACTIVE_RSP.
  assign mb_seen     = mb_rx_valid && !mb_rx_frame_err;
  assign resend_left = resend_cnt_q < ((resend_limit == '0) ? LIMIT_W'(1) : resend_limit);
  assign wake_done   = !wake_sent_q || wake_rsp_q;
  assign pm_ctrl     = link_ctrl.pm_req;

  function automatic pm_req_e pm_agree(pm_req_e a, pm_req_e b);
    return ((a == PM_REQ_L1) || (b == PM_REQ_L1)) ? PM_REQ_L1 : PM_REQ_L2;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Link-down conditions of the LINKERROR row (every phase but RESET.IDLE and LINKERROR)
  // -------------------------------------------------------------------------------------------

  logic      down;
  logic      down_send;
  logic      down_report;
  err_code_e down_code;
  logic      down_pop;

  always_comb begin
    down        = 1'b0;
    down_send   = 1'b1;
    down_report = 1'b0;
    down_code   = ERR_NONE;
    down_pop    = 1'b0;
    if (pl_state_sts == RDI_STS_LINKERROR) begin
      down = 1'b1;
    end else if ((pl_state_sts == RDI_STS_RESET) && (phase_q != PH_TRAIN) &&
                 (phase_q != PH_L2_WAKE)) begin
      down = 1'b1;
    end else if (sw_linkerror_q) begin
      down        = 1'b1;
      down_report = 1'b1;
      down_code   = ERR_SW_LINKERROR;
    end else if (h_linkerror && (phase_q != PH_TRAIN)) begin
      down        = 1'b1;
      down_send   = 1'b0;
      down_report = 1'b1;
      down_code   = ERR_PARTNER_LINKERROR;
      down_pop    = 1'b1;
    end else if (esc_linkerror_q) begin
      down      = 1'b1;
      down_code = ERR_ESCALATION;
    end else if (link.proto_down_req || !link_ctrl.link_en) begin
      down = 1'b1;
    end
    if ((phase_q == PH_IDLE) || (phase_q == PH_LINKERROR) || (phase_q == PH_LE_FLUSH)) begin
      down = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Phase transitions and their actions
  // -------------------------------------------------------------------------------------------

  // The transition block selects the code of a message it sends (snd_msg, the low bits of the
  // LM_* code), its data (snd_sel) and the context of an error it reports (kind and message code)
  // with small codes; the wide values are formed once from them below, so that the many branches
  // steer a few bits instead of 8, 64 and 32.
  typedef enum logic [3:0] {
    SD_NONE,
    SD_OFFER,
    SD_OFFER_SEL,
    SD_OFFER_FMT,
    SD_PM_OWN,
    SD_PM_AGREE,
    SD_PM_STATE,
    SD_PM_HEAD,
    SD_PM_ABORT,
    SD_RETRAIN,
    SD_LE_REASON
  } snd_data_e;

  typedef enum logic [2:0] {
    CTX_STATE_MSG,    // state | message code in [15:8]
    CTX_FMT_PARTNER,  // the recorded partner formats and the local mask
    CTX_FMT_HEAD,     // the formats of the LM_PARAM_REQ at the head and the local mask
    CTX_PARTNER_LE,   // state | LM_LINKERROR and its reason
    CTX_WIDTH         // the partner's protocol data width
  } ctx_kind_e;

  snd_data_e                     snd_sel;

  // Actions of the cycle (with act_pop, snd, snd_msg and snd_sel)
  logic                          le;  // enter LINKERROR
  logic                          le_send;
  logic                          le_report;
  err_code_e                     le_code;
  logic      [ERR_CONTEXT_W-1:0] le_ctx;
  ctx_kind_e                     le_ctx_kind;
  logic      [     LM_IDX_W-1:0] le_ctx_msg;
  logic                          perr;  // an error report that does not take the link down
  err_code_e                     perr_code;
  logic      [ERR_CONTEXT_W-1:0] perr_ctx;
  ctx_kind_e                     perr_ctx_kind;
  logic      [     LM_IDX_W-1:0] perr_ctx_msg;
  logic                          a_record_req;
  logic                          a_own_rsp;
  logic      [   FMT_MASK_W-1:0] a_own_rsp_fmt;
  logic                          a_peer_act;
  logic                          a_own_act;
  logic                          a_implied;
  logic                          a_late_clear;
  logic                          a_resend;
  logic                          a_pm_own;
  logic                          a_pm_state;
  pm_req_e                       a_pm_state_val;
  logic                          a_req_retrain;
  logic                          a_sw_retrain_done;
  logic                          a_esc_retrain_done;
  logic                          a_wake;
  logic                          a_wake_sent_val;
  logic                          a_wake_rsp;
  logic                          a_pm_entry;
  logic                          a_pm_exit;
  logic                          a_pm_ack_sent;
  logic                          a_pm_nak_sent;
  logic                          a_pm_abort;

  logic      [ERR_CONTEXT_W-1:0] state_ctx;
  logic                          partner_width_differs;
  assign state_ctx = ERR_CONTEXT_W'(phase_state(phase_q));
  assign partner_width_differs = phy_partner.valid && (phy_partner.axi_data_w != LOCAL_AXI_W);
  // log2 of the local over the partner's data width when the partner's is narrower (converters)
  logic [NARROW_LOG2_W-1:0] partner_narrow_log2;
  assign partner_narrow_log2 = phy_partner.valid ? narrow_code(
      CFG.axi_data_w, int'(phy_partner.axi_data_w)
  ) : '0;

  // The ACTIVE.any row: PHY stall or retrain, escalation, software retrain, partner's request.
  logic       retrain_go;
  logic       retrain_req_val;
  logic       retrain_snd;
  logic [7:0] retrain_reason;
  logic       retrain_pop;

  always_comb begin
    retrain_go      = 1'b0;
    retrain_req_val = 1'b0;
    retrain_snd     = 1'b0;
    retrain_reason  = ERR_NONE;
    retrain_pop     = 1'b0;
    if (pl_stall_req || (pl_state_sts == RDI_STS_RETRAIN)) begin
      retrain_go = 1'b1;
    end else if (esc_retrain_q) begin
      retrain_go      = can_send;
      retrain_req_val = 1'b1;
      retrain_snd     = 1'b1;
      retrain_reason  = ERR_ESCALATION;
    end else if (sw_retrain_q) begin
      retrain_go      = can_send;
      retrain_req_val = 1'b1;
      retrain_snd     = 1'b1;
    end else if (h_retrain_req) begin
      retrain_go      = 1'b1;
      retrain_req_val = 1'b1;
      retrain_pop     = 1'b1;
    end
  end

  // One-hot form of the phase for the transition block: each branch then selects on one bit, not
  // on a compare of the phase code per assigned signal.
  localparam int NUM_PHASES = int'(PH_LE_FLUSH) + 1;
  logic [NUM_PHASES-1:0] ph;
  logic                  phase_legal;
  assign phase_legal = (phase_q <= PH_LE_FLUSH);
  // A phase code outside the encoding (only from a random state before reset) takes the LINKERROR
  // branch, so that exactly one branch matches in every state.
  assign ph = NUM_PHASES'(1'b1) << (phase_legal ? phase_q : PH_LINKERROR);

  always_comb begin : fsm
    phase_d            = phase_q;
    act_pop            = 1'b0;
    snd                = 1'b0;
    snd_msg            = '0;
    snd_sel            = SD_NONE;
    le                 = 1'b0;
    le_send            = 1'b1;
    le_report          = 1'b0;
    le_code            = ERR_NONE;
    le_ctx_kind        = CTX_STATE_MSG;
    le_ctx_msg         = '0;
    perr               = 1'b0;
    perr_code          = ERR_NONE;
    perr_ctx_kind      = CTX_STATE_MSG;
    perr_ctx_msg       = '0;
    a_record_req       = 1'b0;
    a_own_rsp          = 1'b0;
    a_own_rsp_fmt      = sel_mask;
    a_peer_act         = 1'b0;
    a_own_act          = 1'b0;
    a_implied          = 1'b0;
    a_late_clear       = 1'b0;
    a_resend           = 1'b0;
    a_pm_own           = 1'b0;
    a_pm_state         = 1'b0;
    a_pm_state_val     = PM_REQ_L1;
    a_req_retrain      = 1'b0;
    a_sw_retrain_done  = 1'b0;
    a_esc_retrain_done = 1'b0;
    a_wake             = 1'b0;
    a_wake_sent_val    = 1'b0;
    a_wake_rsp         = 1'b0;
    a_pm_entry         = 1'b0;
    a_pm_exit          = 1'b0;
    a_pm_ack_sent      = 1'b0;
    a_pm_nak_sent      = 1'b0;
    a_pm_abort         = 1'b0;

    unique case (1'b1)
      ph[PH_IDLE]: begin
        if (h_linkerror) begin
          act_pop = 1'b1;  // ignored in RESET
        end
        if (link_ctrl.link_en && !link.proto_down_req) begin
          phase_d = PH_TRAIN;
        end
      end

      ph[PH_TRAIN]: begin
        if (h_linkerror) begin
          act_pop = 1'b1;
        end
        if ((pl_state_sts == RDI_STS_ACTIVE) && can_send) begin
          snd     = 1'b1;
          snd_msg = lm_idx(LM_PARAM_REQ);
          snd_sel = SD_OFFER;
          phase_d = PH_PARAM;
        end
      end

      ph[PH_PARAM]: begin
        if (lsm_expired) begin
          le         = 1'b1;
          le_report  = 1'b1;
          le_code    = ERR_PARAM_TIMEOUT;
          le_ctx_msg = lm_idx(LM_PARAM_REQ);
        end else if (rsp_mismatch) begin
          le          = 1'b1;
          le_report   = 1'b1;
          le_code     = ERR_NO_COMMON_FORMAT;
          le_ctx_kind = CTX_FMT_PARTNER;
        end else if (partner_valid && own_rsp) begin
          if (can_send && !paused) begin
            snd     = 1'b1;
            snd_msg = lm_idx(LM_ACTIVE_REQ);
            phase_d = PH_ACTIVATE;
          end
        end else if (h_param_req) begin
          if (head_sel == '0) begin
            act_pop     = 1'b1;
            le          = 1'b1;
            le_report   = 1'b1;
            le_code     = ERR_NO_COMMON_FORMAT;
            le_ctx_kind = CTX_FMT_HEAD;
          end else if (can_send && !paused) begin
            act_pop      = 1'b1;
            a_record_req = 1'b1;
            snd          = 1'b1;
            snd_msg      = lm_idx(LM_PARAM_RSP);
            snd_sel      = SD_OFFER_SEL;
          end
        end else if (h_param_rsp) begin
          act_pop       = 1'b1;
          a_own_rsp     = 1'b1;
          a_own_rsp_fmt = head_param.formats;
        end else if (w_active_req && partner_valid) begin
          // The partner is in RESET.ACTIVATE: it has the answer to this die's request, whose
          // own answer (behind this message in the queue, or lost) is implied.
          a_own_rsp = 1'b1;
        end else if (resend_expired && !own_rsp) begin
          if (!resend_left) begin
            le         = 1'b1;
            le_report  = 1'b1;
            le_code    = ERR_PARAM_TIMEOUT;
            le_ctx_msg = lm_idx(LM_PARAM_REQ);
          end else if (can_send && !paused) begin
            snd      = 1'b1;
            snd_msg  = lm_idx(LM_PARAM_REQ);
            snd_sel  = SD_OFFER;
            a_resend = 1'b1;
          end
        end
      end

      ph[PH_ACTIVATE], ph[PH_L2_ACTIVATE]: begin
        if (lsm_expired) begin
          le         = 1'b1;
          le_report  = 1'b1;
          le_code    = (phase_q == PH_ACTIVATE) ? ERR_PARAM_TIMEOUT : ERR_PM_TIMEOUT;
          le_ctx_msg = lm_idx(LM_ACTIVE_REQ);
        end else if ((phase_q == PH_L2_ACTIVATE) && h_param_req) begin
          // The partner lost its state: link down, then the exchange anew (the REQ waits).
          phase_d = PH_TRAIN;
        end else if (peer_act_q && (own_act_q || mb_seen)) begin
          phase_d   = PH_RUN;
          a_implied = !own_act_q;
          a_pm_exit = (phase_q == PH_L2_ACTIVATE);
          // PX4: the link comes up, and a protocol width mismatch is reported once per link up.
          if ((phase_q == PH_ACTIVATE) && partner_width_differs && !width_convertible(
                  CFG.axi_data_w, int'(phy_partner.axi_data_w)
              )) begin
            perr          = 1'b1;
            perr_code     = ERR_WIDTH_MISMATCH;
            perr_ctx_kind = CTX_WIDTH;
          end
        end else if (h_param_req) begin
          if (can_send && !paused) begin
            act_pop = 1'b1;
            snd     = 1'b1;
            snd_msg = lm_idx(LM_PARAM_RSP);
            snd_sel = SD_OFFER_FMT;
          end
        end else if (h_active_req) begin
          if (can_send && !paused) begin
            act_pop    = 1'b1;
            snd        = 1'b1;
            snd_msg    = lm_idx(LM_ACTIVE_RSP);
            a_peer_act = 1'b1;
          end
        end else if (h_active_rsp) begin
          act_pop   = 1'b1;
          a_own_act = 1'b1;
        end else if (h_wake_req) begin
          if (can_send) begin
            act_pop = 1'b1;
            snd     = 1'b1;
            snd_msg = lm_idx(LM_WAKE_RSP);
          end
        end else if (h_wake_rsp) begin
          act_pop = 1'b1;
        end else if (resend_expired && !own_act_q) begin
          if (!resend_left && (phase_q == PH_ACTIVATE)) begin
            le         = 1'b1;
            le_report  = 1'b1;
            le_code    = ERR_PARAM_TIMEOUT;
            le_ctx_msg = lm_idx(LM_ACTIVE_REQ);
          end else if (resend_left && can_send && !paused) begin
            snd      = 1'b1;
            snd_msg  = lm_idx(LM_ACTIVE_REQ);
            a_resend = 1'b1;
          end
        end
      end

      ph[PH_RUN], ph[PH_PM_DRAIN], ph[PH_PM_WAIT], ph[PH_PM_REMOTE]: begin
        if (retrain_go) begin
          phase_d            = PH_RETRAIN_STOP;
          a_req_retrain      = retrain_req_val;
          act_pop            = retrain_pop;
          snd                = retrain_snd;
          snd_msg            = lm_idx(LM_RETRAIN_REQ);
          snd_sel            = SD_RETRAIN;
          a_esc_retrain_done = retrain_snd && esc_retrain_q;
          a_sw_retrain_done  = retrain_snd && !esc_retrain_q;
        end else begin
          if ((phase_q == PH_RUN) || (phase_q == PH_PM_DRAIN)) begin
            if ((phase_q == PH_PM_DRAIN) && lsm_expired) begin
              phase_d      = PH_RUN;
              perr         = 1'b1;
              perr_code    = ERR_PM_TIMEOUT;
              perr_ctx_msg = lm_idx(LM_PM_REQ);
            end else if (h_pm_req) begin
              act_pop        = 1'b1;
              phase_d        = PH_PM_REMOTE;
              a_pm_state     = 1'b1;
              a_pm_state_val = (phase_q == PH_PM_DRAIN) ? pm_agree(pm_own_q, head_pm) : head_pm;
            end else if ((phase_q == PH_PM_DRAIN) && fdi_lp_valid) begin
              // Traffic before the request left: the entry ends here, nothing was sent.
              phase_d    = PH_RUN;
              a_pm_abort = 1'b1;
            end else if (h_wake_req) begin
              // Both dies woke at once: the partner's request still gets its answer.
              if (can_send) begin
                act_pop = 1'b1;
                snd     = 1'b1;
                snd_msg = lm_idx(LM_WAKE_RSP);
              end
            end else if (h_active_rsp) begin
              act_pop      = 1'b1;
              a_late_clear = 1'b1;
            end else if (h_pm_nak) begin
              // Both dies refused an entry at once: the partner's answer comes after this die's
              // own, which already ended the entry.
              act_pop = 1'b1;
            end else if (phase_q == PH_RUN) begin
              if (((pm_ctrl == PM_REQ_L1) || (pm_ctrl == PM_REQ_L2)) && idle_reached) begin
                phase_d  = PH_PM_DRAIN;
                a_pm_own = 1'b1;
              end
            end else if (drained && can_send) begin
              // Power-management entry starts only with the retry buffer empty.
              snd     = 1'b1;
              snd_msg = lm_idx(LM_PM_REQ);
              snd_sel = SD_PM_OWN;
              phase_d = PH_PM_WAIT;
            end
          end else if (phase_q == PH_PM_WAIT) begin
            // This die answers once (LM_PM_ACK or LM_PM_NAK) and waits for the partner's one
            // answer; the entry is complete when both are LM_PM_ACK. Traffic before this die's
            // answer makes it LM_PM_NAK (abort). The initiator answers the responder's
            // LM_PM_ACK; after crossed requests each die answers the other's LM_PM_REQ; a
            // responder arrives here with its LM_PM_ACK sent.
            if (lsm_expired) begin
              phase_d      = PH_RUN;
              perr         = 1'b1;
              perr_code    = ERR_PM_TIMEOUT;
              perr_ctx_msg = lm_idx(LM_PM_REQ);
            end else if (h_pm_nak) begin
              act_pop = 1'b1;
              phase_d = PH_RUN;
            end else if (h_pm_ack && (pm_ack_sent_q || pm_nak_sent_q)) begin
              act_pop = 1'b1;
              if (pm_ack_sent_q) begin
                phase_d        = PH_PM_ENTER;
                a_pm_state     = 1'b1;
                a_pm_state_val = head_pm;
              end else begin
                phase_d = PH_RUN;
              end
            end else if (h_pm_ack) begin
              // The responder agreed; this die's answer decides.
              if (fdi_lp_valid && can_send) begin
                act_pop    = 1'b1;
                snd        = 1'b1;
                snd_msg    = lm_idx(LM_PM_NAK);
                snd_sel    = SD_PM_ABORT;
                phase_d    = PH_RUN;
                a_pm_abort = 1'b1;
              end else if (!fdi_lp_valid && drained && can_send) begin
                act_pop        = 1'b1;
                snd            = 1'b1;
                snd_msg        = lm_idx(LM_PM_ACK);
                snd_sel        = SD_PM_HEAD;
                phase_d        = PH_PM_ENTER;
                a_pm_state     = 1'b1;
                a_pm_state_val = head_pm;
              end
            end else if (h_pm_req && (pm_ack_sent_q || pm_nak_sent_q)) begin
              act_pop = 1'b1;  // already answered by this die's LM_PM_NAK
            end else if (h_pm_req) begin
              // Both dies asked at once: answered once drained again; the partner's answer
              // follows.
              if (fdi_lp_valid && can_send) begin
                act_pop       = 1'b1;
                snd           = 1'b1;
                snd_msg       = lm_idx(LM_PM_NAK);
                snd_sel       = SD_PM_ABORT;
                a_pm_nak_sent = 1'b1;
                a_pm_abort    = 1'b1;
              end else if (!fdi_lp_valid && drained && can_send) begin
                act_pop        = 1'b1;
                snd            = 1'b1;
                snd_msg        = lm_idx(LM_PM_ACK);
                snd_sel        = SD_PM_AGREE;
                a_pm_ack_sent  = 1'b1;
                a_pm_state     = 1'b1;
                a_pm_state_val = pm_agree(pm_own_q, head_pm);
              end
            end else if (fdi_lp_valid && !pm_ack_sent_q && !pm_nak_sent_q && can_send) begin
              // Abort: the partner's answer is still awaited.
              snd           = 1'b1;
              snd_msg       = lm_idx(LM_PM_NAK);
              snd_sel       = SD_PM_ABORT;
              a_pm_nak_sent = 1'b1;
              a_pm_abort    = 1'b1;
            end
          end else begin  // PH_PM_REMOTE
            if (lsm_expired) begin
              if (can_send) begin
                snd          = 1'b1;
                snd_msg      = lm_idx(LM_PM_NAK);
                phase_d      = PH_RUN;
                perr         = 1'b1;
                perr_code    = ERR_PM_TIMEOUT;
                perr_ctx_msg = lm_idx(LM_PM_ACK);
              end
            end else if (h_pm_nak) begin
              // The initiator withdrew its request; it still waits for this die's answer.
              if (can_send) begin
                act_pop = 1'b1;
                snd     = 1'b1;
                snd_msg = lm_idx(LM_PM_NAK);
                phase_d = PH_RUN;
              end
            end else if (fdi_lp_valid) begin
              if (can_send) begin
                snd        = 1'b1;
                snd_msg    = lm_idx(LM_PM_NAK);
                snd_sel    = SD_PM_ABORT;
                phase_d    = PH_RUN;
                a_pm_abort = 1'b1;
              end
            end else if (drained && can_send) begin
              snd           = 1'b1;
              snd_msg       = lm_idx(LM_PM_ACK);
              snd_sel       = SD_PM_STATE;
              phase_d       = PH_PM_WAIT;
              a_pm_ack_sent = 1'b1;
            end
          end
        end
      end

      ph[PH_PM_ENTER]: begin
        if (pl_state_sts == RDI_STS_L1) begin
          phase_d    = PH_L1_IDLE;
          a_pm_entry = 1'b1;
        end else if (pl_state_sts == RDI_STS_L2) begin
          phase_d    = PH_L2_IDLE;
          a_pm_entry = 1'b1;
        end else if (pl_state_sts == RDI_STS_RETRAIN) begin
          phase_d = PH_RETRAIN;
        end else if (lsm_expired) begin
          le         = 1'b1;
          le_report  = 1'b1;
          le_code    = ERR_PM_TIMEOUT;
          le_ctx_msg = lm_idx(LM_PM_ACK);
        end
      end

      ph[PH_RETRAIN_STOP], ph[PH_RETRAIN]: begin
        if (h_retrain_req) begin
          act_pop = 1'b1;  // already retraining
        end
        if ((phase_q == PH_RETRAIN_STOP) && tx_idle) begin
          phase_d = PH_RETRAIN;
        end else
            if ((phase_q == PH_RETRAIN) && phy_left_q && (pl_state_sts == RDI_STS_ACTIVE)) begin
          phase_d = PH_RUN;
        end
      end

      ph[PH_L1_IDLE], ph[PH_L2_IDLE]: begin
        if (h_wake_req) begin
          if (can_send) begin
            act_pop = 1'b1;
            snd     = 1'b1;
            snd_msg = lm_idx(LM_WAKE_RSP);
            a_wake  = 1'b1;
            phase_d = (phase_q == PH_L1_IDLE) ? PH_L1_WAKE : PH_L2_WAKE;
          end
        end else if (fdi_lp_valid || (pm_asked_q && (pm_ctrl == PM_REQ_NONE)) || sw_retrain_q) begin
          if (can_send) begin
            snd               = 1'b1;
            snd_msg           = lm_idx(LM_WAKE_REQ);
            a_wake            = 1'b1;
            a_wake_sent_val   = 1'b1;
            a_sw_retrain_done = 1'b1;
            phase_d           = (phase_q == PH_L1_IDLE) ? PH_L1_WAKE : PH_L2_WAKE;
          end
        end
      end

      ph[PH_L1_WAKE], ph[PH_L2_WAKE]: begin
        // The handshake timer bounds the wake handshake only: once this die's LM_WAKE_REQ is
        // answered (or it answered the partner's), the PHY's retrain or full training is bounded
        // by the LTSM's own timers (TRAINERROR reports LINKERROR), and an L2 exit trains longer
        // than TMR_LSM_TIMEOUT.
        if (lsm_expired && !wake_done) begin
          le         = 1'b1;
          le_report  = 1'b1;
          le_code    = ERR_PM_TIMEOUT;
          le_ctx_msg = lm_idx(LM_WAKE_REQ);
        end else if ((phase_q == PH_L2_WAKE) && h_param_req) begin
          // The partner lost its state: link down, then the exchange anew (the REQ waits).
          phase_d = PH_TRAIN;
        end else if ((pl_state_sts == RDI_STS_ACTIVE) && wake_done) begin
          if (phase_q == PH_L1_WAKE) begin
            phase_d   = PH_RUN;
            a_pm_exit = 1'b1;
          end else if (can_send) begin
            snd     = 1'b1;
            snd_msg = lm_idx(LM_ACTIVE_REQ);
            phase_d = PH_L2_ACTIVATE;
          end
        end else if (h_wake_req) begin
          if (can_send) begin
            act_pop = 1'b1;
            snd     = 1'b1;
            snd_msg = lm_idx(LM_WAKE_RSP);
          end
        end else if (h_wake_rsp) begin
          act_pop    = 1'b1;
          a_wake_rsp = 1'b1;
        end else if (resend_expired && !wake_done && resend_left && can_send) begin
          snd      = 1'b1;
          snd_msg  = lm_idx(LM_WAKE_REQ);
          a_resend = 1'b1;
        end
      end

      ph[PH_LINKERROR]: begin
        if (le_send_q && can_send) begin
          snd     = 1'b1;
          snd_msg = lm_idx(LM_LINKERROR);
          snd_sel = SD_LE_REASON;
        end
        if (h_linkerror) begin
          act_pop = 1'b1;
        end
        if (lsm_elapsed &&
            ((pl_state_sts == RDI_STS_RESET) || (pl_state_sts == RDI_STS_LINKERROR))) begin
          phase_d = PH_LE_FLUSH;
        end
      end

      ph[PH_LE_FLUSH]: begin  // the receive queue is emptied, then RESET.IDLE
        if (!head_valid) begin
          phase_d = PH_IDLE;
        end
      end

    endcase
    // A phase code outside the encoding leaves for LINKERROR.
    if (!phase_legal) begin
      phase_d = PH_LINKERROR;
    end

    // The LINKERROR row comes first.
    if (down) begin
      le          = 1'b1;
      le_send     = down_send;
      le_report   = down_report;
      le_code     = down_code;
      le_ctx_kind = CTX_STATE_MSG;
      le_ctx_msg  = '0;
      act_pop     = down_pop;
      snd         = 1'b0;
      if (down_code == ERR_PARTNER_LINKERROR) begin
        le_ctx_kind = CTX_PARTNER_LE;
      end
    end
    if (le) begin
      phase_d    = PH_LINKERROR;
      a_pm_exit  = 1'b0;
      a_pm_entry = 1'b0;
    end
  end

  function automatic logic [ERR_CONTEXT_W-1:0] ctx_value(ctx_kind_e kind, logic [LM_IDX_W-1:0] msg);
    case (kind)
      CTX_FMT_PARTNER: return {25'h0, partner_formats, 1'b0, local_mask};
      CTX_FMT_HEAD: return {25'h0, head_param.formats, 1'b0, local_mask};
      CTX_PARTNER_LE: return state_ctx | {8'h0, head_param[LM_REASON_W-1:0], LM_LINKERROR, 8'h0};
      CTX_WIDTH: return ERR_CONTEXT_W'(phy_partner.axi_data_w);
      CTX_STATE_MSG: return state_ctx | {16'h0, 8'(msg), 8'h0};
      default: return state_ctx;
    endcase
  endfunction

  assign snd_code = 8'(snd_msg);
  assign le_ctx   = ctx_value(le_ctx_kind, le_ctx_msg);
  assign perr_ctx = ctx_value(perr_ctx_kind, perr_ctx_msg);

  always_comb begin
    snd_data = '0;
    case (snd_sel)
      SD_OFFER:     snd_data = offer_data;
      SD_OFFER_SEL: begin
        snd_data                 = offer_data;
        snd_data[FMT_MASK_W-1:0] = head_sel;
      end
      SD_OFFER_FMT: begin
        snd_data                 = offer_data;
        snd_data[FMT_MASK_W-1:0] = fmt_mask(sel_fmt_q);
      end
      SD_PM_OWN:    snd_data = 64'(pm_own_q);
      SD_PM_AGREE:  snd_data = 64'(pm_agree(pm_own_q, head_pm));
      SD_PM_STATE:  snd_data = 64'(pm_state_q);
      SD_PM_HEAD:   snd_data = 64'(head_pm);
      SD_PM_ABORT:  snd_data = 64'(1) << LM_PM_NAK_ABORT_BIT;
      SD_RETRAIN:   snd_data = 64'(retrain_reason);
      SD_LE_REASON: snd_data = 64'(le_reason_q);
      SD_NONE:      snd_data = '0;
      default:      snd_data = '0;
    endcase
  end

  assign enter = (phase_d != phase_q);

  // -------------------------------------------------------------------------------------------
  // Parameter record, timers and sideband receive pops
  // -------------------------------------------------------------------------------------------

  assign param_clear = enter && (phase_d == PH_PARAM);
  assign record_req = a_record_req;
  assign record_rsp = a_own_rsp;
  assign record_rsp_fmt = a_own_rsp_fmt;
  assign lsm_restart = enter;
  assign resend_restart = a_resend ||
      (enter && ((phase_d == PH_PARAM) || (phase_d == PH_ACTIVATE) || (phase_d == PH_L2_ACTIVATE) ||
                 (phase_d == PH_L1_WAKE) || (phase_d == PH_L2_WAKE)));


  // -------------------------------------------------------------------------------------------
  // Flags
  // -------------------------------------------------------------------------------------------

  logic               peer_act_d;
  logic               own_act_d;
  logic               late_rsp_d;
  logic [LIMIT_W-1:0] resend_cnt_d;

  always_comb begin
    peer_act_d = peer_act_q || a_peer_act;
    own_act_d  = own_act_q || a_own_act;
    if (enter && ((phase_d == PH_ACTIVATE) || (phase_d == PH_L2_ACTIVATE))) begin
      peer_act_d = 1'b0;
      own_act_d  = 1'b0;
    end
  end

  always_comb begin
    late_rsp_d = (late_rsp_q || a_implied) && !a_late_clear;
    if (!phase_up(phase_d)) begin
      late_rsp_d = 1'b0;
    end
  end

  always_comb begin
    resend_cnt_d = resend_cnt_q;
    if (enter) begin
      resend_cnt_d = '0;
    end else if (a_resend && (resend_cnt_q != '1)) begin
      resend_cnt_d = resend_cnt_q + 1'b1;
    end
  end

  pm_req_e pm_own_d;
  pm_req_e pm_state_d;
  logic    req_retrain_d;
  logic    phy_left_d;
  logic    pm_stopped_d;

  always_comb begin
    pm_own_d   = a_pm_own ? ((pm_ctrl == PM_REQ_L2) ? PM_REQ_L2 : PM_REQ_L1) : pm_own_q;
    pm_state_d = a_pm_state ? a_pm_state_val : pm_state_q;
  end

  always_comb begin
    req_retrain_d = req_retrain_q;
    phy_left_d    = phy_left_q || (pl_state_sts != RDI_STS_ACTIVE);
    if (enter && (phase_d == PH_RETRAIN_STOP)) begin
      req_retrain_d = a_req_retrain;
      phy_left_d    = 1'b0;
    end else if (enter && (phase_d == PH_RETRAIN) && (phase_q == PH_PM_ENTER)) begin
      req_retrain_d = 1'b0;
      phy_left_d    = 1'b1;
    end
    // The request is answered once the PHY has left ACTIVE.
    if (phy_left_d) begin
      req_retrain_d = 1'b0;
    end
  end

  always_comb begin
    pm_stopped_d = (pm_stopped_q || tx_idle) && (phase_q == PH_PM_ENTER);
    if (enter) begin
      pm_stopped_d = 1'b0;
    end
  end

  // "Setting PM_REQ to 0 starts the exit": only a die whose PM_REQ asked for a power state (at
  // entry or while in it) wakes on PM_REQ = NONE; a responder whose PM_REQ stayed 0 waits for
  // traffic, LINK_CMD.RETRAIN or the partner's LM_WAKE_REQ.
  logic pm_asked_d;

  always_comb begin
    pm_asked_d = 1'b0;
    if ((phase_d == PH_L1_IDLE) || (phase_d == PH_L2_IDLE)) begin
      pm_asked_d = (pm_asked_q && (phase_q == phase_d)) || (pm_ctrl != PM_REQ_NONE);
    end
  end

  logic                  wake_sent_d;
  logic                  wake_rsp_d;
  logic                  le_send_d;
  logic [ERR_CODE_W-1:0] le_reason_d;

  always_comb begin
    wake_sent_d = a_wake ? a_wake_sent_val : wake_sent_q;
    wake_rsp_d  = a_wake ? 1'b0 : (wake_rsp_q || a_wake_rsp);
  end

  always_comb begin
    le_send_d   = le_send_q && !snd;
    le_reason_d = le_reason_q;
    if (le) begin
      le_send_d   = le_send;
      le_reason_d = le_code;
    end
    if (phase_q == PH_LE_FLUSH) begin
      le_send_d = 1'b0;
    end
  end

  // The answers of this die in the PM handshake, kept while it waits in PM_WAIT for the partner's.
  logic pm_ack_sent_d;
  logic pm_nak_sent_d;

  always_comb begin
    pm_ack_sent_d = 1'b0;
    pm_nak_sent_d = 1'b0;
    if (phase_d == PH_PM_WAIT) begin
      pm_ack_sent_d = pm_ack_sent_q || a_pm_ack_sent;
      pm_nak_sent_d = pm_nak_sent_q || a_pm_nak_sent;
    end
  end

  // Pulse requests wait for a phase that acts on them, or are dropped where they mean nothing.
  logic sw_retrain_d;
  logic sw_linkerror_d;
  logic esc_retrain_d;
  logic esc_linkerror_d;
  logic retrain_phase;
  logic active_phase;
  logic down_phase;

  assign active_phase = (phase_q == PH_RUN) || (phase_q == PH_PM_DRAIN) ||
      (phase_q == PH_PM_WAIT) || (phase_q == PH_PM_REMOTE);
  assign retrain_phase = active_phase || (phase_q == PH_PM_ENTER) || (phase_q == PH_L1_IDLE) ||
      (phase_q == PH_L2_IDLE);
  assign down_phase = (phase_q == PH_IDLE) || (phase_q == PH_LINKERROR) || (phase_q == PH_LE_FLUSH);

  always_comb begin
    sw_retrain_d = retrain_phase && (sw_retrain_q || link_ctrl.retrain_req) && !a_sw_retrain_done;
    esc_retrain_d = active_phase && (esc_retrain_q || escalate_retrain) && !a_esc_retrain_done;
    sw_linkerror_d = !down_phase && (sw_linkerror_q || link_ctrl.link_error_req) && !le;
    esc_linkerror_d = !down_phase && (esc_linkerror_q || escalate_linkerror) && !le;
  end

  // -------------------------------------------------------------------------------------------
  // Error report: the link-down cause or the phase's error, else a stale message
  // -------------------------------------------------------------------------------------------

  err_report_t err_d;

  always_comb begin
    err_d = '0;
    if (le && le_report) begin
      err_d.valid       = 1'b1;
      err_d.code        = le_code;
      err_d.err_context = le_ctx;
    end else if (perr) begin
      err_d.valid       = 1'b1;
      err_d.code        = perr_code;
      err_d.err_context = perr_ctx;
    end else if (stale_pop) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_SB_STALE;
      err_d.err_context = {8'h0, head_code, phy_attempt, head_attempt};
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q          <= PH_IDLE;
      peer_act_q       <= 1'b0;
      own_act_q        <= 1'b0;
      late_rsp_q       <= 1'b0;
      resend_cnt_q     <= '0;
      pm_own_q         <= PM_REQ_L1;
      pm_state_q       <= PM_REQ_L1;
      req_retrain_q    <= 1'b0;
      phy_left_q       <= 1'b0;
      pm_stopped_q     <= 1'b0;
      pm_asked_q       <= 1'b0;
      pm_ack_sent_q    <= 1'b0;
      pm_nak_sent_q    <= 1'b0;
      wake_sent_q      <= 1'b0;
      wake_rsp_q       <= 1'b0;
      le_send_q        <= 1'b0;
      le_reason_q      <= ERR_NONE;
      sw_retrain_q     <= 1'b0;
      sw_linkerror_q   <= 1'b0;
      esc_retrain_q    <= 1'b0;
      esc_linkerror_q  <= 1'b0;
      sel_fmt_q        <= FMT_NONE;
      gran_code_q      <= '0;
      width_mismatch_q <= 1'b0;
      narrow_log2_q    <= '0;
      epoch_q          <= '0;
      credits_load_q   <= 1'b0;
      stall_ack_q      <= 1'b0;
      pm_entry_q       <= 1'b0;
      pm_exit_q        <= 1'b0;
      stale_q          <= 1'b0;
      pm_abort_q       <= 1'b0;
      err_q            <= '0;
    end else begin
      phase_q         <= phase_d;
      peer_act_q      <= peer_act_d;
      own_act_q       <= own_act_d;
      late_rsp_q      <= late_rsp_d;
      resend_cnt_q    <= resend_cnt_d;
      pm_own_q        <= pm_own_d;
      pm_state_q      <= pm_state_d;
      req_retrain_q   <= req_retrain_d;
      phy_left_q      <= phy_left_d;
      pm_stopped_q    <= pm_stopped_d;
      pm_asked_q      <= pm_asked_d;
      pm_ack_sent_q   <= pm_ack_sent_d;
      pm_nak_sent_q   <= pm_nak_sent_d;
      wake_sent_q     <= wake_sent_d;
      wake_rsp_q      <= wake_rsp_d;
      le_send_q       <= le_send_d;
      le_reason_q     <= le_reason_d;
      sw_retrain_q    <= sw_retrain_d;
      sw_linkerror_q  <= sw_linkerror_d;
      esc_retrain_q   <= esc_retrain_d;
      esc_linkerror_q <= esc_linkerror_d;
      // The format and the granule are fixed when the active handshake starts.
      if (enter && (phase_d == PH_ACTIVATE)) begin
        sel_fmt_q   <= fmt_of_mask(sel_mask);
        gran_code_q <= param_gran_code;
      end
      if (enter && (phase_q == PH_ACTIVATE) && (phase_d == PH_RUN)) begin
        width_mismatch_q <= !width_convertible(CFG.axi_data_w, int'(phy_partner.axi_data_w));
        narrow_log2_q    <= partner_narrow_log2;
      end else if (!phase_up(phase_d)) begin
        width_mismatch_q <= 1'b0;
        narrow_log2_q    <= '0;
      end
      if (phase_up(phase_q) && !phase_up(phase_d)) begin
        epoch_q <= epoch_q + 1'b1;
      end
      credits_load_q <= enter && (phase_q == PH_ACTIVATE) && (phase_d == PH_RUN);
      stall_ack_q    <= pl_stall_req && tx_idle && !tx_open;
      pm_entry_q     <= a_pm_entry;
      pm_exit_q      <= a_pm_exit;
      stale_q        <= stale_pop;
      pm_abort_q     <= a_pm_abort && !le;
      err_q          <= err_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------------------------

  logic link_up;

  assign link_up = phase_up(phase_q);
  assign tx_open = active_phase;
  assign link_active = active_phase || (phase_q == PH_RETRAIN_STOP) ||
      ((phase_q == PH_PM_ENTER) && !pm_stopped_q);
  assign tx_hold = (phase_q != PH_RUN);
  assign link_reset = (phase_q == PH_IDLE) || (phase_q == PH_TRAIN) || (phase_q == PH_PARAM) ||
      (phase_q == PH_LINKERROR) || (phase_q == PH_LE_FLUSH);
  assign flit_fmt = link_reset ? FMT_NONE : sel_fmt_q;
  assign gran_code = gran_code_q;

  // The receive gearbox counts the partner's stream from its first word after the PHY left
  // ACTIVE (retrain, wake), so that words arriving before this die is ACTIVE keep the offsets.
  always_comb begin
    case (phase_q)
      PH_ACTIVATE, PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_PM_ENTER, PH_RETRAIN_STOP,
          PH_L2_ACTIVATE:
      rx_run = 1'b1;
      PH_RETRAIN:
      rx_run = (pl_state_sts == RDI_STS_RETRAIN) ||
          (phy_left_q && (pl_state_sts == RDI_STS_ACTIVE));
      PH_L1_WAKE, PH_L2_WAKE:
      rx_run = (pl_state_sts == RDI_STS_RETRAIN) || (pl_state_sts == RDI_STS_ACTIVE);
      PH_IDLE, PH_TRAIN, PH_PARAM, PH_L1_IDLE, PH_L2_IDLE, PH_LINKERROR, PH_LE_FLUSH: rx_run = 1'b0;
      default: rx_run = 1'b0;
    endcase
  end

  always_comb begin
    case (phase_q)
      PH_TRAIN, PH_PARAM, PH_ACTIVATE, PH_L1_WAKE, PH_L2_WAKE: lp_state_req = RDI_REQ_ACTIVE;
      PH_RETRAIN_STOP, PH_RETRAIN: lp_state_req = req_retrain_q ? RDI_REQ_RETRAIN : RDI_REQ_NOP;
      PH_PM_ENTER: lp_state_req = (pm_state_q == PM_REQ_L2) ? RDI_REQ_L2 : RDI_REQ_L1;
      PH_LINKERROR: lp_state_req = RDI_REQ_LINKERROR;
      PH_IDLE, PH_RUN, PH_PM_DRAIN, PH_PM_WAIT, PH_PM_REMOTE, PH_L1_IDLE, PH_L2_IDLE,
          PH_L2_ACTIVATE, PH_LE_FLUSH:
      lp_state_req = RDI_REQ_NOP;
      default: lp_state_req = RDI_REQ_NOP;
    endcase
  end

  assign lp_stall_ack          = stall_ack_q;

  assign link.link_up          = link_up;
  assign link.credits_load     = credits_load_q;
  assign link.partner_pools    = partner_pools;
  assign link.flit_fmt         = link_up ? sel_fmt_q : FMT_NONE;
  assign link.epoch            = epoch_q;
  assign link.width_mismatch   = width_mismatch_q;
  assign link.narrow_log2      = narrow_log2_q;
  assign link.raw_mode         = link_up && (sel_fmt_q == FMT_RAW);
  assign link.partner_stack_id = partner_stack_id;

  always_comb begin
    status                  = '0;
    status.lsm_state        = phase_state(phase_q);
    status.link_up          = link_up;
    status.width_mismatch   = width_mismatch_q;
    status.format           = link_up ? sel_fmt_q : FMT_NONE;
    status.partner.valid    = partner_valid;
    status.partner.formats  = partner_formats;
    status.partner.stack_id = partner_stack_id;
    status.partner.pools    = partner_pools;
  end

  assign evt_pm_entry  = pm_entry_q;
  assign evt_pm_exit   = pm_exit_q;
  assign evt_stale_msg = stale_q;
  assign evt_pm_abort  = pm_abort_q;
  assign err_report    = err_q;

endmodule
