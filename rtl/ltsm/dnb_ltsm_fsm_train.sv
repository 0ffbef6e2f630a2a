// dnb_ltsm_fsm_train: mainband training states of the link training state machine, with the
// speed and width changes and the PLL relock.
//
// Function: MBTRAIN.SPEEDCHANGE (pattern to QUIET, relock to the target rate with
//   TMR_PLL_RELOCK as a floor, at least PLL_LOCK_BLANK_CYCLES, then the receive clock lock of
//   every active module, then SPEEDCHANGE_DONE_REQ), MBTRAIN.DATATRAIN (ALIGN_TX_PERIODS more
//   ALIGN periods after the own START_REQ was answered, then PRBS; exit by the link verdict),
//   MBTRAIN.REPAIR and MBTRAIN.SPEEDDEGRADE (the new map, the rate target one step down) with the
//   checks of the partner's rate and lanes. It owns the AFE rate, the relock request and the
//   relock timer, which MBINIT.CAL also uses (relock to 2 GT/s). It returns the local exit and the
//   requests of its states (0 outside them).
// Latency: afe_rate and afe_pll_relock_req change together, one cycle after the relock starts.
// Handshakes: none of its own; afe_pll_relock_req is a one-cycle pulse.
module dnb_ltsm_fsm_train #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Register block
    input  logic                        [dnb_reg_pkg::TIMER_W-1:0] pll_relock,
    // AFE status (synchronized)
    input  logic                                                   pll_lock,
    // Logical PHY status
    input  dnb_phy_pkg::train_pattern_e                            tx_pattern_cur,
    input  logic                                                   tx_align_wrap,
    output logic                                                   prbs_next,
    // Handshake engine
    input  logic                                                   req_issued,
    input  logic                                                   req_answered,
    input  logic                        [     CFG.num_modules-1:0] mreq_issued,
    // Negotiation, results and lane map
    input  dnb_pkg::rate_e                                         rate_target,
    input  logic                                                   result_ready,
    input  logic                                                   map_ready,
    input  dnb_phy_pkg::verdict_e                                  link_verdict,
    input  logic                        [ dnb_ltsm_pkg::MOD_W-1:0] worst_module,
    input  logic                        [                     3:0] worst_count,
    // Rate and relock
    output dnb_pkg::rate_e                                         afe_rate,
    output logic                                                   afe_pll_relock_req,
    // Units of the state machine
           dnb_ltsm_fsm_if.train                                   fsm
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;
  import dnb_reg_pkg::TIMER_W;

  localparam logic [TIMER_W-1:0] LOCK_BLANK = TIMER_W'(PLL_LOCK_BLANK_CYCLES);
  localparam logic [2:0] ALIGN_LAST = 3'(ALIGN_TX_PERIODS - 1);

  spc_phase_e       spc_q;
  logic       [2:0] align_cnt_q;
  logic             prbs_q;
  rate_e            rate_tgt_q;
  rate_e            afe_rate_q;
  logic             relock_req_q;

  logic             relock_expired;
  logic             align_count_en;

  assign align_count_en = (fsm.state == LTSM_MBTRAIN_DATATRAIN) && req_answered && tx_align_wrap &&
      !prbs_q;

  // ---------------------------------------------------------------------------------------------
  // MBTRAIN.SPEEDCHANGE phases and the PLL relock of CAL and SPEEDCHANGE
  // ---------------------------------------------------------------------------------------------

  spc_phase_e spc_d;
  logic       relock_start;
  rate_e      relock_rate;
  logic       spc_issue;
  logic       pll_fail;

  always_comb begin
    spc_d        = spc_q;
    relock_start = fsm.cal_relock_start;
    relock_rate  = fsm.cal_relock_start ? RATE_GT2 : afe_rate_q;
    spc_issue    = 1'b0;
    pll_fail     = 1'b0;
    if (fsm.state == LTSM_MBTRAIN_SPEEDCHANGE) begin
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
          if (fsm.clk_lock_all) begin
            spc_issue = 1'b1;
            spc_d     = SPC_DONE;
          end
        end
        SPC_DONE: ;
        default:  ;
      endcase
    end
  end

  logic [TIMER_W-1:0] relock_value;
  (* maybe_unused *) logic unused_relock_running;

  assign relock_value = (pll_relock > LOCK_BLANK) ? pll_relock : LOCK_BLANK;

  dnb_ltsm_timer #(
      .W(TIMER_W)
  ) u_relock_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (relock_start && !fsm.change),
      .value  (relock_value),
      .stop   (fsm.change),
      .expired(relock_expired),
      .running(unused_relock_running)
  );

  assign fsm.relock_expired = relock_expired;

  // ---------------------------------------------------------------------------------------------
  // Requests issued in the current state
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    fsm.train_issue_req  = 1'b0;
    fsm.train_issue_mreq = '0;
    case (fsm.state)
      LTSM_MBTRAIN_SPEEDCHANGE: fsm.train_issue_req = spc_issue;
      LTSM_MBTRAIN_REPAIR, LTSM_MBTRAIN_SPEEDDEGRADE:
      fsm.train_issue_req = map_ready && !req_issued && !fsm.entry;
      // Pattern substate: START_REQ once ALIGN is on the lanes and the map has settled; the
      // RESULT_REQs once the result is formed.
      LTSM_MBTRAIN_DATATRAIN: begin
        fsm.train_issue_req = (tx_pattern_cur == state_pattern(fsm.state, 1'b0)) && map_ready &&
            !req_issued && !fsm.entry;
        fsm.train_issue_mreq = (result_ready && (mreq_issued == '0)) ? fsm.res_mask : '0;
      end
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK,
          LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB, LTSM_RETRAIN,
          LTSM_LINKINIT, LTSM_ACTIVE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Local exits and failures
  // ---------------------------------------------------------------------------------------------

  logic [1:0] peer_rate;

  assign peer_rate = fsm.peer_info[INFO_RATE_LSB+:2];

  always_comb begin
    fsm.train_exit = '0;
    case (fsm.state)
      LTSM_MBTRAIN_SPEEDCHANGE: begin
        if (pll_fail) begin
          fsm.train_exit.fail      = 1'b1;
          fsm.train_exit.fail_code = dnb_reg_pkg::ERR_PLL_LOCK;
          fsm.train_exit.fail_lane = 8'(afe_rate_q);
        end else if ((spc_q == SPC_DONE) && fsm.main_done && fsm.clk_lock_all) begin
          if (rate_e'(peer_rate) != afe_rate_q) begin
            fsm.train_exit.fail      = 1'b1;
            fsm.train_exit.fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            fsm.train_exit.go       = 1'b1;
            fsm.train_exit.go_state = LTSM_MBTRAIN_DATATRAIN;
          end
        end
      end
      LTSM_MBTRAIN_DATATRAIN: begin
        if (fsm.main_done && fsm.mod_done && result_ready) begin
          if (link_verdict == VERDICT_PASS) begin
            fsm.train_exit.go_state = LTSM_LINKINIT;
          end else if (link_verdict != VERDICT_SPEED) begin
            fsm.train_exit.go_state = LTSM_MBTRAIN_REPAIR;
          end else begin
            fsm.train_exit.go_state = LTSM_MBTRAIN_SPEEDDEGRADE;
            if (afe_rate_q == RATE_GT2) begin
              fsm.train_exit.fail        = 1'b1;
              fsm.train_exit.fail_code   = dnb_reg_pkg::ERR_SPEED_DEGRADE;
              fsm.train_exit.fail_module = worst_module;
              fsm.train_exit.fail_lane   = 8'(worst_count);
            end
          end
          fsm.train_exit.go = !fsm.train_exit.fail;
        end
      end
      LTSM_MBTRAIN_REPAIR: begin
        if (fsm.main_done) begin
          if (!fsm.peer_lanes_ok) begin
            fsm.train_exit.fail      = 1'b1;
            fsm.train_exit.fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            fsm.train_exit.go       = 1'b1;
            fsm.train_exit.go_state = LTSM_MBTRAIN_DATATRAIN;
          end
        end
      end
      LTSM_MBTRAIN_SPEEDDEGRADE: begin
        if (fsm.main_done) begin
          if (rate_e'(peer_rate) != rate_tgt_q) begin
            fsm.train_exit.fail      = 1'b1;
            fsm.train_exit.fail_code = dnb_reg_pkg::ERR_CAP_MISMATCH;
          end else begin
            fsm.train_exit.go       = 1'b1;
            fsm.train_exit.go_state = LTSM_MBTRAIN_SPEEDCHANGE;
          end
        end
      end
      LTSM_RESET, LTSM_SBINIT, LTSM_MBINIT_PARAM, LTSM_MBINIT_CAL, LTSM_MBINIT_REPAIRCLK,
          LTSM_MBINIT_REPAIRVAL, LTSM_MBINIT_REVERSAL, LTSM_MBINIT_REPAIRMB, LTSM_RETRAIN,
          LTSM_LINKINIT, LTSM_ACTIVE, LTSM_L1, LTSM_L2, LTSM_TRAINERROR:
      ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  // Per-state progress, cleared by every transition. DATATRAIN: ALIGN_TX_PERIODS more ALIGN
  // periods after the own START_REQ was answered.
  always_ff @(posedge clk) begin
    if (!rst_n || fsm.change) begin
      spc_q       <= SPC_QUIET;
      align_cnt_q <= '0;
      prbs_q      <= 1'b0;
    end else begin
      spc_q <= spc_d;
      if (align_count_en) begin
        align_cnt_q <= align_cnt_q + 1'b1;
        if (align_cnt_q == ALIGN_LAST) prbs_q <= 1'b1;
      end
    end
  end

  // Rate target, AFE rate and relock request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_tgt_q   <= RATE_GT2;
      afe_rate_q   <= RATE_GT2;
      relock_req_q <= 1'b0;
    end else begin
      relock_req_q <= relock_start && !fsm.change;
      if (relock_start && !fsm.change) afe_rate_q <= relock_rate;
      if (fsm.change && (fsm.state == LTSM_MBINIT_REPAIRMB)) rate_tgt_q <= rate_target;
      else if (fsm.change && (fsm.state_d == LTSM_MBTRAIN_SPEEDDEGRADE)) begin
        rate_tgt_q <= rate_e'(2'(afe_rate_q) - 2'd1);
      end
    end
  end

  assign fsm.afe_rate = afe_rate_q;
  assign fsm.rate_tgt = rate_tgt_q;
  assign afe_rate = afe_rate_q;
  assign afe_pll_relock_req = relock_req_q;
  assign prbs_next = prbs_q || ((fsm.state == LTSM_MBTRAIN_DATATRAIN) && req_answered &&
                                tx_align_wrap && (align_cnt_q == ALIGN_LAST));

endmodule
