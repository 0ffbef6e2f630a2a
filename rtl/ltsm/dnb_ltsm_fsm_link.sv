// dnb_ltsm_fsm_link: link init, active, retrain and low-power states of the link training state
// machine.
//
// Function: RETRAIN (to DATATRAIN when its handshake is complete and every active module's
//   forwarded clock is locked, or some of them after the lock wait of the module failover),
//   LINKINIT (checks of the partner's rate, lanes and module mask, receive scrambler sync), ACTIVE
//   with its phases (run; the stall handshake with the adapter; the PM handshake) and the causes of
//   leaving it, first applicable and never lowered: link error (lp_state_req = LINKERROR or a
//   partner restart; TRAINERROR without a report), retrain (the adapter's RETRAIN request once
//   withdrawn in ACTIVE, the partner's RETRAIN_REQ, LINK_CMD.RETRAIN, align_done falling), PM (L1
//   or L2 request; L2 when both dies asked for it), and the exits of L1 (to RETRAIN) and L2 (to
//   MBINIT.PARAM). It keeps the RETRAIN_REQ reason. It returns the local exit and the requests of
//   its states (0 outside them).
// Latency: exits are combinational on the state and the registered phase and cause.
// Handshakes: RDI stall handshake (pl_stall_req, driven from act_phase_next by dnb_ltsm_drive,
//   held until lp_stall_ack).
module dnb_ltsm_fsm_link (
    // Clock and reset
    input  logic                     clk,
    input  logic                     rst_n,
    // Register block
    input  logic                     retrain_req,
    // RDI state requests
    input  dnb_pkg::rdi_req_e        lp_state_req,
    input  logic                     lp_stall_ack,
    // Sideband controller status
    input  logic                     sb_partner_restart,
    // Logical PHY status
    input  logic                     align_done,
    input  logic                     rx_scr_sync,
    // Received messages: the partner's RETRAIN_REQ (ACTIVE, L1) and PARAM_REQ (L2) of d = 1
    input  logic                     leave_retrain,
    input  logic                     leave_param,
    // ACTIVE phase after the next edge
    output dnb_ltsm_pkg::act_phase_e act_phase_next,
    // Units of the state machine
           dnb_ltsm_fsm_if.link      fsm
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  act_phase_e         phase_q;
  leave_cause_e       cause_q;
  logic               own_l2_q;
  logic               align_done_q;
  logic         [7:0] reason_q;
  // lp_state_req is held until pl_state_sts answers, so the RETRAIN request of the retrain that
  // just ended is still seen in the first cycles of ACTIVE: a RETRAIN request counts only after the
  // adapter has withdrawn it once in ACTIVE (retrain_armed_q).
  logic               retrain_armed_q;

  // ---------------------------------------------------------------------------------------------
  // ACTIVE: causes of leaving, first applicable
  // ---------------------------------------------------------------------------------------------

  leave_cause_e       cause_now;
  leave_cause_e       cause_eff;
  logic               align_lost;

  assign align_lost = (fsm.state == LTSM_ACTIVE) && align_done_q && !align_done;

  always_comb begin
    if ((lp_state_req == RDI_REQ_LINKERROR) || sb_partner_restart) cause_now = CAUSE_LINKERROR;
    else if (((lp_state_req == RDI_REQ_RETRAIN) && retrain_armed_q) || leave_retrain ||
             retrain_req || align_lost)
      cause_now = CAUSE_RETRAIN;
    else if ((lp_state_req == RDI_REQ_L1) || (lp_state_req == RDI_REQ_L2)) cause_now = CAUSE_PM;
    else cause_now = CAUSE_NONE;
    cause_eff = (cause_now > cause_q) ? cause_now : cause_q;
  end

  // ---------------------------------------------------------------------------------------------
  // ACTIVE phases
  // ---------------------------------------------------------------------------------------------

  act_phase_e   phase_d;
  leave_cause_e cause_d;
  logic         stall_start;
  logic         pm_issue;
  logic         act_go;
  ltsm_state_e  act_go_state;
  logic         act_abort;

  always_comb begin
    phase_d      = phase_q;
    cause_d      = cause_q;
    stall_start  = 1'b0;
    pm_issue     = 1'b0;
    act_go       = 1'b0;
    act_go_state = LTSM_RETRAIN;
    act_abort    = 1'b0;
    if (fsm.state == LTSM_ACTIVE) begin
      case (phase_q)
        ACT_RUN: begin
          if (cause_now != CAUSE_NONE) begin
            phase_d     = ACT_STALL;
            cause_d     = cause_now;
            stall_start = 1'b1;
          end
        end
        ACT_STALL: begin
          cause_d = cause_eff;
          if (lp_stall_ack) begin
            if (cause_eff == CAUSE_LINKERROR) begin
              act_abort = 1'b1;
            end else if (cause_eff == CAUSE_RETRAIN) begin
              act_go = 1'b1;
            end else begin
              phase_d  = ACT_PM;
              pm_issue = 1'b1;
            end
          end
        end
        ACT_PM: begin
          cause_d = cause_eff;
          if (cause_eff == CAUSE_LINKERROR) begin
            act_abort = 1'b1;
          end else if (cause_eff == CAUSE_RETRAIN) begin
            act_go = 1'b1;
          end else if (fsm.main_done) begin
            act_go       = 1'b1;
            act_go_state = (own_l2_q && fsm.peer_info[INFO_PM_LSB]) ? LTSM_L2 : LTSM_L1;
          end
        end
        default: ;
      endcase
    end
  end

  assign fsm.stall_start = stall_start;

  // ---------------------------------------------------------------------------------------------
  // Requests issued in the current state
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    fsm.link_issue_req = 1'b0;
    case (fsm.state)
      LTSM_RETRAIN, LTSM_LINKINIT: fsm.link_issue_req = fsm.entry;
      LTSM_ACTIVE: fsm.link_issue_req = pm_issue;
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK,
          LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB,
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN, LTSM_MBTRAIN_REPAIR,
          LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Local exits and failures
  // ---------------------------------------------------------------------------------------------

  logic peer_link_ok;

  // LINKINIT: the partner's rate, active lanes and module mask equal the local ones.
  assign peer_link_ok = (rate_e'(fsm.peer_info[INFO_RATE_LSB+:2]) == fsm.afe_rate) &&
      fsm.peer_lanes_ok && (fsm.peer_info[INFO_MASK2_LSB+:4] == fsm.mask4);

  always_comb begin
    fsm.link_exit = '0;
    case (fsm.state)
      LTSM_RETRAIN: begin
        fsm.link_exit.go       = fsm.main_done && fsm.clk_lock_ok;
        fsm.link_exit.go_state = LTSM_MBTRAIN_DATATRAIN;
      end
      LTSM_LINKINIT: begin
        if (fsm.main_done && rx_scr_sync) begin
          if (!peer_link_ok) begin
            fsm.link_exit.fail      = 1'b1;
            fsm.link_exit.fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            fsm.link_exit.go       = 1'b1;
            fsm.link_exit.go_state = LTSM_ACTIVE;
          end
        end
      end
      LTSM_ACTIVE: begin
        fsm.link_exit.go       = act_go;
        fsm.link_exit.go_state = act_go_state;
        fsm.link_exit.quiet    = act_abort;
      end
      LTSM_L1: begin
        fsm.link_exit.go       = (lp_state_req == RDI_REQ_ACTIVE) || leave_retrain;
        fsm.link_exit.go_state = LTSM_RETRAIN;
      end
      LTSM_L2: begin
        fsm.link_exit.go       = (lp_state_req == RDI_REQ_ACTIVE) || leave_param;
        fsm.link_exit.go_state = LTSM_MBINIT_PARAM;
      end
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK,
          LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB,
          LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN, LTSM_MBTRAIN_REPAIR,
          LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  // Per-state progress, cleared by every transition.
  always_ff @(posedge clk) begin
    if (!rst_n || fsm.change) begin
      phase_q  <= ACT_RUN;
      cause_q  <= CAUSE_NONE;
      own_l2_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      cause_q <= cause_d;
      if (stall_start) own_l2_q <= (lp_state_req == RDI_REQ_L2);
    end
  end

  // RETRAIN_REQ reason of the next RETRAIN, the RETRAIN request guard and align_done of the
  // previous cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reason_q        <= RETRAIN_REASON_ADAPTER;
      align_done_q    <= 1'b0;
      retrain_armed_q <= 1'b0;
    end else begin
      if (fsm.state != LTSM_ACTIVE) retrain_armed_q <= 1'b0;
      else if (lp_state_req != RDI_REQ_RETRAIN) retrain_armed_q <= 1'b1;
      align_done_q <= align_done;
      if (fsm.change && (fsm.state_d == LTSM_RETRAIN)) begin
        if (fsm.state == LTSM_L1) begin
          reason_q <= leave_retrain ? RETRAIN_REASON_PARTNER : RETRAIN_REASON_L1_EXIT;
        end else begin
          reason_q <= leave_retrain ? RETRAIN_REASON_PARTNER : RETRAIN_REASON_ADAPTER;
        end
      end
    end
  end

  assign fsm.reason = reason_q;
  assign fsm.own_l2 = own_l2_q;
  assign act_phase_next = phase_d;

endmodule
