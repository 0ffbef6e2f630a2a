// dnb_adapter_lsm: adapter link state manager (chapter "Die-to-die adapter", LSM transition table,
//   sideband message acceptance, parameter exchange, PM entry ordering and abort, lost PM
//   acknowledge, link status bundle).
// Function: wrapper of the LSM's units, which share dnb_lsm_state_if and each propose the actions
//   of the phases they own (dnb_lsm_act_if): dnb_lsm_phase (phase register, transitions with the
//   LINKERROR row, timers, controls of the retry engine, gearboxes and RDI state request),
//   dnb_lsm_msg (LINKMGMT client: one message held for the sideband at a time, the head of the
//   receive queue acted on, left waiting or discarded as stale by the phase), dnb_lsm_px
//   (parameter exchange, active handshake, link status bundle), dnb_lsm_pm (PM handshake, PM
//   entry with the resend of a lost LM_PM_ACK, L1 and L2) and dnb_lsm_link_err (link error and
//   retrain requests, error report). Holds the RDI stall acknowledge. PM requests and acks leave
//   only with the retry buffer empty and every received flit acknowledged.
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
    output logic                                                             fec,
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
    input  logic                                                             fec_req,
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
    output logic                                                             evt_pm_resend,
    output dnb_reg_pkg::err_report_t                                         err_report
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_adapter_lsm: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (!LM_CODES_FIT) begin : g_bad_lm_code
    $error("dnb_adapter_lsm: a LINKMGMT code does not fit in LM_IDX_W bits");
  end

  // Shared state of the units and the proposal of each unit for the current cycle
  dnb_lsm_state_if st ();
  dnb_lsm_act_if px_act ();
  dnb_lsm_act_if pm_act ();
  dnb_lsm_act_if err_act ();

  // -------------------------------------------------------------------------------------------
  // Phase register, transitions, timers and the controls decoded from the phase
  // -------------------------------------------------------------------------------------------

  dnb_lsm_phase u_phase (
      .clk           (clk),
      .rst_n         (rst_n),
      .st            (st),
      .px_act        (px_act),
      .pm_act        (pm_act),
      .err_act       (err_act),
      .pl_state_sts  (pl_state_sts),
      .fdi_lp_valid  (fdi_lp_valid),
      .lsm_timeout   (lsm_timeout),
      .resend_timeout(resend_timeout),
      .resend_limit  (resend_limit),
      .tx_open       (tx_open),
      .link_active   (link_active),
      .tx_hold       (tx_hold),
      .link_reset    (link_reset),
      .rx_run        (rx_run),
      .lp_state_req  (lp_state_req)
  );

  // -------------------------------------------------------------------------------------------
  // LINKMGMT messages: receive head, acceptance, transmit register
  // -------------------------------------------------------------------------------------------

  dnb_lsm_msg u_msg (
      .clk    (clk),
      .rst_n  (rst_n),
      .sb     (sb),
      .st     (st),
      .attempt(phy_attempt)
  );

  // -------------------------------------------------------------------------------------------
  // Parameter exchange, active handshake and the link status bundle
  // -------------------------------------------------------------------------------------------

  dnb_lsm_px #(
      .CFG(CFG)
  ) u_px (
      .clk            (clk),
      .rst_n          (rst_n),
      .st             (st),
      .px_act         (px_act),
      .pl_state_sts   (pl_state_sts),
      .mb_rx_valid    (mb_rx_valid),
      .mb_rx_frame_err(mb_rx_frame_err),
      .link_en        (link_ctrl.link_en),
      .format_mask    (link_ctrl.format_mask),
      .local_stack_id (link_ctrl.local_stack_id),
      .fec_req        (fec_req),
      .phy_partner    (phy_partner),
      .link           (link),
      .flit_fmt       (flit_fmt),
      .fec            (fec),
      .gran_code      (gran_code),
      .status         (status)
  );

  // -------------------------------------------------------------------------------------------
  // Power-management handshake
  // -------------------------------------------------------------------------------------------

  dnb_lsm_pm u_pm (
      .clk          (clk),
      .rst_n        (rst_n),
      .st           (st),
      .pm_act       (pm_act),
      .pl_state_sts (pl_state_sts),
      .tx_idle      (tx_idle),
      .fdi_lp_valid (fdi_lp_valid),
      .retry_empty  (retry_empty),
      .rx_all_acked (rx_all_acked),
      .pm_ctrl      (link_ctrl.pm_req),
      .evt_pm_entry (evt_pm_entry),
      .evt_pm_exit  (evt_pm_exit),
      .evt_pm_abort (evt_pm_abort),
      .evt_pm_resend(evt_pm_resend)
  );

  // -------------------------------------------------------------------------------------------
  // Link error and retrain requests, error report
  // -------------------------------------------------------------------------------------------

  dnb_lsm_link_err u_link_err (
      .clk               (clk),
      .rst_n             (rst_n),
      .st                (st),
      .err_act           (err_act),
      .pl_state_sts      (pl_state_sts),
      .pl_stall_req      (pl_stall_req),
      .tx_idle           (tx_idle),
      .link_en           (link_ctrl.link_en),
      .retrain_req       (link_ctrl.retrain_req),
      .link_error_req    (link_ctrl.link_error_req),
      .proto_down_req    (link.proto_down_req),
      .escalate_retrain  (escalate_retrain),
      .escalate_linkerror(escalate_linkerror),
      .partner_axi_w     (phy_partner.axi_data_w),
      .phy_attempt       (phy_attempt),
      .evt_stale_msg     (evt_stale_msg),
      .err_report        (err_report)
  );

  // The RDI stall acknowledge: registered, only while pl_stall_req is high and the transmitter
  // is stopped at a flit boundary.
  logic stall_ack_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_ack_q <= 1'b0;
    end else begin
      stall_ack_q <= pl_stall_req && tx_idle && !tx_open;
    end
  end

  assign lp_stall_ack = stall_ack_q;

endmodule
