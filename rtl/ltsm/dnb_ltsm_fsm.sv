// dnb_ltsm_fsm: state machine of the link training state machine (LTSM), as five units.
//
// Function: the states and substates of chapter "Link training state machine" with their entry
//   actions, local conditions, exits and timeouts, in units by state group joined by
//   dnb_ltsm_fsm_if: dnb_ltsm_fsm_core (state register, next state, training attempt, retrain
//   path, state and wait timers, effects of a transition, fields of the main REQ),
//   dnb_ltsm_fsm_init (RESET, SBINIT, MBINIT.PARAM .. REPAIRMB), dnb_ltsm_fsm_train (MBTRAIN
//   substates, AFE rate and PLL relock), dnb_ltsm_fsm_link (RETRAIN, LINKINIT, ACTIVE with its
//   stall and PM handshakes, L1, L2) and dnb_ltsm_fsm_error (the causes of TRAINERROR, the state
//   and its report). A transition that is not caused by a message pop (hold) blocks the pop of
//   that cycle, so a message is always judged in the state that takes it. The outputs to the
//   logical PHY, the AFE and the RDI are in dnb_ltsm_drive.
// Latency: a transition takes effect at the next clock edge; entry marks the first cycle.
// Handshakes: none of its own; RDI stall handshake (pl_stall_req held until lp_stall_ack).
module dnb_ltsm_fsm #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // Register block
    input  logic                                                     link_en,
    input  logic                                                     retrain_req,
    input  logic                        [  dnb_reg_pkg::TIMER_W-1:0] sbinit_timeout,
    input  logic                        [  dnb_reg_pkg::TIMER_W-1:0] mbinit_timeout,
    input  logic                        [  dnb_reg_pkg::TIMER_W-1:0] mbtrain_timeout,
    input  logic                        [  dnb_reg_pkg::TIMER_W-1:0] linkinit_timeout,
    input  logic                        [  dnb_reg_pkg::TIMER_W-1:0] pll_relock,
    // RDI state requests
    input  dnb_pkg::rdi_req_e                                        lp_state_req,
    input  logic                                                     lp_stall_ack,
    // Sideband controller status
    input  logic                        [       CFG.num_modules-1:0] sb_rx_locked,
    input  logic                        [       CFG.num_modules-1:0] sb_tx_align_done,
    input  logic                                                     sb_partner_restart,
    // AFE status (synchronized)
    input  logic                                                     pll_lock,
    input  logic                        [       CFG.num_modules-1:0] rx_clk_lock,
    // Logical PHY status
    input  dnb_phy_pkg::train_pattern_e                              tx_pattern_cur,
    input  logic                                                     tx_align_wrap,
    input  logic                                                     align_done,
    input  logic                                                     rx_scr_sync,
    // State
    output dnb_phy_pkg::ltsm_state_e                                 state,
    output dnb_phy_pkg::ltsm_state_e                                 state_next,
    output logic                                                     state_change,
    output logic                                                     entry,
    output logic                        [dnb_phy_pkg::ATTEMPT_W-1:0] attempt,
    output logic                                                     retrain_path_next,
    output dnb_ltsm_pkg::act_phase_e                                 act_phase_next,
    output logic                                                     prbs_next,
    output logic                                                     flush,
    // Received messages
    input  logic                                                     rx_valid,
    input  logic                                                     act,
    input  logic                        [                       2:0] act_kind,
    input  logic                        [  dnb_ltsm_pkg::INFO_W-1:0] act_info,
    input  logic                        [dnb_phy_pkg::ATTEMPT_W-1:0] act_attempt,
    input  logic                                                     notify,
    input  logic                                                     leave_retrain,
    input  logic                                                     leave_param,
    output logic                                                     hold,
    // Handshake engine
    input  logic                                                     req_issued,
    input  logic                                                     req_answered,
    input  logic                                                     peer_req,
    input  logic                                                     rsp_pending,
    input  logic                        [       CFG.num_modules-1:0] mreq_issued,
    input  logic                        [       CFG.num_modules-1:0] mreq_answered,
    input  logic                        [       CFG.num_modules-1:0] peer_mreq,
    input  logic                        [       CFG.num_modules-1:0] mrsp_pending,
    input  logic                                                     resend_exhausted,
    output logic                                                     issue_req,
    output logic                        [       CFG.num_modules-1:0] issue_mreq,
    output logic                                                     issue_notify,
    output logic                        [                       7:0] notify_code,
    output logic                        [  dnb_ltsm_pkg::INFO_W-1:0] req_info,
    output logic                        [  dnb_ltsm_pkg::INFO_W-1:0] result_info,
    // Negotiation
    output logic                                                     neg_sample,
    output logic                                                     neg_clear,
    output logic                                                     neg_compute,
    input  logic                                                     neg_done,
    input  logic                                                     neg_ok,
    input  dnb_pkg::rate_e                                           rate_target,
    input  dnb_pkg::width_e                                          base_width,
    input  logic                        [  dnb_ltsm_pkg::LCNT_W-1:0] peer_phys_lanes,
    // Results
    output logic                                                     start_compare,
    output logic                                                     peer_result,
    input  logic                                                     result_ready,
    input  logic                        [                       3:0] local_mask_a,
    input  logic                        [                       3:0] local_mask_b,
    input  logic                        [                       3:0] peer_mask_a,
    input  logic                        [                       3:0] peer_mask_b,
    input  dnb_phy_pkg::verdict_e                                    link_verdict,
    input  logic                        [   dnb_ltsm_pkg::MOD_W-1:0] worst_module,
    input  logic                        [                       3:0] worst_count,
    output logic                                                     f_clear,
    output logic                                                     f_save,
    output logic                                                     f_restore,
    // Lane map
    output logic                                                     map_clear,
    output logic                                                     map_set_base,
    output logic                                                     map_apply,
    output logic                                                     map_restore,
    output dnb_pkg::width_e                                          apply_width,
    input  logic                                                     map_ready,
    input  dnb_pkg::width_e                                          width,
    input  logic                        [       CFG.num_modules-1:0] module_active,
    input  logic                        [       CFG.num_modules-1:0] lock_mask,
    input  logic                                                     lock_wait_over,
    // Rate, relock and sideband module state
    output dnb_pkg::rate_e                                           afe_rate,
    output logic                                                     afe_pll_relock_req,
    output logic                        [       CFG.num_modules-1:0] sb_module_up,
    output logic                                                     sb_up,
    // Trainerror report
    output logic                                                     train_error,
    output dnb_phy_pkg::ltsm_state_e                                 trainerror_state,
    output dnb_reg_pkg::err_report_t                                 fail_report
);

  localparam int NM = CFG.num_modules;

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_fsm: num_modules outside 1..4");
  end

  dnb_ltsm_fsm_if #(.NM(NM)) fsm_if ();

  dnb_ltsm_fsm_core #(
      .CFG(CFG)
  ) u_core (
      .clk              (clk),
      .rst_n            (rst_n),
      .sbinit_timeout   (sbinit_timeout),
      .mbinit_timeout   (mbinit_timeout),
      .mbtrain_timeout  (mbtrain_timeout),
      .linkinit_timeout (linkinit_timeout),
      .rx_clk_lock      (rx_clk_lock),
      .state            (state),
      .state_next       (state_next),
      .state_change     (state_change),
      .entry            (entry),
      .attempt          (attempt),
      .retrain_path_next(retrain_path_next),
      .act              (act),
      .act_kind         (act_kind),
      .act_info         (act_info),
      .notify           (notify),
      .hold             (hold),
      .req_answered     (req_answered),
      .peer_req         (peer_req),
      .rsp_pending      (rsp_pending),
      .mreq_answered    (mreq_answered),
      .peer_mreq        (peer_mreq),
      .mrsp_pending     (mrsp_pending),
      .issue_req        (issue_req),
      .issue_mreq       (issue_mreq),
      .issue_notify     (issue_notify),
      .req_info         (req_info),
      .result_info      (result_info),
      .neg_sample       (neg_sample),
      .neg_clear        (neg_clear),
      .neg_compute      (neg_compute),
      .base_width       (base_width),
      .peer_phys_lanes  (peer_phys_lanes),
      .start_compare    (start_compare),
      .peer_result      (peer_result),
      .local_mask_a     (local_mask_a),
      .local_mask_b     (local_mask_b),
      .link_verdict     (link_verdict),
      .f_clear          (f_clear),
      .f_save           (f_save),
      .f_restore        (f_restore),
      .map_clear        (map_clear),
      .map_set_base     (map_set_base),
      .map_apply        (map_apply),
      .map_restore      (map_restore),
      .apply_width      (apply_width),
      .width            (width),
      .module_active    (module_active),
      .lock_mask        (lock_mask),
      .lock_wait_over   (lock_wait_over),
      .fsm              (fsm_if.core)
  );

  dnb_ltsm_fsm_init #(
      .CFG(CFG)
  ) u_init (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_en         (link_en),
      .lp_state_req    (lp_state_req),
      .sb_rx_locked    (sb_rx_locked),
      .sb_tx_align_done(sb_tx_align_done),
      .pll_lock        (pll_lock),
      .tx_pattern_cur  (tx_pattern_cur),
      .rx_valid        (rx_valid),
      .act             (act),
      .act_kind        (act_kind),
      .act_attempt     (act_attempt),
      .flush           (flush),
      .req_issued      (req_issued),
      .mreq_issued     (mreq_issued),
      .mreq_answered   (mreq_answered),
      .peer_mreq       (peer_mreq),
      .mrsp_pending    (mrsp_pending),
      .neg_done        (neg_done),
      .neg_ok          (neg_ok),
      .result_ready    (result_ready),
      .map_ready       (map_ready),
      .local_mask_a    (local_mask_a),
      .local_mask_b    (local_mask_b),
      .peer_mask_a     (peer_mask_a),
      .peer_mask_b     (peer_mask_b),
      .link_verdict    (link_verdict),
      .worst_module    (worst_module),
      .worst_count     (worst_count),
      .sb_module_up    (sb_module_up),
      .sb_up           (sb_up),
      .fsm             (fsm_if.init)
  );

  dnb_ltsm_fsm_train #(
      .CFG(CFG)
  ) u_train (
      .clk               (clk),
      .rst_n             (rst_n),
      .pll_relock        (pll_relock),
      .pll_lock          (pll_lock),
      .tx_pattern_cur    (tx_pattern_cur),
      .tx_align_wrap     (tx_align_wrap),
      .prbs_next         (prbs_next),
      .req_issued        (req_issued),
      .req_answered      (req_answered),
      .mreq_issued       (mreq_issued),
      .rate_target       (rate_target),
      .result_ready      (result_ready),
      .map_ready         (map_ready),
      .link_verdict      (link_verdict),
      .worst_module      (worst_module),
      .worst_count       (worst_count),
      .afe_rate          (afe_rate),
      .afe_pll_relock_req(afe_pll_relock_req),
      .fsm               (fsm_if.train)
  );

  dnb_ltsm_fsm_link u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .retrain_req       (retrain_req),
      .lp_state_req      (lp_state_req),
      .lp_stall_ack      (lp_stall_ack),
      .sb_partner_restart(sb_partner_restart),
      .align_done        (align_done),
      .rx_scr_sync       (rx_scr_sync),
      .leave_retrain     (leave_retrain),
      .leave_param       (leave_param),
      .act_phase_next    (act_phase_next),
      .fsm               (fsm_if.link)
  );

  dnb_ltsm_fsm_error u_error (
      .clk               (clk),
      .rst_n             (rst_n),
      .lp_state_req      (lp_state_req),
      .sb_partner_restart(sb_partner_restart),
      .resend_exhausted  (resend_exhausted),
      .notify_code       (notify_code),
      .train_error       (train_error),
      .trainerror_state  (trainerror_state),
      .fail_report       (fail_report),
      .fsm               (fsm_if.error)
  );

endmodule
