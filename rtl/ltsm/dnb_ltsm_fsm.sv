// dnb_ltsm_fsm: state register and transitions of the link training state machine.
//
// Function: the states and substates of chapter "Link training state machine" with their entry
//   actions, local conditions, exits and timeouts: RESET, SBINIT, MBINIT.PARAM .. REPAIRMB,
//   RETRAIN, MBTRAIN.SPEEDCHANGE .. SPEEDDEGRADE, LINKINIT, ACTIVE (stall and PM handshakes), L1,
//   L2 and TRAINERROR; the training attempt number (A1 at the exit of SBINIT, A2 at every backward
//   transition); the state timer, the wait timer (SB_SETTLE, CAL_WAIT, TRAINERROR hold) and the PLL
//   relock timer (TMR_PLL_RELOCK, at least PLL_LOCK_BLANK_CYCLES); the requests it issues to the
//   handshake engine and the map, result and negotiation controls. A transition that is not caused
//   by a message pop (hold) blocks the pop of that cycle, so a message is always judged in the
//   state that takes it. The outputs to the logical PHY, the AFE and the RDI are in dnb_ltsm_drive.
// Latency: a transition takes effect at the next clock edge; entry_q marks the first cycle.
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

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;
  import dnb_reg_pkg::TIMER_W;
  import dnb_reg_pkg::err_code_e;

  localparam int NM = CFG.num_modules;
  localparam logic [LCNT_W-1:0] N = LCNT_W'(CFG.lanes);
  localparam int WAIT_W = 9;  // the fixed waits: at most 256 cycles
  localparam logic [TIMER_W-1:0] LOCK_BLANK = TIMER_W'(PLL_LOCK_BLANK_CYCLES);
  localparam logic [2:0] ALIGN_LAST = 3'(ALIGN_TX_PERIODS - 1);
  localparam logic [WAIT_W-1:0] WAIT_CAL = WAIT_W'(CAL_WAIT_CYCLES);
  localparam logic [WAIT_W-1:0] WAIT_SETTLE = WAIT_W'(SB_SETTLE_CYCLES);
  localparam logic [WAIT_W-1:0] WAIT_HOLD = WAIT_W'(TRAINERROR_HOLD_CYCLES);

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_fsm: num_modules outside 1..4");
  end
  if (TRAINERROR_HOLD_CYCLES >= 2 ** WAIT_W || SB_SETTLE_CYCLES >= 2 ** WAIT_W ||
      CAL_WAIT_CYCLES >= 2 ** WAIT_W) begin : g_bad_waits
    $error("dnb_ltsm_fsm: a fixed wait does not fit the wait timer");
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  ltsm_state_e                  state_q;
  logic                         entry_q;
  logic         [ATTEMPT_W-1:0] attempt_q;
  logic                         path_q;  // on the retrain path: pl_state_sts RETRAIN until ACTIVE
  act_phase_e                   phase_q;
  leave_cause_e                 cause_q;
  logic                         own_l2_q;
  logic         [          7:0] reason_q;
  spc_phase_e                   spc_q;
  logic                         relock_q;  // CAL: a relock was requested
  logic                         relock_ok_q;
  logic                         cal_wait_q;  // CAL: CAL_WAIT_CYCLES passed
  logic                         settle_q;  // SBINIT: SB_SETTLE started
  logic                         settle_done_q;
  logic                         flush_q;
  logic         [          2:0] align_cnt_q;
  logic                         prbs_q;
  rate_e                        rate_tgt_q;
  rate_e                        afe_rate_q;
  logic                         relock_req_q;
  logic         [   INFO_W-1:0] peer_info_q;
  logic         [ATTEMPT_W-1:0] peer_attempt_q;
  logic         [       NM-1:0] module_up_q;
  logic                         sb_up_q;
  logic                         align_done_q;
  logic                         sbinit_seen_q;  // SBINIT, from the cycle after its entry
  ltsm_state_e                  te_state_q;
  logic         [          7:0] notify_code_q;

  // ---------------------------------------------------------------------------------------------
  // Derived conditions
  // ---------------------------------------------------------------------------------------------

  logic                         clk_lock_all;
  logic                         main_done;
  logic         [       NM-1:0] res_mask;
  logic                         mod_done;
  logic         [       NM-1:0] up;
  logic         [          3:0] mask4;
  logic                         lp_linkerror;
  logic                         pattern_state;
  logic                         record_state;
  logic                         st_expired;
  logic                         wait_expired;
  logic                         relock_expired;

  assign pattern_state = is_pattern_state(state_q);
  assign record_state = is_record_state(state_q);
  assign clk_lock_all = (rx_clk_lock | ~module_active) == '1;
  assign main_done = req_answered && peer_req && !rsp_pending;
  assign res_mask = record_state ? module_active : NM'(1);
  assign mod_done = ((mreq_answered | ~res_mask) == '1) && ((peer_mreq | ~res_mask) == '1) &&
      (mrsp_pending == '0);
  assign up = mreq_answered & peer_mreq;
  assign mask4 = 4'(module_active);
  assign lp_linkerror = (lp_state_req == RDI_REQ_LINKERROR);

  // Active lanes of the partner's width code equal to the local ones (a mixed pair runs different
  // width codes on the same number of lanes).
  function automatic logic lanes_match(logic [1:0] peer_width_code);
    return (peer_phys_lanes >> peer_width_code) == (N >> 2'(width));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // ACTIVE: causes of leaving, first applicable
  // ---------------------------------------------------------------------------------------------

  leave_cause_e cause_now;
  leave_cause_e cause_eff;
  logic         align_lost;

  assign align_lost = (state_q == LTSM_ACTIVE) && align_done_q && !align_done;

  // lp_state_req is held until pl_state_sts answers, so the RETRAIN request of the retrain that
  // just ended is still seen in the first cycles of ACTIVE: a RETRAIN request counts only after the
  // adapter has withdrawn it once in ACTIVE (retrain_armed_q).
  logic retrain_armed_q;

  always_comb begin
    if (lp_linkerror || sb_partner_restart) cause_now = CAUSE_LINKERROR;
    else if (((lp_state_req == RDI_REQ_RETRAIN) && retrain_armed_q) || leave_retrain ||
             retrain_req || align_lost)
      cause_now = CAUSE_RETRAIN;
    else if ((lp_state_req == RDI_REQ_L1) || (lp_state_req == RDI_REQ_L2)) cause_now = CAUSE_PM;
    else cause_now = CAUSE_NONE;
    cause_eff = (cause_now > cause_q) ? cause_now : cause_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Requests issued in the current state
  // ---------------------------------------------------------------------------------------------

  logic spc_issue;
  logic pm_issue;
  logic cal_ready;

  assign cal_ready = cal_wait_q && (!relock_q || relock_ok_q);

  always_comb begin
    issue_req  = 1'b0;
    issue_mreq = '0;
    case (state_q)
      // The sideband status is taken once sbinit_active has reached the controller (it masks the
      // status of the previous SBINIT from then on).
      LTSM_SBINIT:
      issue_mreq = (sbinit_seen_q ? (sb_rx_locked & sb_tx_align_done) : '0) & ~mreq_issued;
      LTSM_MBINIT_PARAM, LTSM_RETRAIN, LTSM_LINKINIT: issue_req = entry_q;
      LTSM_MBINIT_CAL: issue_req = cal_ready && !req_issued;
      LTSM_MBTRAIN_SPEEDCHANGE: issue_req = spc_issue;
      LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE:
      issue_req = map_ready && !req_issued && !entry_q;
      LTSM_ACTIVE: issue_req = pm_issue;
      // Pattern substates: START_REQ once the pattern is on the lanes and the map has settled;
      // the RESULT_REQs once the result is formed.
      LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB,
          LTSM_MBTRAIN_DATATRAIN: begin
        issue_req = (tx_pattern_cur == state_pattern(state_q, 1'b0)) && map_ready && !req_issued &&
            !entry_q;
        issue_mreq = (result_ready && (mreq_issued == '0)) ? res_mask : '0;
      end
      LTSM_RESET, LTSM_L1, LTSM_L2, LTSM_TRAINERROR: ;
      default: ;
    endcase
  end

  // Message acted on in the current state: the handshake engine answers it; these start the work.
  assign neg_compute   = act && (act_kind == TK_REQ) && (state_q == LTSM_MBINIT_PARAM) && !peer_req;
  assign start_compare = act && (act_kind == TK_REQ) && pattern_state && !peer_req;
  assign peer_result   = act && (act_kind == TK_RESULT_REQ) && pattern_state;

  // ---------------------------------------------------------------------------------------------
  // MBTRAIN.SPEEDCHANGE phases and the PLL relock of CAL and SPEEDCHANGE
  // ---------------------------------------------------------------------------------------------

  spc_phase_e spc_d;
  logic       relock_start;
  rate_e      relock_rate;
  logic       pll_fail;

  always_comb begin
    spc_d        = spc_q;
    relock_start = 1'b0;
    relock_rate  = afe_rate_q;
    spc_issue    = 1'b0;
    pll_fail     = 1'b0;
    if ((state_q == LTSM_MBINIT_CAL) && entry_q && !(pll_lock && (afe_rate_q == RATE_GT2))) begin
      relock_start = 1'b1;
      relock_rate  = RATE_GT2;
    end
    if ((state_q == LTSM_MBINIT_CAL) && relock_expired && !pll_lock) pll_fail = 1'b1;
    if (state_q == LTSM_MBTRAIN_SPEEDCHANGE) begin
      case (spc_q)
        SPC_QUIET: begin
          if (tx_pattern_cur == PAT_QUIET) begin
            if (rate_tgt_q != afe_rate_q) begin
              relock_start = 1'b1;
              relock_rate  = rate_tgt_q;
              spc_d        = SPC_RELOCK;
            end else begin
              spc_d = SPC_CLK_LOCK;
            end
          end
        end
        // Lock alone is never enough: the relock timer is a floor.
        SPC_RELOCK: begin
          if (relock_expired) begin
            if (pll_lock) spc_d = SPC_CLK_LOCK;
            else pll_fail = 1'b1;
          end
        end
        SPC_CLK_LOCK: begin
          if (clk_lock_all) begin
            spc_issue = 1'b1;
            spc_d     = SPC_DONE;
          end
        end
        SPC_DONE: ;
        default:  ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ACTIVE phases
  // ---------------------------------------------------------------------------------------------

  act_phase_e   phase_d;
  leave_cause_e cause_d;
  logic         stall_start;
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
    if (state_q == LTSM_ACTIVE) begin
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
          end else if (main_done) begin
            act_go       = 1'b1;
            act_go_state = (own_l2_q && peer_info_q[INFO_PM_LSB]) ? LTSM_L2 : LTSM_L1;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Local exits and failures of the current state
  // ---------------------------------------------------------------------------------------------

  logic                    go;
  ltsm_state_e             go_state;
  logic                    fail;
  err_code_e               fail_code;
  logic        [MOD_W-1:0] fail_module;
  logic        [      7:0] fail_lane;
  logic                    quiet;  // to TRAINERROR without an error report
  logic        [      3:0] bad_a;
  logic        [      3:0] bad_b;

  assign bad_a = (local_mask_a | peer_mask_a) & mask4;
  assign bad_b = (local_mask_b | peer_mask_b) & mask4;

  always_comb begin
    go          = 1'b0;
    go_state    = state_q;
    fail        = 1'b0;
    fail_code   = dnb_reg_pkg::ERR_NONE;
    fail_module = '0;
    fail_lane   = '0;
    quiet       = 1'b0;
    case (state_q)
      LTSM_RESET: begin
        go       = link_en && (lp_state_req == RDI_REQ_ACTIVE);
        go_state = LTSM_SBINIT;
      end
      LTSM_SBINIT: begin
        go       = settle_done_q && (mrsp_pending == '0);
        go_state = LTSM_MBINIT_PARAM;
      end
      LTSM_MBINIT_PARAM: begin
        if (neg_done && !neg_ok) begin
          fail      = 1'b1;
          fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
        end else begin
          go       = main_done && neg_done;
          go_state = LTSM_MBINIT_CAL;
        end
      end
      LTSM_MBINIT_CAL: begin
        if (pll_fail) begin
          fail      = 1'b1;
          fail_code = dnb_reg_pkg::ERR_PLL_LOCK;
          fail_lane = 8'(RATE_GT2);
        end else begin
          go       = main_done;
          go_state = LTSM_MBINIT_REPAIRCLK;
        end
      end
      LTSM_RETRAIN: begin
        go       = main_done && clk_lock_all;
        go_state = LTSM_MBTRAIN_DATATRAIN;
      end
      LTSM_MBTRAIN_SPEEDCHANGE: begin
        if (pll_fail) begin
          fail      = 1'b1;
          fail_code = dnb_reg_pkg::ERR_PLL_LOCK;
          fail_lane = 8'(afe_rate_q);
        end else if ((spc_q == SPC_DONE) && main_done && clk_lock_all) begin
          if (rate_e'(peer_info_q[INFO_RATE_LSB+:2]) != afe_rate_q) begin
            fail      = 1'b1;
            fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            go       = 1'b1;
            go_state = LTSM_MBTRAIN_DATATRAIN;
          end
        end
      end
      LTSM_MBTRAIN_REPAIR: begin
        if (main_done) begin
          if (!lanes_match(peer_info_q[INFO_WIDTH_LSB+:2])) begin
            fail      = 1'b1;
            fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            go       = 1'b1;
            go_state = LTSM_MBTRAIN_DATATRAIN;
          end
        end
      end
      LTSM_MBTRAIN_SPEEDDEGRADE: begin
        if (main_done) begin
          if (rate_e'(peer_info_q[INFO_RATE_LSB+:2]) != rate_tgt_q) begin
            fail      = 1'b1;
            fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            go       = 1'b1;
            go_state = LTSM_MBTRAIN_SPEEDCHANGE;
          end
        end
      end
      LTSM_LINKINIT: begin
        if (main_done && rx_scr_sync) begin
          if ((rate_e'(peer_info_q[INFO_RATE_LSB+:2]) != afe_rate_q) || !lanes_match(
                  peer_info_q[INFO_WIDTH_LSB+:2]
              ) || (peer_info_q[INFO_MASK2_LSB+:4] != mask4)) begin
            fail      = 1'b1;
            fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            go       = 1'b1;
            go_state = LTSM_ACTIVE;
          end
        end
      end
      LTSM_ACTIVE: begin
        go       = act_go;
        go_state = act_go_state;
        quiet    = act_abort;
      end
      LTSM_L1: begin
        go       = (lp_state_req == RDI_REQ_ACTIVE) || leave_retrain;
        go_state = LTSM_RETRAIN;
      end
      LTSM_L2: begin
        go       = (lp_state_req == RDI_REQ_ACTIVE) || leave_param;
        go_state = LTSM_MBINIT_PARAM;
      end
      LTSM_TRAINERROR: begin
        go       = wait_expired;
        go_state = LTSM_RESET;
      end
      // Pattern substates: exit when both handshakes are complete and the result is formed.
      LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB,
          LTSM_MBTRAIN_DATATRAIN: begin
        if (main_done && mod_done && result_ready) begin
          go = 1'b1;
          if (state_q == LTSM_MBINIT_REPAIRCLK) begin
            go_state = LTSM_MBINIT_REPAIRVAL;
            if (bad_a != '0) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_CLOCK_REPAIR;
              fail_module = lowest_module(bad_a);
            end
          end else if (state_q == LTSM_MBINIT_REPAIRVAL) begin
            go_state = LTSM_MBINIT_REVERSAL;
            if (bad_a != '0) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_VALID_REPAIR;
              fail_module = lowest_module(bad_a);
            end else if (bad_b != '0) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_MODULE_FAIL;
              fail_module = lowest_module(bad_b);
            end
          end else if (state_q == LTSM_MBINIT_REVERSAL) begin
            go_state = LTSM_MBINIT_REPAIRMB;
            if (bad_b != '0) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_REVERSAL;
              fail_module = lowest_module(bad_b);
            end
          end else if (state_q == LTSM_MBINIT_REPAIRMB) begin
            go_state = LTSM_MBTRAIN_SPEEDCHANGE;
            if (link_verdict == VERDICT_SPEED) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_LANE_REPAIR;
              fail_module = worst_module;
              fail_lane   = 8'(worst_count);
            end
          end else if (link_verdict == VERDICT_PASS) begin
            go_state = LTSM_LINKINIT;
          end else if (link_verdict != VERDICT_SPEED) begin
            go_state = LTSM_MBTRAIN_REPAIR;
          end else begin
            go_state = LTSM_MBTRAIN_SPEEDDEGRADE;
            if (afe_rate_q == RATE_GT2) begin
              fail        = 1'b1;
              fail_code   = dnb_reg_pkg::ERR_SPEED_DEGRADE;
              fail_module = worst_module;
              fail_lane   = 8'(worst_count);
            end
          end
          if (fail) go = 1'b0;
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Priority of the causes and the next state
  // ---------------------------------------------------------------------------------------------

  ltsm_state_e state_base_d;
  logic        change_base;
  logic        error_base;
  logic        report;
  logic        report_fail;
  err_code_e   report_code;
  logic        abort;
  logic        timeout;
  ltsm_state_e state_d;
  logic        change;
  logic        to_error;
  logic        send_notify;

  // lp_state_req = LINKERROR and a partner restart end training and low power at once (ACTIVE
  // handles them after its stall handshake).
  assign abort = ((state_q != LTSM_RESET) && (state_q != LTSM_TRAINERROR) &&
                  (state_q != LTSM_ACTIVE) && lp_linkerror) ||
      ((state_q != LTSM_RESET) && (state_q != LTSM_SBINIT) && (state_q != LTSM_TRAINERROR) &&
       (state_q != LTSM_ACTIVE) && sb_partner_restart);
  assign timeout = st_expired && !((state_q == LTSM_SBINIT) && settle_q);

  // Transitions not caused by a message pop, first applicable.
  always_comb begin
    state_base_d = state_q;
    error_base   = 1'b0;
    report       = 1'b0;
    report_fail  = 1'b0;
    report_code  = dnb_reg_pkg::ERR_NONE;
    if (abort || quiet) begin
      error_base = 1'b1;
    end else if (resend_exhausted) begin
      error_base  = 1'b1;
      report      = 1'b1;
      report_code = dnb_reg_pkg::ERR_RESEND_EXHAUSTED;
    end else if (timeout) begin
      error_base  = 1'b1;
      report      = 1'b1;
      report_code = dnb_reg_pkg::ERR_TRAIN_TIMEOUT;
    end else if (fail) begin
      error_base  = 1'b1;
      report      = 1'b1;
      report_fail = 1'b1;
      report_code = fail_code;
    end else if (go) begin
      state_base_d = go_state;
    end
    if (error_base) state_base_d = LTSM_TRAINERROR;
  end

  assign change_base = error_base || (state_base_d != state_q);

  // A transition of another cause blocks the pops of this cycle; the partner's TRAINERROR_NOTIFY
  // is therefore popped only in a cycle without another transition.
  assign hold        = change_base;
  assign change      = change_base || notify;
  assign to_error    = error_base || (!change_base && notify);
  assign state_d     = (!change_base && notify) ? LTSM_TRAINERROR : state_base_d;
  assign send_notify = !(!change_base && notify);

  // ---------------------------------------------------------------------------------------------
  // Effects of a transition
  // ---------------------------------------------------------------------------------------------

  logic                 attempt_inc;
  logic [ATTEMPT_W-1:0] attempt_d;
  logic                 path_d;
  logic                 to_retrain;

  assign to_retrain = change && (state_d == LTSM_RETRAIN);
  // A2: ACTIVE or L1 to RETRAIN, L2 to MBINIT.PARAM, REPAIR to DATATRAIN, SPEEDDEGRADE to
  // SPEEDCHANGE.
  assign attempt_inc = change && (state_d < state_q) && (state_d != LTSM_TRAINERROR) &&
      (state_d != LTSM_RESET);

  always_comb begin
    attempt_d = attempt_q;
    if (change && (state_q == LTSM_SBINIT) && (state_d == LTSM_MBINIT_PARAM)) begin
      attempt_d = attempt_newer(attempt_q, peer_attempt_q) + 1'b1;
    end else if (attempt_inc) begin
      attempt_d = attempt_q + 1'b1;
    end
    path_d = path_q;
    if (change) begin
      if (state_d == LTSM_RETRAIN || ((state_q == LTSM_L2) && (state_d == LTSM_MBINIT_PARAM))) begin
        path_d = 1'b1;
      end else if ((state_d == LTSM_ACTIVE) || (state_d == LTSM_TRAINERROR) ||
                   (state_d == LTSM_RESET) || (state_d == LTSM_SBINIT)) begin
        path_d = 1'b0;
      end
    end
  end

  assign map_clear = change && ((state_d == LTSM_RESET) || (state_d == LTSM_MBINIT_PARAM));
  assign f_clear = map_clear;
  assign neg_clear = change && ((state_d == LTSM_SBINIT) || (state_d == LTSM_MBINIT_PARAM));
  assign map_set_base = change && (state_q == LTSM_MBINIT_PARAM) && (state_d == LTSM_MBINIT_CAL);
  assign map_apply = change &&
      (((state_q == LTSM_MBINIT_REPAIRMB) && (state_d == LTSM_MBTRAIN_SPEEDCHANGE)) ||
       (state_d == LTSM_MBTRAIN_REPAIR));
  assign
      f_save = change && (state_q == LTSM_MBINIT_REPAIRMB) && (state_d == LTSM_MBTRAIN_SPEEDCHANGE);
  assign map_restore = change && (state_d == LTSM_MBTRAIN_SPEEDDEGRADE);
  assign f_restore = map_restore;
  assign apply_width = (link_verdict == VERDICT_WIDTH) ?
      width_e'(2'(base_width) + 2'd1) : ((state_q == LTSM_MBINIT_REPAIRMB) ? base_width : width);
  assign neg_sample = entry_q && (state_q == LTSM_MBINIT_PARAM);
  assign issue_notify = change && to_error && send_notify;

  // ---------------------------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------------------------

  logic [TIMER_W-1:0] st_value;
  logic               st_start;
  logic               wait_start;
  logic [ WAIT_W-1:0] wait_value;
  logic [TIMER_W-1:0] relock_value;

  always_comb begin
    if (state_q == LTSM_SBINIT) st_value = sbinit_timeout;
    else if (state_q == LTSM_LINKINIT) st_value = linkinit_timeout;
    else if ((state_q >= LTSM_MBINIT_PARAM) && (state_q <= LTSM_MBINIT_REPAIRMB)) begin
      st_value = mbinit_timeout;
    end else begin
      // RETRAIN, MBTRAIN substates and the stall handshake of ACTIVE
      st_value = mbtrain_timeout;
    end
  end

  assign st_start = (entry_q && state_has_timer(state_q)) || stall_start;

  always_comb begin
    wait_start = 1'b0;
    wait_value = WAIT_CAL;
    if ((state_q == LTSM_SBINIT) && !settle_q && (up != '0)) begin
      wait_start = 1'b1;
      wait_value = WAIT_SETTLE;
    end else if (entry_q && (state_q == LTSM_TRAINERROR)) begin
      wait_start = 1'b1;
      wait_value = WAIT_HOLD;
    end else if (entry_q && (state_q == LTSM_MBINIT_CAL)) begin
      wait_start = 1'b1;
    end
  end

  assign relock_value = (pll_relock > LOCK_BLANK) ? pll_relock : LOCK_BLANK;

  (* maybe_unused *)logic unused_running;
  logic st_running;
  logic wait_running;
  logic relock_running;

  dnb_ltsm_timer #(
      .W(TIMER_W)
  ) u_state_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (st_start && !change),
      .value  (st_value),
      .stop   (change),
      .expired(st_expired),
      .running(st_running)
  );

  dnb_ltsm_timer #(
      .W(WAIT_W)
  ) u_wait_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (wait_start && !change),
      .value  (wait_value),
      .stop   (change),
      .expired(wait_expired),
      .running(wait_running)
  );

  dnb_ltsm_timer #(
      .W(TIMER_W)
  ) u_relock_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (relock_start && !change),
      .value  (relock_value),
      .stop   (change),
      .expired(relock_expired),
      .running(relock_running)
  );

  assign unused_running = st_running ^ wait_running ^ relock_running;

  // ---------------------------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= LTSM_RESET;
      entry_q    <= 1'b1;
      attempt_q  <= '0;
      path_q     <= 1'b0;
      te_state_q <= LTSM_RESET;
    end else begin
      state_q   <= state_d;
      entry_q   <= change;
      attempt_q <= attempt_d;
      path_q    <= path_d;
      if (change && to_error) te_state_q <= state_q;
      if (change && to_error) notify_code_q <= report ? report_code : dnb_reg_pkg::ERR_NONE;
    end
  end

  // Per-state progress, cleared by every transition.
  always_ff @(posedge clk) begin
    if (!rst_n || change) begin
      phase_q       <= ACT_RUN;
      cause_q       <= CAUSE_NONE;
      own_l2_q      <= 1'b0;
      spc_q         <= SPC_QUIET;
      relock_q      <= 1'b0;
      relock_ok_q   <= 1'b0;
      cal_wait_q    <= 1'b0;
      settle_q      <= 1'b0;
      settle_done_q <= 1'b0;
      sbinit_seen_q <= 1'b0;
      align_cnt_q   <= '0;
      prbs_q        <= 1'b0;
    end else begin
      phase_q <= phase_d;
      cause_q <= cause_d;
      if (stall_start) own_l2_q <= (lp_state_req == RDI_REQ_L2);
      spc_q <= spc_d;
      if ((state_q == LTSM_MBINIT_CAL) && relock_start) relock_q <= 1'b1;
      if ((state_q == LTSM_MBINIT_CAL) && relock_expired && pll_lock) relock_ok_q <= 1'b1;
      if ((state_q == LTSM_MBINIT_CAL) && wait_expired) cal_wait_q <= 1'b1;
      if (wait_start && (state_q == LTSM_SBINIT)) settle_q <= 1'b1;
      if ((state_q == LTSM_SBINIT) && settle_q && wait_expired) settle_done_q <= 1'b1;
      if (state_q == LTSM_SBINIT) sbinit_seen_q <= 1'b1;
      // DATATRAIN: ALIGN_TX_PERIODS more ALIGN periods after the own START_REQ was answered.
      if ((state_q == LTSM_MBTRAIN_DATATRAIN) && req_answered && tx_align_wrap && !prbs_q) begin
        align_cnt_q <= align_cnt_q + 1'b1;
        if (align_cnt_q == ALIGN_LAST) prbs_q <= 1'b1;
      end
    end
  end

  // Retrain reason, rate target, AFE rate and relock, partner fields, sideband module state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reason_q        <= RETRAIN_REASON_ADAPTER;
      rate_tgt_q      <= RATE_GT2;
      afe_rate_q      <= RATE_GT2;
      relock_req_q    <= 1'b0;
      peer_info_q     <= '0;
      peer_attempt_q  <= '0;
      module_up_q     <= '0;
      sb_up_q         <= 1'b0;
      flush_q         <= 1'b0;
      align_done_q    <= 1'b0;
      retrain_armed_q <= 1'b0;
    end else begin
      if (state_q != LTSM_ACTIVE) retrain_armed_q <= 1'b0;
      else if (lp_state_req != RDI_REQ_RETRAIN) retrain_armed_q <= 1'b1;
      relock_req_q <= relock_start && !change;
      align_done_q <= align_done;
      if (relock_start && !change) afe_rate_q <= relock_rate;
      if (to_retrain) begin
        if (state_q == LTSM_L1) begin
          reason_q <= leave_retrain ? RETRAIN_REASON_PARTNER : RETRAIN_REASON_L1_EXIT;
        end else begin
          reason_q <= leave_retrain ? RETRAIN_REASON_PARTNER : RETRAIN_REASON_ADAPTER;
        end
      end
      if (change && (state_q == LTSM_MBINIT_REPAIRMB)) rate_tgt_q <= rate_target;
      else if (map_restore) rate_tgt_q <= rate_e'(2'(afe_rate_q) - 2'd1);
      if (act && (act_kind == TK_REQ) && (state_q != LTSM_SBINIT)) peer_info_q <= act_info;
      if (change && (state_d == LTSM_SBINIT)) peer_attempt_q <= attempt_q;
      else if (act && (act_kind == TK_REQ) && (state_q == LTSM_SBINIT)) begin
        peer_attempt_q <= act_attempt;
      end
      if (change && ((state_d == LTSM_SBINIT) || (state_d == LTSM_RESET))) begin
        module_up_q <= '0;
        sb_up_q     <= 1'b0;
      end else if (state_q == LTSM_SBINIT) begin
        module_up_q <= up;
        if (change) sb_up_q <= 1'b1;
      end
      // Flush at the entry of SBINIT: every message queued then is popped as stale.
      if (change && (state_d == LTSM_SBINIT)) flush_q <= 1'b1;
      else if ((state_q != LTSM_SBINIT) || !rx_valid) flush_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign state = state_q;
  assign state_next = state_d;
  assign state_change = change;
  assign entry = entry_q;
  assign attempt = attempt_q;
  assign retrain_path_next = path_d;
  assign act_phase_next = phase_d;
  assign prbs_next = prbs_q || ((state_q == LTSM_MBTRAIN_DATATRAIN) && req_answered &&
                                tx_align_wrap && (align_cnt_q == ALIGN_LAST));
  assign flush = flush_q || (state_q == LTSM_TRAINERROR);
  assign afe_rate = afe_rate_q;
  assign afe_pll_relock_req = relock_req_q;
  assign sb_module_up = module_up_q;
  assign sb_up = sb_up_q;
  assign train_error = change && to_error;
  assign trainerror_state = te_state_q;
  // The TRAINERROR notify leaves some cycles after the transition (handshake transmit register),
  // so the code of the transition is held until the next one.
  assign notify_code = notify_code_q;

  always_comb begin
    fail_report = '0;
    if (change && to_error && report) begin
      fail_report.valid = 1'b1;
      fail_report.code = report_code;
      fail_report.err_context = {
        6'b0,
        report_fail ? fail_module : 2'b0,
        report_fail ? fail_lane : 8'b0,
        attempt_q,
        3'b0,
        state_q
      };
    end
  end

  // Fields of the main REQ of the current state.
  always_comb begin
    req_info = '0;
    if (state_q == LTSM_RETRAIN) begin
      req_info[INFO_REASON_LSB+:8] = reason_q;
    end else if (state_q == LTSM_MBTRAIN_SPEEDCHANGE) begin
      req_info[INFO_RATE_LSB+:2] = afe_rate_q;
    end else if (state_q == LTSM_MBTRAIN_REPAIR) begin
      req_info[INFO_WIDTH_LSB+:2] = width;
    end else if (state_q == LTSM_MBTRAIN_SPEEDDEGRADE) begin
      req_info[INFO_RATE_LSB+:2] = rate_tgt_q;
    end else if (state_q == LTSM_LINKINIT) begin
      req_info[INFO_RATE_LSB+:2]  = afe_rate_q;
      req_info[INFO_WIDTH_LSB+:2] = width;
      req_info[INFO_MASK2_LSB+:4] = mask4;
    end else if (state_q == LTSM_ACTIVE) begin
      req_info[INFO_PM_LSB] = own_l2_q;
    end
  end

  // Fields of the one RESULT_REQ of REPAIRCLK, REPAIRVAL and REVERSAL.
  always_comb begin
    result_info                    = '0;
    result_info[INFO_MASK_LSB+:4]  = local_mask_a;
    result_info[INFO_MASK2_LSB+:4] = local_mask_b;
  end

endmodule
