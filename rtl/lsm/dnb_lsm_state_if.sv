// dnb_lsm_state_if: state shared by the units of the adapter link state manager (lclk).
// The phase unit publishes the phase register, its one-hot decode, the next phase, the units'
// proposals and the final actions of the cycle (the proposals with the LINKERROR row applied),
// the timer expiries and the controls decoded from the phase; the LINKMGMT unit publishes the
// head of the receive queue and the transmit register's state; the parameter-exchange, PM and
// link-error units publish the registers the others read. Modports: one per unit (phase_unit,
// msg_unit, px_unit, pm_unit, err_unit), each driving its own signals; every signal has exactly
// one driving modport.
interface dnb_lsm_state_if;
  import dnb_lsm_pkg::*;

  // Phase unit
  lsm_phase_e phase;  // phase register
  logic [NUM_PHASES-1:0] ph;  // one-hot decode (illegal: LINKERROR)
  lsm_phase_e phase_d;  // next phase
  logic enter;  // phase_d differs from phase
  // go, nxt and resend of the final actions are used inside the phase unit only; of the
  // proposals, only the link-down report is read (the one the LINKERROR row replaces).
  /* verilator lint_off UNUSEDSIGNAL */
  lsm_act_t act;  // final actions of the cycle
  lsm_act_t prop;  // the units' proposals, before the LINKERROR row
  /* verilator lint_on UNUSEDSIGNAL */
  logic le_send;  // LM_LINKERROR to be sent (act.le)
  logic active_phase;  // RUN and the PM_* phases
  logic link_reset;  // retry state cleared
  logic resend_left;  // resends below the limit
  logic lsm_expired;  // handshake timer expired
  logic lsm_elapsed;  // LINKERROR hold passed
  logic resend_expired;  // resend timer expired
  logic idle_reached;  // PM_IDLE_CYCLES idle in RUN
  // tx_hold, lp_state_req and snd_code are published for the bound PM checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic tx_hold;  // no new FDI beat is taken
  dnb_pkg::rdi_req_e lp_state_req;  // RDI state request
  /* verilator lint_on UNUSEDSIGNAL */
  // LINKMGMT unit: head of the receive queue (h_*: acted on in this phase) and transmit state
  logic head_valid;
  logic [7:0] head_code;
  logic [7:0] head_attempt;
  lm_param_t head_param;  // data, 0 without
  dnb_reg_pkg::pm_req_e head_pm;  // state of LM_PM_REQ/ACK at the head
  logic h_param_req;
  logic h_param_rsp;
  logic h_active_req;
  logic h_active_rsp;
  logic h_pm_req;
  logic h_pm_ack;
  logic h_pm_nak;
  logic h_wake_req;
  logic h_wake_rsp;
  logic h_retrain_req;
  logic h_linkerror;
  logic w_active_req;  // LM_ACTIVE_REQ waits at head
  logic stale_pop;  // the head is discarded as stale
  logic can_send;  // transmit register free
  /* verilator lint_off UNUSEDSIGNAL */
  logic [7:0] snd_code;  // code of the message sent
  /* verilator lint_on UNUSEDSIGNAL */
  // Parameter-exchange unit
  logic late_rsp;  // up on an implied LM_ACTIVE_RSP
  lm_param_t offer_data;  // own LM_PARAM_REQ data
  logic [dnb_pkg::FMT_MASK_W-1:0] head_sel;  // selection for the head's REQ
  dnb_pkg::flit_fmt_e sel_fmt;  // format fixed at RESET.ACTIVATE
  logic [dnb_pkg::FMT_MASK_W-1:0] partner_formats;
  logic [dnb_pkg::FMT_MASK_W-1:0] local_mask;
  // PM unit
  dnb_reg_pkg::pm_req_e pm_own;  // state this die asked for
  dnb_reg_pkg::pm_req_e pm_state;  // agreed state
  logic pm_stopped;  // PM_ENTER: transmitter stopped
  // Link-error and retrain unit
  logic retrain_go;  // ACTIVE.any row applies
  logic sw_retrain;  // LINK_CMD.RETRAIN held
  logic req_retrain;  // RDI RETRAIN requested
  logic phy_left;  // PHY left ACTIVE in RETRAIN
  logic [7:0] retrain_reason;  // of LM_RETRAIN_REQ
  logic [dnb_reg_pkg::ERR_CODE_W-1:0] le_reason;  // of LM_LINKERROR
  logic down;  // the LINKERROR row applies
  logic down_send;  // LM_LINKERROR sent (not received)
  logic down_report;  // down_code reported
  dnb_reg_pkg::err_code_e down_code;
  logic down_pop;  // received LM_LINKERROR popped

  modport phase_unit(
      output phase,
      output ph,
      output phase_d,
      output enter,
      output act,
      output prop,
      output le_send,
      output active_phase,
      output link_reset,
      output resend_left,
      output lsm_expired,
      output lsm_elapsed,
      output resend_expired,
      output idle_reached,
      output tx_hold,
      output lp_state_req,
      input pm_state,
      input pm_stopped,
      input req_retrain,
      input phy_left,
      input down,
      input down_send,
      input down_report,
      input down_code,
      input down_pop
  );
  modport msg_unit(
      output head_valid,
      output head_code,
      output head_attempt,
      output head_param,
      output head_pm,
      output h_param_req,
      output h_param_rsp,
      output h_active_req,
      output h_active_rsp,
      output h_pm_req,
      output h_pm_ack,
      output h_pm_nak,
      output h_wake_req,
      output h_wake_rsp,
      output h_retrain_req,
      output h_linkerror,
      output w_active_req,
      output stale_pop,
      output can_send,
      output snd_code,
      input phase,
      input act,
      input late_rsp,
      input offer_data,
      input head_sel,
      input sel_fmt,
      input pm_own,
      input pm_state,
      input retrain_reason,
      input le_reason
  );
  modport px_unit(
      output late_rsp,
      output offer_data,
      output head_sel,
      output sel_fmt,
      output partner_formats,
      output local_mask,
      input phase,
      input ph,
      input phase_d,
      input enter,
      input act,
      input link_reset,
      input lsm_expired,
      input resend_expired,
      input resend_left,
      input head_valid,
      input head_param,
      input h_param_req,
      input h_param_rsp,
      input h_active_req,
      input h_active_rsp,
      input h_wake_req,
      input h_wake_rsp,
      input h_linkerror,
      input w_active_req,
      input can_send
  );
  modport pm_unit(
      output pm_own,
      output pm_state,
      output pm_stopped,
      input phase,
      input ph,
      input phase_d,
      input enter,
      input act,
      input lsm_expired,
      input resend_expired,
      input resend_left,
      input idle_reached,
      input tx_hold,
      input lp_state_req,
      input head_code,
      input head_pm,
      input h_param_req,
      input h_pm_req,
      input h_pm_ack,
      input h_pm_nak,
      input h_wake_req,
      input h_wake_rsp,
      input h_active_rsp,
      input snd_code,
      input can_send,
      input retrain_go,
      input sw_retrain
  );
  modport err_unit(
      output retrain_go,
      output sw_retrain,
      output req_retrain,
      output phy_left,
      output retrain_reason,
      output le_reason,
      output down,
      output down_send,
      output down_report,
      output down_code,
      output down_pop,
      input phase,
      input ph,
      input phase_d,
      input enter,
      input act,
      input prop,
      input le_send,
      input active_phase,
      input lsm_elapsed,
      input head_valid,
      input head_code,
      input head_attempt,
      input head_param,
      input h_retrain_req,
      input h_linkerror,
      input stale_pop,
      input can_send,
      input partner_formats,
      input local_mask
  );
endinterface
