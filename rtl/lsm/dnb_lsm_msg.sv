// dnb_lsm_msg: LINKMGMT message handling of the adapter link state manager.
// Function: the sideband client (dnb_lsm_sb: head of the receive queue with its acceptance in
//   the current phase, stale and flush pops, one-entry transmit register) and the decode of the
//   head for the units (one flag per message acted on in this phase, the power state of an
//   LM_PM_REQ or LM_PM_ACK); forms the code and the 64-bit data of the message the final actions
//   send from the small codes the units chose (snd_msg, snd_sel).
// Latency: a send decided in cycle t is offered on the sideband in t+1.
// Handshakes: dnb_sb_msg_if valid/ready both ways (through dnb_lsm_sb).
module dnb_lsm_msg (
    // Clock and reset
    input logic                                                        clk,
    input logic                                                        rst_n,
    // LINKMGMT sideband class
          dnb_sb_msg_if.client                                         sb,
    // Shared LSM state (this unit drives the head decode and the transmit state)
          dnb_lsm_state_if.msg_unit                                    st,
    // Training attempt, written into every header
    input logic                     [dnb_reg_pkg::ATTEMPT_FIELD_W-1:0] attempt
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_pkg::*;

  logic             head_act;
  logic      [ 7:0] head_code;
  lm_param_t        head_param;
  logic      [ 7:0] snd_code;
  logic      [63:0] snd_data;

  dnb_lsm_sb u_sb (
      .clk         (clk),
      .rst_n       (rst_n),
      .sb          (sb),
      .phase       (st.phase),
      .late_rsp    (st.late_rsp),
      .head_act    (head_act),
      .head_valid  (st.head_valid),
      .head_code   (head_code),
      .head_attempt(st.head_attempt),
      .head_data   (head_param),
      .act_pop     (st.act.pop),
      .stale_pop   (st.stale_pop),
      .snd         (st.act.snd),
      .snd_code    (snd_code),
      .snd_data    (snd_data),
      .attempt     (attempt),
      .flush       (st.phase == PH_LE_FLUSH),
      .can_send    (st.can_send)
  );

  // -------------------------------------------------------------------------------------------
  // Head of the receive queue
  // -------------------------------------------------------------------------------------------

  assign st.head_code     = head_code;
  assign st.head_param    = head_param;
  assign st.head_pm       = (head_param[LM_PM_STATE_W-1:0] == PM_REQ_L2) ? PM_REQ_L2 : PM_REQ_L1;
  assign st.h_param_req   = head_act && (head_code == LM_PARAM_REQ);
  assign st.h_param_rsp   = head_act && (head_code == LM_PARAM_RSP);
  assign st.h_active_req  = head_act && (head_code == LM_ACTIVE_REQ);
  assign st.h_active_rsp  = head_act && (head_code == LM_ACTIVE_RSP);
  assign st.h_pm_req      = head_act && (head_code == LM_PM_REQ);
  assign st.h_pm_ack      = head_act && (head_code == LM_PM_ACK);
  assign st.h_pm_nak      = head_act && (head_code == LM_PM_NAK);
  assign st.h_wake_req    = head_act && (head_code == LM_WAKE_REQ);
  assign st.h_wake_rsp    = head_act && (head_code == LM_WAKE_RSP);
  assign st.h_retrain_req = head_act && (head_code == LM_RETRAIN_REQ);
  assign st.h_linkerror   = head_act && (head_code == LM_LINKERROR);
  // An LM_ACTIVE_REQ waiting at the head in RESET.PARAM.
  assign st.w_active_req  = st.head_valid && (head_code == LM_ACTIVE_REQ);

  // -------------------------------------------------------------------------------------------
  // Message sent: code and data from the small codes of the actions
  // -------------------------------------------------------------------------------------------

  assign snd_code         = 8'(st.act.snd_msg);
  assign st.snd_code      = snd_code;

  always_comb begin
    snd_data = '0;
    case (st.act.snd_sel)
      SD_OFFER:     snd_data = st.offer_data;
      SD_OFFER_SEL: begin
        snd_data                 = st.offer_data;
        snd_data[FMT_MASK_W-1:0] = st.head_sel;
      end
      SD_OFFER_FMT: begin
        snd_data                 = st.offer_data;
        snd_data[FMT_MASK_W-1:0] = fmt_mask(st.sel_fmt);
      end
      SD_PM_OWN:    snd_data = 64'(st.pm_own);
      SD_PM_AGREE:  snd_data = 64'(pm_agree(st.pm_own, st.head_pm));
      SD_PM_STATE:  snd_data = 64'(st.pm_state);
      SD_PM_HEAD:   snd_data = 64'(st.head_pm);
      SD_PM_ABORT:  snd_data = 64'(1) << LM_PM_NAK_ABORT_BIT;
      SD_RETRAIN:   snd_data = 64'(st.retrain_reason);
      SD_LE_REASON: snd_data = 64'(st.le_reason);
      SD_NONE:      snd_data = '0;
      default:      snd_data = '0;
    endcase
  end

endmodule
