// dnb_ltsm_fsm_init: sideband and mainband init states of the link training state machine.
//
// Function: RESET (to SBINIT on LINK_EN and the adapter's ACTIVE request), SBINIT (per-module
//   SBINIT_DONE handshakes once the sideband status of this SBINIT is valid, the message modules
//   that came up, SB_SETTLE, the TRAIN queue flush, the partner's attempt for rule A1),
//   MBINIT.PARAM (negotiation result), MBINIT.CAL (CAL_WAIT_CYCLES and the relock to 2 GT/s when
//   the PLL is not locked there) and the pattern substates REPAIRCLK, REPAIRVAL, REVERSAL and
//   REPAIRMB with their results and failures. It returns the local exit and the requests of these
//   states (0 outside them).
// Latency: exits and requests are combinational on the state and the registered progress, which
//   is cleared by every transition.
// Handshakes: none of its own.
module dnb_ltsm_fsm_init #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // Register block and RDI state request
    input  logic                                                     link_en,
    input  dnb_pkg::rdi_req_e                                        lp_state_req,
    // Sideband controller status
    input  logic                        [       CFG.num_modules-1:0] sb_rx_locked,
    input  logic                        [       CFG.num_modules-1:0] sb_tx_align_done,
    // AFE status (synchronized)
    input  logic                                                     pll_lock,
    // Logical PHY status
    input  dnb_phy_pkg::train_pattern_e                              tx_pattern_cur,
    // Received messages
    input  logic                                                     rx_valid,
    input  logic                                                     act,
    input  logic                        [                       2:0] act_kind,
    input  logic                        [dnb_phy_pkg::ATTEMPT_W-1:0] act_attempt,
    output logic                                                     flush,
    // Handshake engine
    input  logic                                                     req_issued,
    input  logic                        [       CFG.num_modules-1:0] mreq_issued,
    input  logic                        [       CFG.num_modules-1:0] mreq_answered,
    input  logic                        [       CFG.num_modules-1:0] peer_mreq,
    input  logic                        [       CFG.num_modules-1:0] mrsp_pending,
    // Negotiation
    input  logic                                                     neg_done,
    input  logic                                                     neg_ok,
    // Results and lane map
    input  logic                                                     result_ready,
    input  logic                                                     map_ready,
    input  logic                        [                       3:0] local_mask_a,
    input  logic                        [                       3:0] local_mask_b,
    input  logic                        [                       3:0] peer_mask_a,
    input  logic                        [                       3:0] peer_mask_b,
    input  dnb_phy_pkg::verdict_e                                    link_verdict,
    input  logic                        [   dnb_ltsm_pkg::MOD_W-1:0] worst_module,
    input  logic                        [                       3:0] worst_count,
    // Sideband module state
    output logic                        [       CFG.num_modules-1:0] sb_module_up,
    output logic                                                     sb_up,
    // Units of the state machine
           dnb_ltsm_fsm_if.init                                      fsm
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int NM = CFG.num_modules;

  logic                 relock_q;  // CAL: a relock was requested
  logic                 relock_ok_q;
  logic                 cal_wait_q;  // CAL: CAL_WAIT_CYCLES passed
  logic                 settle_q;  // SBINIT: SB_SETTLE started
  logic                 settle_done_q;
  logic                 sbinit_seen_q;  // SBINIT, from the cycle after its entry
  logic                 flush_q;
  logic [ATTEMPT_W-1:0] peer_attempt_q;
  logic [       NM-1:0] module_up_q;
  logic                 sb_up_q;

  logic [       NM-1:0] up;
  logic                 cal_ready;
  logic                 pll_fail;
  logic                 pattern_ok;
  logic [          3:0] bad_a;
  logic [          3:0] bad_b;

  assign up = mreq_answered & peer_mreq;
  assign cal_ready = cal_wait_q && (!relock_q || relock_ok_q);
  assign bad_a = (local_mask_a | peer_mask_a) & fsm.mask4;
  assign bad_b = (local_mask_b | peer_mask_b) & fsm.mask4;
  // Pattern substates: START_REQ once the pattern is on the lanes and the map has settled.
  assign pattern_ok = (tx_pattern_cur == state_pattern(
      fsm.state, 1'b0
  )) && map_ready && !req_issued && !fsm.entry;

  // ---------------------------------------------------------------------------------------------
  // Requests issued in the current state
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    fsm.init_issue_req  = 1'b0;
    fsm.init_issue_mreq = '0;
    case (fsm.state)
      // The sideband status is taken once sbinit_active has reached the controller (it masks the
      // status of the previous SBINIT from then on).
      LTSM_SBINIT:
      fsm.init_issue_mreq = (sbinit_seen_q ? (sb_rx_locked & sb_tx_align_done) : '0) & ~mreq_issued;
      LTSM_MBINIT_PARAM: fsm.init_issue_req = fsm.entry;
      LTSM_MBINIT_CAL: fsm.init_issue_req = cal_ready && !req_issued;
      // The RESULT_REQs once the result is formed.
      LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL,
          LTSM_MBINIT_REPAIRMB: begin
        fsm.init_issue_req  = pattern_ok;
        fsm.init_issue_mreq = (result_ready && (mreq_issued == '0)) ? fsm.res_mask : '0;
      end
      LTSM_RESET, LTSM_RETRAIN, LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN,
          LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT, LTSM_ACTIVE, LTSM_L1,
          LTSM_L2, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // PLL relock of MBINIT.CAL and SB_SETTLE of SBINIT
  // ---------------------------------------------------------------------------------------------

  assign fsm.cal_relock_start = (fsm.state == LTSM_MBINIT_CAL) && fsm.entry &&
      !(pll_lock && (fsm.afe_rate == RATE_GT2));
  assign pll_fail = (fsm.state == LTSM_MBINIT_CAL) && fsm.relock_expired && !pll_lock;
  assign fsm.settle_start = (fsm.state == LTSM_SBINIT) && !settle_q && (up != '0);
  assign fsm.settle = settle_q;

  // ---------------------------------------------------------------------------------------------
  // Local exits and failures
  // ---------------------------------------------------------------------------------------------

  // RESET, SBINIT, MBINIT.PARAM and MBINIT.CAL
  exit_t exit_seq;

  always_comb begin
    exit_seq = '0;
    case (fsm.state)
      LTSM_RESET: begin
        exit_seq.go       = link_en && (lp_state_req == RDI_REQ_ACTIVE);
        exit_seq.go_state = LTSM_SBINIT;
      end
      LTSM_SBINIT: begin
        exit_seq.go       = settle_done_q && (mrsp_pending == '0);
        exit_seq.go_state = LTSM_MBINIT_PARAM;
      end
      LTSM_MBINIT_PARAM: begin
        if (neg_done && !neg_ok) begin
          exit_seq.fail      = 1'b1;
          exit_seq.fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
        end else begin
          exit_seq.go       = fsm.main_done && neg_done;
          exit_seq.go_state = LTSM_MBINIT_CAL;
        end
      end
      LTSM_MBINIT_CAL: begin
        if (pll_fail) begin
          exit_seq.fail      = 1'b1;
          exit_seq.fail_code = dnb_reg_pkg::ERR_PLL_LOCK;
          exit_seq.fail_lane = 8'(RATE_GT2);
        end else begin
          exit_seq.go       = fsm.main_done;
          exit_seq.go_state = LTSM_MBINIT_REPAIRCLK;
        end
      end
      LTSM_MBINIT_REPAIRCLK, LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB,
          LTSM_RETRAIN, LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN, LTSM_MBTRAIN_REPAIR,
          LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT, LTSM_ACTIVE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // Pattern substates: exit when both handshakes are complete and the result is formed.
  exit_t exit_pat;

  always_comb begin
    exit_pat = '0;
    if (fsm.main_done && fsm.mod_done && result_ready) begin
      case (fsm.state)
        LTSM_MBINIT_REPAIRCLK: begin
          exit_pat.go_state = LTSM_MBINIT_REPAIRVAL;
          if (bad_a != '0) begin
            exit_pat.fail        = 1'b1;
            exit_pat.fail_code   = dnb_reg_pkg::ERR_CLOCK_REPAIR;
            exit_pat.fail_module = lowest_module(bad_a);
          end
        end
        LTSM_MBINIT_REPAIRVAL: begin
          exit_pat.go_state = LTSM_MBINIT_REVERSAL;
          if (bad_a != '0) begin
            exit_pat.fail        = 1'b1;
            exit_pat.fail_code   = dnb_reg_pkg::ERR_VALID_REPAIR;
            exit_pat.fail_module = lowest_module(bad_a);
          end else if (bad_b != '0) begin
            exit_pat.fail        = 1'b1;
            exit_pat.fail_code   = dnb_reg_pkg::ERR_MODULE_FAIL;
            exit_pat.fail_module = lowest_module(bad_b);
          end
        end
        LTSM_MBINIT_REVERSAL: begin
          exit_pat.go_state = LTSM_MBINIT_REPAIRMB;
          if (bad_b != '0) begin
            exit_pat.fail        = 1'b1;
            exit_pat.fail_code   = dnb_reg_pkg::ERR_REVERSAL;
            exit_pat.fail_module = lowest_module(bad_b);
          end
        end
        LTSM_MBINIT_REPAIRMB: begin
          exit_pat.go_state = LTSM_MBTRAIN_SPEEDCHANGE;
          if (link_verdict == VERDICT_SPEED) begin
            exit_pat.fail        = 1'b1;
            exit_pat.fail_code   = dnb_reg_pkg::ERR_LANE_REPAIR;
            exit_pat.fail_module = worst_module;
            exit_pat.fail_lane   = 8'(worst_count);
          end
        end
        LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_RETRAIN,
            LTSM_MBTRAIN_SPEEDCHANGE, LTSM_MBTRAIN_DATATRAIN, LTSM_MBTRAIN_REPAIR,
            LTSM_MBTRAIN_SPEEDDEGRADE, LTSM_LINKINIT, LTSM_ACTIVE, LTSM_L1, LTSM_L2,
            LTSM_TRAINERROR:
        ;
        default: ;
      endcase
      exit_pat.go = !exit_pat.fail;
    end
  end

  assign fsm.init_exit = is_pattern_state(fsm.state) ? exit_pat : exit_seq;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  // Per-state progress, cleared by every transition.
  always_ff @(posedge clk) begin
    if (!rst_n || fsm.change) begin
      relock_q      <= 1'b0;
      relock_ok_q   <= 1'b0;
      cal_wait_q    <= 1'b0;
      settle_q      <= 1'b0;
      settle_done_q <= 1'b0;
      sbinit_seen_q <= 1'b0;
    end else begin
      if (fsm.cal_relock_start) relock_q <= 1'b1;
      if ((fsm.state == LTSM_MBINIT_CAL) && fsm.relock_expired && pll_lock) relock_ok_q <= 1'b1;
      if ((fsm.state == LTSM_MBINIT_CAL) && fsm.wait_expired) cal_wait_q <= 1'b1;
      if (fsm.settle_start) settle_q <= 1'b1;
      if ((fsm.state == LTSM_SBINIT) && settle_q && fsm.wait_expired) settle_done_q <= 1'b1;
      if (fsm.state == LTSM_SBINIT) sbinit_seen_q <= 1'b1;
    end
  end

  // The partner's attempt (A1), the modules that came up and the flush at the SBINIT entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_attempt_q <= '0;
      module_up_q    <= '0;
      sb_up_q        <= 1'b0;
      flush_q        <= 1'b0;
    end else begin
      if (fsm.change && (fsm.state_d == LTSM_SBINIT)) peer_attempt_q <= fsm.attempt;
      else if (act && (act_kind == TK_REQ) && (fsm.state == LTSM_SBINIT)) begin
        peer_attempt_q <= act_attempt;
      end
      if (fsm.change && ((fsm.state_d == LTSM_SBINIT) || (fsm.state_d == LTSM_RESET))) begin
        module_up_q <= '0;
        sb_up_q     <= 1'b0;
      end else if (fsm.state == LTSM_SBINIT) begin
        module_up_q <= up;
        if (fsm.change) sb_up_q <= 1'b1;
      end
      // Flush at the entry of SBINIT: every message queued then is popped as stale.
      if (fsm.change && (fsm.state_d == LTSM_SBINIT)) flush_q <= 1'b1;
      else if ((fsm.state != LTSM_SBINIT) || !rx_valid) flush_q <= 1'b0;
    end
  end

  assign fsm.peer_attempt = peer_attempt_q;
  assign sb_module_up = module_up_q;
  assign sb_up = sb_up_q;
  assign flush = flush_q || (fsm.state == LTSM_TRAINERROR);

endmodule
