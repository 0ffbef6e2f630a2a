// dnb_ltsm_fsm_error: the causes of TRAINERROR and the state itself.
//
// Function: ranks the causes of a transition to TRAINERROR, first applicable: lp_state_req =
//   LINKERROR or a partner restart outside the states that take them otherwise (RESET,
//   TRAINERROR, ACTIVE after its stall handshake; SBINIT for the restart), or a quiet exit of the
//   current state (no error report); H1 resends exhausted (ERR_RESEND_EXHAUSTED); the state timer
//   (ERR_TRAIN_TIMEOUT; not in SBINIT once SB_SETTLE started); a local failure of the current
//   state (its code, module and lane). The partner's TRAINERROR_NOTIFY is ranked by
//   dnb_ltsm_fsm_core. At a transition to TRAINERROR it records the state left, holds the code of
//   the TRAINERROR_NOTIFY to send, and forms the first-error report. TRAINERROR exits to RESET
//   when the wait timer (TRAINERROR_HOLD_CYCLES, started by the core at entry) expires.
// Latency: the report and train_error are valid in the cycle of the transition; trainerror_state
//   and notify_code from the next cycle until the next transition to TRAINERROR.
// Handshakes: none.
module dnb_ltsm_fsm_error (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // RDI state request, sideband controller and handshake engine status
    input  dnb_pkg::rdi_req_e              lp_state_req,
    input  logic                           sb_partner_restart,
    input  logic                           resend_exhausted,
    // Handshake engine: code of the TRAINERROR_NOTIFY
    output logic                     [7:0] notify_code,
    // Trainerror report
    output logic                           train_error,
    output dnb_phy_pkg::ltsm_state_e       trainerror_state,
    output dnb_reg_pkg::err_report_t       fail_report,
    // Units of the state machine
           dnb_ltsm_fsm_if.error           fsm
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;

  ltsm_state_e       te_state_q;
  logic        [7:0] notify_code_q;
  logic              lp_linkerror;
  logic              abort;
  logic              timeout;

  assign lp_linkerror = (lp_state_req == RDI_REQ_LINKERROR);

  // lp_state_req = LINKERROR and a partner restart end training and low power at once (ACTIVE
  // handles them after its stall handshake).
  assign abort = ((fsm.state != LTSM_RESET) && (fsm.state != LTSM_TRAINERROR) &&
                  (fsm.state != LTSM_ACTIVE) && lp_linkerror) ||
      ((fsm.state != LTSM_RESET) && (fsm.state != LTSM_SBINIT) && (fsm.state != LTSM_TRAINERROR) &&
       (fsm.state != LTSM_ACTIVE) && sb_partner_restart);
  assign train_error = fsm.change && fsm.to_error;
  assign timeout = fsm.st_expired && !((fsm.state == LTSM_SBINIT) && fsm.settle);

  // Causes of TRAINERROR, first applicable.
  always_comb begin
    fsm.error_base  = 1'b0;
    fsm.report      = 1'b0;
    fsm.report_fail = 1'b0;
    fsm.report_code = dnb_reg_pkg::ERR_NONE;
    if (abort || fsm.exit_sel.quiet) begin
      fsm.error_base = 1'b1;
    end else if (resend_exhausted) begin
      fsm.error_base  = 1'b1;
      fsm.report      = 1'b1;
      fsm.report_code = dnb_reg_pkg::ERR_RESEND_EXHAUSTED;
    end else if (timeout) begin
      fsm.error_base  = 1'b1;
      fsm.report      = 1'b1;
      fsm.report_code = dnb_reg_pkg::ERR_TRAIN_TIMEOUT;
    end else if (fsm.exit_sel.fail) begin
      fsm.error_base  = 1'b1;
      fsm.report      = 1'b1;
      fsm.report_fail = 1'b1;
      fsm.report_code = fsm.exit_sel.fail_code;
    end
  end

  // TRAINERROR: to RESET after the hold.
  always_comb begin
    fsm.error_exit = '0;
    if (fsm.state == LTSM_TRAINERROR) begin
      fsm.error_exit.go       = fsm.wait_expired;
      fsm.error_exit.go_state = LTSM_RESET;
    end
  end

  // The state left and the code of the TRAINERROR_NOTIFY. The notify leaves some cycles after
  // the transition (handshake transmit register), so the code of the transition is held until
  // the next one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      te_state_q <= LTSM_RESET;
    end else if (train_error) begin
      te_state_q <= fsm.state;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && train_error) begin
      notify_code_q <= fsm.report ? fsm.report_code : dnb_reg_pkg::ERR_NONE;
    end
  end

  assign trainerror_state = te_state_q;
  assign notify_code = notify_code_q;

  always_comb begin
    fail_report = '0;
    if (train_error && fsm.report) begin
      fail_report.valid = 1'b1;
      fail_report.code = fsm.report_code;
      fail_report.err_context = {
        6'b0,
        fsm.report_fail ? fsm.exit_sel.fail_module : 2'b0,
        fsm.report_fail ? fsm.exit_sel.fail_lane : 8'b0,
        fsm.attempt,
        3'b0,
        fsm.state
      };
    end
  end

endmodule
