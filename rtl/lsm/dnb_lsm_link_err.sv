// dnb_lsm_link_err: link error and retrain requests of the adapter link state manager.
// Function: the LINKERROR row (PHY LINKERROR or RESET, LINK_CMD.LINK_ERROR, a received
//   LM_LINKERROR, the retry engine's link-error escalation, proto_down_req, LINK_EN = 0), the
//   ACTIVE.any row (PHY stall or retrain, the retrain escalation, LINK_CMD.RETRAIN, a received
//   LM_RETRAIN_REQ) and the phases RETRAIN_STOP, RETRAIN, LINKERROR (LM_LINKERROR sent, the hold)
//   and LE_FLUSH. Holds the pulse requests until a phase acts on them (the escalation hold), the
//   RDI RETRAIN request, the reason of LM_LINKERROR, and the error report: every error of the
//   cycle (the link-down cause, a phase's own errors, a stale message) as one report of the
//   lowest code with its first-error context, the others in its further errors.
// Latency: proposals are combinational; requests, the error report and the stale event are
//   registered (t+1).
// Handshakes: none of its own (messages through the LINKMGMT unit).
module dnb_lsm_link_err (
    // Clock and reset
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    // Shared LSM state and this unit's proposal
           dnb_lsm_state_if.err_unit                                       st,
           dnb_lsm_act_if.unit                                             err_act,
    // RDI state, stall request and the transmitter stop
    input  dnb_pkg::rdi_sts_e                                              pl_state_sts,
    input  logic                                                           pl_stall_req,
    input  logic                                                           tx_idle,
    // Requests: LINK_EN and the LINK_CMD pulses (register block), the protocol layer's down
    // request and the retry engine's escalations
    input  logic                                                           link_en,
    input  logic                                                           retrain_req,
    input  logic                                                           link_error_req,
    input  logic                                                           proto_down_req,
    input  logic                                                           escalate_retrain,
    input  logic                                                           escalate_linkerror,
    // PHY status for the error contexts: the partner's data width, the training attempt
    input  logic                     [dnb_reg_pkg::AXI_DATA_W_FIELD_W-1:0] partner_axi_w,
    input  logic                     [   dnb_reg_pkg::ATTEMPT_FIELD_W-1:0] phy_attempt,
    // Stale-message event (one cycle) and error report
    output logic                                                           evt_stale_msg,
    output dnb_reg_pkg::err_report_t                                       err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  logic                         req_retrain_q;  // this die asks the PHY for RETRAIN
  logic                         phy_left_q;  // the PHY has left ACTIVE since the retrain began
  logic                         le_send_q;  // LM_LINKERROR still to send
  logic        [ERR_CODE_W-1:0] le_reason_q;
  // Requests that arrive as pulses and wait for a phase that acts on them
  logic                         sw_retrain_q;
  logic                         sw_linkerror_q;
  logic                         esc_retrain_q;
  logic                         esc_linkerror_q;
  logic                         stale_q;
  err_report_t                  err_q;

  // -------------------------------------------------------------------------------------------
  // Link-down conditions of the LINKERROR row (every phase but RESET.IDLE and LINKERROR)
  // -------------------------------------------------------------------------------------------

  always_comb begin
    st.down        = 1'b0;
    st.down_send   = 1'b1;
    st.down_report = 1'b0;
    st.down_code   = ERR_NONE;
    st.down_pop    = 1'b0;
    if (pl_state_sts == RDI_STS_LINKERROR) begin
      st.down = 1'b1;
    end else if ((pl_state_sts == RDI_STS_RESET) && (st.phase != PH_TRAIN) &&
                 (st.phase != PH_L2_WAKE)) begin
      st.down = 1'b1;
    end else if (sw_linkerror_q) begin
      st.down        = 1'b1;
      st.down_report = 1'b1;
      st.down_code   = ERR_SW_LINKERROR;
    end else if (st.h_linkerror && (st.phase != PH_TRAIN)) begin
      st.down        = 1'b1;
      st.down_send   = 1'b0;
      st.down_report = 1'b1;
      st.down_code   = ERR_PARTNER_LINKERROR;
      st.down_pop    = 1'b1;
    end else if (esc_linkerror_q) begin
      st.down      = 1'b1;
      st.down_code = ERR_ESCALATION;
    end else if (proto_down_req || !link_en) begin
      st.down = 1'b1;
    end
    if ((st.phase == PH_IDLE) || (st.phase == PH_LINKERROR) || (st.phase == PH_LE_FLUSH)) begin
      st.down = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // The ACTIVE.any row: PHY stall or retrain, escalation, software retrain, partner's request
  // -------------------------------------------------------------------------------------------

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
      retrain_go      = st.can_send;
      retrain_req_val = 1'b1;
      retrain_snd     = 1'b1;
      retrain_reason  = ERR_ESCALATION;
    end else if (sw_retrain_q) begin
      retrain_go      = st.can_send;
      retrain_req_val = 1'b1;
      retrain_snd     = 1'b1;
    end else if (st.h_retrain_req) begin
      retrain_go      = 1'b1;
      retrain_req_val = 1'b1;
      retrain_pop     = 1'b1;
    end
  end

  lsm_act_t act_retrain;
  logic     a_req_retrain;

  always_comb begin
    act_retrain   = '0;
    a_req_retrain = 1'b0;
    if (st.active_phase && retrain_go) begin
      act_retrain.go               = 1'b1;
      act_retrain.nxt              = PH_RETRAIN_STOP;
      a_req_retrain                = retrain_req_val;
      act_retrain.pop              = retrain_pop;
      act_retrain.snd              = retrain_snd;
      act_retrain.snd_msg          = lm_idx(LM_RETRAIN_REQ);
      act_retrain.snd_sel          = SD_RETRAIN;
      act_retrain.esc_retrain_done = retrain_snd && esc_retrain_q;
      act_retrain.sw_retrain_done  = retrain_snd && !esc_retrain_q;
    end
    if (st.ph[PH_RETRAIN_STOP] || st.ph[PH_RETRAIN]) begin
      if (st.h_retrain_req) begin
        act_retrain.pop = 1'b1;  // already retraining
      end
      if (st.ph[PH_RETRAIN_STOP] && tx_idle) begin
        act_retrain.go  = 1'b1;
        act_retrain.nxt = PH_RETRAIN;
      end else if (st.ph[PH_RETRAIN] && phy_left_q && (pl_state_sts == RDI_STS_ACTIVE)) begin
        act_retrain.go  = 1'b1;
        act_retrain.nxt = PH_RUN;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // LINKERROR and its flush
  // -------------------------------------------------------------------------------------------

  lsm_act_t act_down;

  always_comb begin
    act_down = '0;
    if (st.ph[PH_LINKERROR]) begin
      if (le_send_q && st.can_send) begin
        act_down.snd     = 1'b1;
        act_down.snd_msg = lm_idx(LM_LINKERROR);
        act_down.snd_sel = SD_LE_REASON;
      end
      if (st.h_linkerror) begin
        act_down.pop = 1'b1;
      end
      if (st.lsm_elapsed &&
          ((pl_state_sts == RDI_STS_RESET) || (pl_state_sts == RDI_STS_LINKERROR))) begin
        act_down.go  = 1'b1;
        act_down.nxt = PH_LE_FLUSH;
      end
    end
    if (st.ph[PH_LE_FLUSH]) begin  // the receive queue is emptied, then RESET.IDLE
      if (!st.head_valid) begin
        act_down.go  = 1'b1;
        act_down.nxt = PH_IDLE;
      end
    end
  end

  assign err_act.act = act_retrain | act_down;

  // -------------------------------------------------------------------------------------------
  // RDI RETRAIN request and LM_LINKERROR
  // -------------------------------------------------------------------------------------------

  logic                  req_retrain_d;
  logic                  phy_left_d;
  logic                  le_send_d;
  logic [ERR_CODE_W-1:0] le_reason_d;

  always_comb begin
    req_retrain_d = req_retrain_q;
    phy_left_d    = phy_left_q || (pl_state_sts != RDI_STS_ACTIVE);
    if (st.enter && (st.phase_d == PH_RETRAIN_STOP)) begin
      req_retrain_d = a_req_retrain;
      phy_left_d    = 1'b0;
    end else if (st.enter && (st.phase_d == PH_RETRAIN) && (st.phase == PH_PM_ENTER)) begin
      req_retrain_d = 1'b0;
      phy_left_d    = 1'b1;
    end
    // The request is answered once the PHY has left ACTIVE.
    if (phy_left_d) begin
      req_retrain_d = 1'b0;
    end
  end

  always_comb begin
    le_send_d   = le_send_q && !st.act.snd;
    le_reason_d = le_reason_q;
    if (st.act.le) begin
      le_send_d   = st.le_send;
      le_reason_d = st.act.le_code;
    end
    if (st.phase == PH_LE_FLUSH) begin
      le_send_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Pulse requests wait for a phase that acts on them, or are dropped where they mean nothing.
  // -------------------------------------------------------------------------------------------

  logic sw_retrain_d;
  logic sw_linkerror_d;
  logic esc_retrain_d;
  logic esc_linkerror_d;
  logic retrain_phase;
  logic down_phase;

  assign retrain_phase = st.active_phase || (st.phase == PH_PM_ENTER) || (st.phase == PH_L1_IDLE) ||
      (st.phase == PH_L2_IDLE);
  assign
      down_phase = (st.phase == PH_IDLE) || (st.phase == PH_LINKERROR) || (st.phase == PH_LE_FLUSH);

  always_comb begin
    sw_retrain_d = retrain_phase && (sw_retrain_q || retrain_req) && !st.act.sw_retrain_done;
    esc_retrain_d = st.active_phase && (esc_retrain_q || escalate_retrain) &&
        !st.act.esc_retrain_done;
    sw_linkerror_d = !down_phase && (sw_linkerror_q || link_error_req) && !st.act.le;
    esc_linkerror_d = !down_phase && (esc_linkerror_q || escalate_linkerror) && !st.act.le;
  end

  // -------------------------------------------------------------------------------------------
  // Error report: the errors of the cycle (the link-down cause, a phase's own link-down error
  // that the LINKERROR row replaced, a phase's further error: one that keeps the link up, or a
  // timeout beside the phase's own error that acts; a stale message) as one report, that of the
  // lowest code, with the others counted in its further errors
  // -------------------------------------------------------------------------------------------

  logic [ERR_CONTEXT_W-1:0] state_ctx;

  assign state_ctx = ERR_CONTEXT_W'(phase_state(st.phase));

  function automatic logic [ERR_CONTEXT_W-1:0] ctx_value(ctx_kind_e kind, logic [LM_IDX_W-1:0] msg);
    case (kind)
      CTX_FMT_PARTNER: return {25'h0, st.partner_formats, 1'b0, st.local_mask};
      CTX_FMT_HEAD: return {25'h0, st.head_param.formats, 1'b0, st.local_mask};
      CTX_PARTNER_LE: return state_ctx | {8'h0, st.head_param[LM_REASON_W-1:0], LM_LINKERROR, 8'h0};
      CTX_WIDTH: return ERR_CONTEXT_W'(partner_axi_w);
      CTX_STATE_MSG: return state_ctx | {16'h0, 8'(msg), 8'h0};
      default: return state_ctx;
    endcase
  endfunction

  // One error as a report of its own (all zero when there is none).
  function automatic err_report_t one_err(logic valid, err_code_e code,
                                          logic [ERR_CONTEXT_W-1:0] err_context);
    err_report_t r;
    r = '0;
    if (valid) begin
      r.valid       = 1'b1;
      r.code        = code;
      r.err_context = err_context;
    end
    return r;
  endfunction

  logic        le_err;
  logic        repl_err;
  err_report_t rep_le;
  err_report_t rep_repl;
  err_report_t rep_perr;
  err_report_t rep_stale;
  err_report_t err_d;

  // The LINKERROR row sets le_report from its own cause; a phase that entered LINKERROR by itself
  // in the same cycle (a timeout, no common format) is in the proposals.
  assign le_err = st.act.le && st.act.le_report;
  assign repl_err = st.down && st.prop.le && st.prop.le_report;

  assign rep_le = one_err(le_err, st.act.le_code, ctx_value(st.act.le_ctx_kind, st.act.le_ctx_msg));
  assign rep_repl = one_err(
      repl_err, st.prop.le_code, ctx_value(st.prop.le_ctx_kind, st.prop.le_ctx_msg)
  );
  assign rep_perr = one_err(
      st.act.perr, st.act.perr_code, ctx_value(st.act.perr_ctx_kind, st.act.perr_ctx_msg)
  );
  assign rep_stale = one_err(
      st.stale_pop, ERR_SB_STALE, {8'h0, st.head_code, phy_attempt, st.head_attempt}
  );

  // Each report carries no further errors yet, so the merges give 1 less than the errors.
  assign err_d = err_merge_low(err_merge_low(rep_le, rep_repl), err_merge_low(rep_perr, rep_stale));

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_retrain_q   <= 1'b0;
      phy_left_q      <= 1'b0;
      le_send_q       <= 1'b0;
      le_reason_q     <= ERR_NONE;
      sw_retrain_q    <= 1'b0;
      sw_linkerror_q  <= 1'b0;
      esc_retrain_q   <= 1'b0;
      esc_linkerror_q <= 1'b0;
      stale_q         <= 1'b0;
      err_q           <= '0;
    end else begin
      req_retrain_q   <= req_retrain_d;
      phy_left_q      <= phy_left_d;
      le_send_q       <= le_send_d;
      le_reason_q     <= le_reason_d;
      sw_retrain_q    <= sw_retrain_d;
      sw_linkerror_q  <= sw_linkerror_d;
      esc_retrain_q   <= esc_retrain_d;
      esc_linkerror_q <= esc_linkerror_d;
      stale_q         <= st.stale_pop;
      err_q           <= err_d;
    end
  end

  assign st.retrain_go     = retrain_go;
  assign st.sw_retrain     = sw_retrain_q;
  assign st.req_retrain    = req_retrain_q;
  assign st.phy_left       = phy_left_q;
  assign st.retrain_reason = retrain_reason;
  assign st.le_reason      = le_reason_q;

  assign evt_stale_msg     = stale_q;
  assign err_report        = err_q;

endmodule
