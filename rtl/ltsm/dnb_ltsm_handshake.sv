// dnb_ltsm_handshake: handshake, resend and transmit engine of the LTSM's TRAIN messages.
//
// Function: keeps the state of the handshakes of the current state (rules H1 to H5 of chapter
//   "Link training state machine"): the main handshake X (own X_REQ issued and answered, the
//   partner's X_REQ received) and the per-module handshakes (SBINIT_DONE per module in SBINIT,
//   RESULT per module or one RESULT elsewhere). A received REQ sets its response pending; a
//   received RSP, or the implied response, answers the issued REQs. Outstanding REQs are sent again
//   every resend_timeout cycles (0: never) until answered; after resend_limit resends (0 acts as 1)
//   resend_exhausted pulses (never in SBINIT, where the SBINIT timeout bounds it). At a transition
//   with the main handshake complete (not into RETRAIN or TRAINERROR) it keeps the state left and
//   its attempt (prev_*): a resent REQ of that handshake (again) is answered with its response,
//   built from them, in the new state (rule H2). Pending messages go out through one transmit
//   register in the order NOTIFY, answer again, module responses, response, module requests,
//   request; each is built when it is loaded. Every flag clears when the state changes.
// Latency: a pending message is offered on tx_valid 1 cycle after it became pending (free
//   register).
// Handshakes: sb_train tx side, valid/ready; tx_valid and tx_msg hold until tx_ready.
module dnb_ltsm_handshake #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // State
    input  dnb_phy_pkg::ltsm_state_e                              state,
    input  dnb_phy_pkg::ltsm_state_e                              state_next,
    input  logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] attempt,
    input  logic                                                  state_change,
    // Received messages acted on, and the implied response
    input  logic                                                  act,
    input  logic                     [                       2:0] act_kind,
    input  logic                     [   dnb_ltsm_pkg::MOD_W-1:0] act_module,
    input  logic                                                  implied,
    // A resent REQ of the handshake that led into the state, to answer again (kind and module of
    // act_*), and that handshake: the state left and its attempt
    input  logic                                                  again,
    output logic                                                  again_ready,
    output logic                                                  prev_valid,
    output dnb_phy_pkg::ltsm_state_e                              prev_state,
    output logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] prev_attempt,
    // Requests issued by the state machine
    input  logic                                                  issue_req,
    input  logic                     [       CFG.num_modules-1:0] issue_mreq,
    input  logic                                                  issue_notify,
    // Resend timer and limit
    input  logic                     [  dnb_reg_pkg::TIMER_W-1:0] resend_timeout,
    input  logic                     [  dnb_reg_pkg::LIMIT_W-1:0] resend_limit,
    output logic                                                  resend_exhausted,
    // Handshake state
    output logic                                                  req_issued,
    output logic                                                  req_answered,
    output logic                                                  peer_req,
    output logic                                                  rsp_pending,
    output logic                     [       CFG.num_modules-1:0] mreq_issued,
    output logic                     [       CFG.num_modules-1:0] mreq_answered,
    output logic                     [       CFG.num_modules-1:0] peer_mreq,
    output logic                     [       CFG.num_modules-1:0] mrsp_pending,
    // Message fields
    input  logic                     [   dnb_ltsm_pkg::MOD_W-1:0] msg_module,
    input  logic                     [  dnb_ltsm_pkg::INFO_W-1:0] req_info,
    input  logic                     [                      63:0] req_data,
    input  logic                     [  dnb_ltsm_pkg::INFO_W-1:0] result_info,
    input  dnb_phy_pkg::repair_rec_t [       CFG.num_modules-1:0] rec_local,
    input  logic                     [       CFG.num_modules-1:0] lock_mask,
    input  logic                     [                       7:0] notify_code,
    // TRAIN class transmit side
    output logic                                                  tx_valid,
    output dnb_pkg::sb_msg_t                                      tx_msg,
    input  logic                                                  tx_ready
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int NM = CFG.num_modules;

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_handshake: num_modules outside 1..4");
  end

  // ---------------------------------------------------------------------------------------------
  // Received events: which slot a received kind belongs to
  // ---------------------------------------------------------------------------------------------

  logic          sbinit;
  logic          ev_req;
  logic          ev_rsp;
  logic [NM-1:0] ev_mreq;
  logic [NM-1:0] ev_mrsp;
  logic [NM-1:0] act_onehot;

  assign sbinit = (state == LTSM_SBINIT);

  always_comb begin
    act_onehot = '0;
    for (int m = 0; m < NM; m++) act_onehot[m] = (act_module == MOD_W'(unsigned'(m)));
  end

  // In SBINIT the REQ and RSP kinds are per module; elsewhere the RESULT kinds are.
  assign ev_req = act && !sbinit && (act_kind == TK_REQ);
  assign ev_rsp = act && !sbinit && (act_kind == TK_RSP);
  assign ev_mreq = (act && (sbinit ? (act_kind == TK_REQ) : (act_kind == TK_RESULT_REQ))) ?
      act_onehot : '0;
  assign ev_mrsp = (act && (sbinit ? (act_kind == TK_RSP) : (act_kind == TK_RESULT_RSP))) ?
      act_onehot : '0;

  // ---------------------------------------------------------------------------------------------
  // Handshake flags
  // ---------------------------------------------------------------------------------------------

  logic          req_issued_q;
  logic          req_ans_q;
  logic          peer_req_q;
  logic          pend_req_q;
  logic          pend_rsp_q;
  logic [NM-1:0] mreq_issued_q;
  logic [NM-1:0] mreq_ans_q;
  logic [NM-1:0] peer_mreq_q;
  logic [NM-1:0] pend_mreq_q;
  logic [NM-1:0] pend_mrsp_q;
  logic          pend_notify_q;
  logic          pend_again_q;

  // Transmit slot taken this cycle (one-hot or none).
  logic          take_notify;
  logic          take_again;
  logic [NM-1:0] take_mrsp;
  logic          take_rsp;
  logic [NM-1:0] take_mreq;
  logic          take_req;

  // Resend.
  logic          resend;
  logic          answer;
  logic          outstanding;

  assign answer = ev_rsp || (ev_mrsp != '0) || implied;
  assign outstanding = (req_issued_q && !req_ans_q) || ((mreq_issued_q & ~mreq_ans_q) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || state_change) begin
      req_issued_q  <= 1'b0;
      req_ans_q     <= 1'b0;
      peer_req_q    <= 1'b0;
      pend_req_q    <= 1'b0;
      pend_rsp_q    <= 1'b0;
      mreq_issued_q <= '0;
      mreq_ans_q    <= '0;
      peer_mreq_q   <= '0;
      pend_mreq_q   <= '0;
      pend_mrsp_q   <= '0;
      pend_again_q  <= 1'b0;
      // A NOTIFY issued at the entry of TRAINERROR follows the state change.
      pend_notify_q <= rst_n && issue_notify;
    end else begin
      if (issue_req) req_issued_q <= 1'b1;
      if ((ev_rsp || implied) && req_issued_q) req_ans_q <= 1'b1;
      if (ev_req) peer_req_q <= 1'b1;
      pend_req_q <= (pend_req_q && !take_req) || issue_req ||
          (resend && req_issued_q && !req_ans_q);
      pend_rsp_q <= (pend_rsp_q && !take_rsp) || ev_req;
      mreq_issued_q <= mreq_issued_q | issue_mreq;
      mreq_ans_q <= mreq_ans_q | (mreq_issued_q & (ev_mrsp | {NM{implied}}));
      peer_mreq_q <= peer_mreq_q | ev_mreq;
      pend_mreq_q <= (pend_mreq_q & ~take_mreq) | issue_mreq |
          ((resend ? {NM{1'b1}} : '0) & mreq_issued_q & ~mreq_ans_q);
      pend_mrsp_q <= (pend_mrsp_q & ~take_mrsp) | ev_mreq;
      pend_notify_q <= (pend_notify_q && !take_notify) || issue_notify;
      pend_again_q <= (pend_again_q && !take_again) || again;
    end
  end

  // Response kind and record module of the REQ answered again (msg_rx pops one only while the
  // slot is free).
  logic [      2:0] again_kind_q;
  logic [MOD_W-1:0] again_module_q;

  always_ff @(posedge clk) begin
    if (again) begin
      again_kind_q   <= act_kind | TK_RSP;
      again_module_q <= act_module;
    end
  end

  assign again_ready = !pend_again_q;

  // ---------------------------------------------------------------------------------------------
  // The handshake that led into the current state: the state left and its attempt, kept at a
  // transition with the main handshake complete (the own REQ answered and the partner's REQ
  // received). RETRAIN is entered on a request, not on a handshake of the state left, and
  // TRAINERROR flushes every message, so neither keeps one.
  // ---------------------------------------------------------------------------------------------

  logic                        prev_valid_q;
  ltsm_state_e                 prev_state_q;
  logic        [ATTEMPT_W-1:0] prev_attempt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
    end else if (state_change) begin
      prev_valid_q <= req_ans_q && peer_req_q && (state_next != LTSM_RETRAIN) &&
          (state_next != LTSM_TRAINERROR);
    end
  end

  // Datapath registers: the state and attempt left at every transition.
  always_ff @(posedge clk) begin
    if (state_change) begin
      prev_state_q   <= state;
      prev_attempt_q <= attempt;
    end
  end

  assign prev_valid    = prev_valid_q;
  assign prev_state    = prev_state_q;
  assign prev_attempt  = prev_attempt_q;

  assign req_issued    = req_issued_q;
  assign req_answered  = req_ans_q;
  assign peer_req      = peer_req_q;
  assign rsp_pending   = pend_rsp_q;
  assign mreq_issued   = mreq_issued_q;
  assign mreq_answered = mreq_ans_q;
  assign peer_mreq     = peer_mreq_q;
  assign mrsp_pending  = pend_mrsp_q;

  // ---------------------------------------------------------------------------------------------
  // Resend timer (H1): restarted by every issue and resend; runs while a REQ is unanswered. An
  // answer to one module's record does not restart it, so the records still unanswered are resent
  // one resend interval after they were last sent (H5).
  // ---------------------------------------------------------------------------------------------

  logic                            rs_expired;
  logic                            rs_running;
  logic                            rs_start;
  logic [dnb_reg_pkg::LIMIT_W-1:0] rs_count_q;
  logic [dnb_reg_pkg::LIMIT_W-1:0] rs_limit;
  logic                            exhausted;

  assign rs_limit  = (resend_limit == '0) ? dnb_reg_pkg::LIMIT_W'(1) : resend_limit;
  assign exhausted = rs_expired && outstanding && !sbinit && (rs_count_q >= rs_limit);
  assign resend    = rs_expired && outstanding && !exhausted && !state_change;
  assign rs_start  = issue_req || (issue_mreq != '0) || resend;

  dnb_ltsm_timer #(
      .W(dnb_reg_pkg::TIMER_W)
  ) u_resend_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (rs_start && !state_change),
      .value  (resend_timeout),
      .stop   (state_change),
      .expired(rs_expired),
      .running(rs_running)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || state_change) begin
      rs_count_q <= '0;
    end else if (issue_req || (issue_mreq != '0) || answer) begin
      rs_count_q <= '0;
    end else if (resend && (rs_count_q != '1)) begin
      rs_count_q <= rs_count_q + 1'b1;
    end
  end

  // The state machine gives the other causes of a transition priority over this one.
  assign resend_exhausted = exhausted;

  // ---------------------------------------------------------------------------------------------
  // Transmit register
  // ---------------------------------------------------------------------------------------------

  logic    tx_valid_q;
  sb_msg_t tx_msg_q;
  logic    load;

  assign load = !tx_valid_q || tx_ready;

  always_comb begin
    take_notify = 1'b0;
    take_again  = 1'b0;
    take_mrsp   = '0;
    take_rsp    = 1'b0;
    take_mreq   = '0;
    take_req    = 1'b0;
    if (load) begin
      if (pend_notify_q) begin
        take_notify = 1'b1;
      end else if (pend_again_q) begin
        take_again = 1'b1;
      end else if (pend_mrsp_q != '0) begin
        take_mrsp = pend_mrsp_q & ~(pend_mrsp_q - 1'b1);
      end else if (pend_rsp_q) begin
        take_rsp = 1'b1;
      end else if (pend_mreq_q != '0) begin
        take_mreq = pend_mreq_q & ~(pend_mreq_q - 1'b1);
      end else if (pend_req_q) begin
        take_req = 1'b1;
      end
    end
  end

  // Message of the slot taken.
  sb_hdr_t             hdr;
  logic    [     63:0] data;
  logic    [MOD_W-1:0] slot_module;
  logic                take_any;

  assign take_any = take_notify || take_again || take_rsp || take_req || (take_mrsp != '0) ||
      (take_mreq != '0);

  repair_rec_t slot_rec;

  always_comb begin
    slot_module = '0;
    slot_rec    = rec_local[0];
    for (int m = 0; m < NM; m++) begin
      if (take_mrsp[m] || take_mreq[m]) begin
        slot_module = MOD_W'(unsigned'(m));
        slot_rec    = rec_local[m];
      end
    end
  end

  always_comb begin
    hdr           = '0;
    data          = '0;
    hdr.msg_class = SB_CLS_TRAIN;
    hdr.attempt   = attempt;
    hdr.sb_module = msg_module;
    if (take_notify) begin
      hdr.code                     = SB_TRAINERROR_NOTIFY;
      hdr.info[INFO_REASON_LSB+:8] = notify_code;
    end else if (take_again) begin
      // The response of the state left, with its attempt, so that the partner still in that
      // state takes it (d = 0 there).
      hdr.code                      = train_code(prev_state_q, again_kind_q);
      hdr.attempt                   = prev_attempt_q;
      hdr.info[INFO_MOD_LSB+:MOD_W] = is_record_state(prev_state_q) ? again_module_q : '0;
    end else if (take_mrsp != '0) begin
      if (sbinit) begin
        hdr.code      = train_code(LTSM_SBINIT, TK_RSP);
        hdr.sb_module = slot_module;
      end else begin
        hdr.code                      = train_code(state, TK_RESULT_RSP);
        hdr.info[INFO_MOD_LSB+:MOD_W] = is_record_state(state) ? slot_module : '0;
      end
    end else if (take_rsp) begin
      hdr.code = train_code(state, TK_RSP);
    end else if (take_mreq != '0) begin
      if (sbinit) begin
        hdr.code                   = train_code(LTSM_SBINIT, TK_REQ);
        hdr.sb_module              = slot_module;
        hdr.info[INFO_MASK_LSB+:4] = 4'(lock_mask);
      end else if (is_record_state(state)) begin
        hdr.code                      = train_code(state, TK_RESULT_REQ);
        hdr.info[INFO_MOD_LSB+:MOD_W] = slot_module;
        data                          = slot_rec;
      end else begin
        hdr.code = train_code(state, TK_RESULT_REQ);
        hdr.info = result_info;
      end
    end else begin
      hdr.code = train_code(state, TK_REQ);
      hdr.info = req_info;
      data     = req_data;
    end
    hdr.has_data = sb_code_has_data(SB_CLS_TRAIN, hdr.code);
    if (!hdr.has_data) data = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else if (load) begin
      tx_valid_q <= take_any;
    end
  end

  // Datapath register: loaded with each message taken.
  always_ff @(posedge clk) begin
    if (load && take_any) begin
      tx_msg_q.hdr      <= hdr;
      tx_msg_q.data     <= data;
      tx_msg_q.has_data <= hdr.has_data;
    end
  end

  assign tx_valid = tx_valid_q;
  assign tx_msg   = tx_msg_q;

  (* maybe_unused *) logic unused_timer;
  assign unused_timer = rs_running;

endmodule
