// dnb_ltsm_sva: bound checker of the link training state machine (dnb_ltsm), written from chapter
// "Link training state machine" and chapter "Sideband controller" (TRAIN header layout), bound
// into every dnb_d2d_top by dnb_tb_bind.sv. Checks:
// - the state is a code of ltsm_state_e, and every state change is one the chapter lists;
// - the attempt number changes only with the state;
// - a TRAIN message is acted on only in the state it names and, outside SBINIT, with the local
//   attempt number; the partner's TRAINERROR_NOTIFY is taken only when not older;
// - the TRAIN transmit handshake: tx_msg held stable while tx_valid waits for tx_ready; every
//   TRAIN message sent after SBINIT (but a TRAINERROR_NOTIFY, and outside TRAINERROR) names the
//   current state and attempt, or the state and attempt left at the last transition (a response
//   to a resent request of the handshake that led into the state, rule H2, or a message queued
//   before the transition);
// - afe_pll_relock_req is a one-cycle pulse, afe_rate changes only with it, never to the
//   reserved code; MBTRAIN.SPEEDCHANGE leaves for DATATRAIN no earlier than TMR_PLL_RELOCK (at
//   least PLL_LOCK_BLANK_CYCLES, 32) cycles after its relock request;
// - the RDI stall handshake: pl_stall_req stays up until lp_stall_ack or the end of ACTIVE, and
//   ACTIVE is left for RETRAIN, L1 or L2 only after lp_stall_ack;
// - partner reset: a partner restart (reset notice or SBINIT seen by the sideband controller)
//   in L1 or L2 is TRAINERROR in the next cycle, in ACTIVE after the stall handshake, within
//   PARTNER_RESET_STALL_CYCLES;
// - equalization: from MBINIT.REPAIRCLK to MBINIT.REPAIRMB every active module drives the 2 GT/s
//   presets of EQ_PRESET_M<m>, and in LINKINIT and ACTIVE the presets of the current rate;
// - module failover (section "Module failover"): in ACTIVE the active modules are 1, 2 or 4 of
//   the configuration; a failover event only at an exit of MBINIT.REPAIRMB (to SPEEDCHANGE) or
//   MBTRAIN.DATATRAIN (to MBTRAIN.REPAIR); the active mask shrinks only at such a failover and
//   grows only in MBTRAIN.DATATRAIN (a rejoin); a failed-over module has its reason set.
// Covergroups (sampled at every state change): every state, every transition the chapter lists;
// once per stay in ACTIVE (when the adapter has chosen the flit format) the rate x width x
// format, lanes replaced by spares, a width below
// the base width, a rate below the negotiated target (speed degrade) and reversed wiring; at
// every failover the new mask (module 0 alone, one higher module alone, two modules) and the
// reasons (lanes, valid, clock; found here or by the partner), and in ACTIVE a rejoin to all
// modules after a failover.
// +LTSM_TRACE prints state changes and the TRAIN messages sent and acted on.
module dnb_ltsm_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    input logic clk,
    input logic rst_n,
    // State and attempt
    input logic [4:0] state,
    input logic [7:0] attempt,
    // TRAIN class: messages acted on, the receive head, the transmit handshake
    input logic act,
    input logic notify,
    input logic [63:0] rx_hdr,
    input logic tx_valid,
    input logic tx_ready,
    input dnb_pkg::sb_msg_t tx_msg,
    // AFE rate and PLL, equalization
    input logic [1:0] afe_rate,
    input logic afe_pll_relock_req,
    input logic [dnb_reg_pkg::TIMER_W-1:0] pll_relock,
    input logic [CFG.num_modules*4-1:0] afe_tx_eq_preset,
    input logic [CFG.num_modules*4-1:0] afe_rx_eq_preset,
    input dnb_reg_pkg::ctrl_eq_t eq_ctrl,
    input logic [CFG.num_modules-1:0] module_active,
    // RDI stall handshake
    input logic sb_partner_restart,
    input logic pl_stall_req,
    input logic lp_stall_ack,
    // Link outcome for coverage
    input logic [1:0] width,
    input logic [1:0] base_width,
    input logic [1:0] rate_target,
    input logic [CFG.num_modules-1:0] reversed,
    input logic [CFG.num_modules-1:0][dnb_reg_pkg::SPARE_CNT_W-1:0] repaired,
    input logic [1:0] flit_fmt,
    // Module failover: the event, the failed-over modules and their reasons
    input logic failover_event,
    input logic [CFG.num_modules-1:0] fo_failed,
    input logic [CFG.num_modules-1:0][3:0] fo_reason
);

  localparam int NM = CFG.num_modules;
  // State codes of the chapter (ltsm_state_e), typed in from the state table.
  localparam logic [4:0] S_RESET = 5'd0;
  localparam logic [4:0] S_SBINIT = 5'd1;
  localparam logic [4:0] S_PARAM = 5'd2;
  localparam logic [4:0] S_CAL = 5'd3;
  localparam logic [4:0] S_REPAIRCLK = 5'd4;
  localparam logic [4:0] S_REPAIRVAL = 5'd5;
  localparam logic [4:0] S_REVERSAL = 5'd6;
  localparam logic [4:0] S_REPAIRMB = 5'd7;
  localparam logic [4:0] S_RETRAIN = 5'd8;
  localparam logic [4:0] S_SPEEDCHANGE = 5'd9;
  localparam logic [4:0] S_DATATRAIN = 5'd10;
  localparam logic [4:0] S_REPAIR = 5'd11;
  localparam logic [4:0] S_SPEEDDEGRADE = 5'd12;
  localparam logic [4:0] S_LINKINIT = 5'd13;
  localparam logic [4:0] S_ACTIVE = 5'd14;
  localparam logic [4:0] S_L1 = 5'd15;
  localparam logic [4:0] S_L2 = 5'd16;
  localparam logic [4:0] S_TRAINERROR = 5'd17;
  localparam logic [2:0] KIND_NOTIFY = 3'd7;
  localparam logic [1:0] RATE_RSVD = 2'd3;
  localparam logic [1:0] RATE_GT2 = 2'd0;
  localparam logic [31:0] LOCK_BLANK = 32'd32;
  // Chapter "Link training state machine", "Partner reset": the stall handshake part of the
  // bound (cause, stall request, the adapter's acknowledge at a flit boundary, transition).
  localparam int PARTNER_RESET_STALL_CYCLES = 25;

  // Transitions of chapter "Link training state machine" (state details), TRAINERROR from every
  // state but RESET.
  function automatic bit legal_step(logic [4:0] from, logic [4:0] to);
    if (to == S_TRAINERROR) return from != S_RESET && from != S_TRAINERROR;
    case (from)
      S_RESET: return to == S_SBINIT;
      S_SBINIT: return to == S_PARAM;
      S_PARAM: return to == S_CAL;
      S_CAL: return to == S_REPAIRCLK;
      S_REPAIRCLK: return to == S_REPAIRVAL;
      S_REPAIRVAL: return to == S_REVERSAL;
      S_REVERSAL: return to == S_REPAIRMB;
      S_REPAIRMB: return to == S_SPEEDCHANGE;
      S_RETRAIN: return to == S_DATATRAIN;
      S_SPEEDCHANGE: return to == S_DATATRAIN;
      S_DATATRAIN: return to == S_LINKINIT || to == S_REPAIR || to == S_SPEEDDEGRADE;
      S_REPAIR: return to == S_DATATRAIN;
      S_SPEEDDEGRADE: return to == S_SPEEDCHANGE;
      S_LINKINIT: return to == S_ACTIVE;
      S_ACTIVE: return to == S_RETRAIN || to == S_L1 || to == S_L2;
      S_L1: return to == S_RETRAIN;
      S_L2: return to == S_PARAM;
      S_TRAINERROR: return to == S_RESET;
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Support state
  // ---------------------------------------------------------------------------------------------
  logic [ 4:0] state_q;
  logic [ 7:0] attempt_q;
  logic [ 1:0] rate_q;
  logic        relock_q;
  logic        stalled_q;  // lp_stall_ack seen in this stay in ACTIVE
  logic [31:0] since_relock_q;  // cycles since the relock request of this SPEEDCHANGE
  logic        spc_relock_q;  // a relock was requested in this stay in SPEEDCHANGE
  logic        first_q;
  logic [ 4:0] left_state_q;  // state and attempt left at the last transition
  logic [ 7:0] left_attempt_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q        <= 1'b1;
      state_q        <= S_RESET;
      attempt_q      <= '0;
      rate_q         <= RATE_GT2;
      relock_q       <= 1'b0;
      stalled_q      <= 1'b0;
      since_relock_q <= '0;
      spc_relock_q   <= 1'b0;
      left_state_q   <= S_RESET;
      left_attempt_q <= '0;
    end else begin
      if (!first_q && state != state_q) begin
        left_state_q   <= state_q;
        left_attempt_q <= attempt_q;
      end
      first_q   <= 1'b0;
      state_q   <= state;
      attempt_q <= attempt;
      rate_q    <= afe_rate;
      relock_q  <= afe_pll_relock_req;
      if (state != S_ACTIVE) stalled_q <= 1'b0;
      else if (lp_stall_ack) stalled_q <= 1'b1;
      if (state != S_SPEEDCHANGE) spc_relock_q <= 1'b0;
      else if (afe_pll_relock_req) spc_relock_q <= 1'b1;
      if (afe_pll_relock_req) since_relock_q <= 32'd1;
      else if (since_relock_q != '1) since_relock_q <= since_relock_q + 32'd1;
    end
  end

  // Fields of the receive head (chapter "Sideband controller", header and TRAIN codes)
  logic [4:0] rx_state;
  logic [2:0] rx_kind;
  logic [7:0] rx_attempt;
  logic [7:0] rx_d;
  assign rx_state   = rx_hdr[11:7];
  assign rx_kind    = rx_hdr[6:4];
  assign rx_attempt = rx_hdr[19:12];
  assign rx_d       = rx_attempt - attempt;

  // Fields of the message sent, and the state and attempt left (state_q in the first cycle of a
  // state, the register after it).
  logic [4:0] tx_state;
  logic [2:0] tx_kind;
  logic [7:0] tx_attempt;
  logic [4:0] left_state;
  logic [7:0] left_attempt;
  assign tx_state     = tx_msg.hdr[11:7];
  assign tx_kind      = tx_msg.hdr[6:4];
  assign tx_attempt   = tx_msg.hdr[19:12];
  assign left_state   = (!first_q && state != state_q) ? state_q : left_state_q;
  assign left_attempt = (!first_q && state != state_q) ? attempt_q : left_attempt_q;

  logic [31:0] relock_floor;
  assign relock_floor = (32'(pll_relock) > LOCK_BLANK) ? 32'(pll_relock) : LOCK_BLANK;

  // Presets a module must drive in the current state: the 2 GT/s ones from REPAIRCLK to
  // REPAIRMB, those of the current rate in LINKINIT and ACTIVE; 1 when they do.
  function automatic bit eq_ok(int m, logic [1:0] r);
    return afe_tx_eq_preset[m*4+:4] == eq_ctrl.tx_preset[m][r] &&
        afe_rx_eq_preset[m*4+:4] == eq_ctrl.rx_preset[m][r];
  endfunction

  logic eq_good;
  always_comb begin
    eq_good = 1'b1;
    for (int m = 0; m < NM; m++) begin
      if (module_active[m]) begin
        if (state_q inside {[S_REPAIRCLK : S_REPAIRMB]} && state == state_q) begin
          if (!eq_ok(m, RATE_GT2)) eq_good = 1'b0;
        end
        if ((state_q == S_LINKINIT || state_q == S_ACTIVE) && state == state_q) begin
          if (!eq_ok(m, afe_rate)) eq_good = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state <= S_TRAINERROR)
  else $error("dnb_ltsm_sva: illegal LTSM state code %0d", state);

  a_step_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !first_q && state != state_q |-> legal_step(
      state_q, state
  ))
  else $error("dnb_ltsm_sva: LTSM transition %0d -> %0d not in the chapter", state_q, state);

  a_attempt_with_state :
  assert property (
      @(posedge clk) disable iff (!rst_n) !first_q && attempt != attempt_q |-> state != state_q)
  else $error("dnb_ltsm_sva: attempt changed without a state change");

  a_act_in_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   act |-> rx_state == state && (state == S_SBINIT || rx_attempt == attempt))
  else
    $error(
        "dnb_ltsm_sva: message of state %0d attempt %0d acted on in state %0d attempt %0d",
        rx_state,
        rx_attempt,
        state,
        attempt
    );

  a_notify_not_older :
  assert property (@(posedge clk) disable iff (!rst_n)
                   notify |-> rx_kind == KIND_NOTIFY && !rx_d[7] && state != S_TRAINERROR)
  else $error("dnb_ltsm_sva: TRAINERROR_NOTIFY taken that is older or in TRAINERROR");

  a_tx_hold :
  assert
      property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_msg
  ))
  else $error("dnb_ltsm_sva: TRAIN transmit message withdrawn or changed before tx_ready");

  a_tx_state :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_ready &&
                   tx_kind != KIND_NOTIFY && !(state inside {S_RESET, S_SBINIT, S_TRAINERROR}) |->
                   (tx_state == state && tx_attempt == attempt) ||
                   (tx_state == left_state && tx_attempt == left_attempt))
  else
    $error(
        "dnb_ltsm_sva: TRAIN message of state %0d attempt %0d sent in state %0d attempt %0d",
        tx_state,
        tx_attempt,
        state,
        attempt
    );

  a_relock_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) afe_pll_relock_req |=> !afe_pll_relock_req)
  else $error("dnb_ltsm_sva: afe_pll_relock_req longer than one cycle");

  a_rate_with_relock :
  assert property (
      @(posedge clk) disable iff (!rst_n) !first_q && afe_rate != rate_q |-> afe_pll_relock_req)
  else $error("dnb_ltsm_sva: afe_rate changed from %0d to %0d without a relock", rate_q, afe_rate);

  a_rate_code :
  assert property (@(posedge clk) disable iff (!rst_n) afe_rate != RATE_RSVD)
  else $error("dnb_ltsm_sva: reserved afe_rate");

  a_relock_floor :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == S_SPEEDCHANGE &&
                   state == S_DATATRAIN && spc_relock_q |-> since_relock_q >= relock_floor)
  else
    $error(
        "dnb_ltsm_sva: SPEEDCHANGE left %0d cycles after its relock request, floor %0d",
        since_relock_q,
        relock_floor
    );

  a_stall_held :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_ACTIVE && pl_stall_req &&
                   !lp_stall_ack |=> pl_stall_req || state != S_ACTIVE)
  else $error("dnb_ltsm_sva: pl_stall_req dropped before lp_stall_ack");

  a_leave_after_stall :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == S_ACTIVE &&
                   state inside {S_RETRAIN, S_L1, S_L2} |-> stalled_q)
  else $error("dnb_ltsm_sva: ACTIVE left for state %0d without the stall handshake", state);

  a_partner_reset_pm :
  assert property (@(posedge clk) disable iff (!rst_n) sb_partner_restart &&
                   state inside {S_L1, S_L2} |=> state == S_TRAINERROR)
  else $error("dnb_ltsm_sva: partner reset in L1 or L2 not followed by TRAINERROR");

  a_partner_reset_active :
  assert property (@(posedge clk) disable iff (!rst_n) sb_partner_restart &&
                   state == S_ACTIVE |-> ##[1:PARTNER_RESET_STALL_CYCLES] state == S_TRAINERROR)
  else $error("dnb_ltsm_sva: partner reset in ACTIVE not followed by TRAINERROR in time");

  a_eq_presets :
  assert property (@(posedge clk) disable iff (!rst_n) eq_good)
  else
    $error(
        "dnb_ltsm_sva: equalization presets TX 0x%0h RX 0x%0h do not match EQ_PRESET in state %0d",
        afe_tx_eq_preset,
        afe_rx_eq_preset,
        state
    );

  // ---------------------------------------------------------------------------------------------
  // Trace (plusarg +LTSM_TRACE): state changes, TRAIN messages sent, acted on and notifies taken,
  // with the code fields of chapter "Sideband controller" (state [11:7], kind [6:4], attempt
  // [19:12]) and the payload bits [31:24].
  // ---------------------------------------------------------------------------------------------
  bit trace_on;
  initial trace_on = $test$plusargs("LTSM_TRACE");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (!first_q && state != state_q) begin
        $display("[%0t] %m: state %0d -> %0d attempt %0d", $time, state_q, state, attempt);
      end
      if (tx_valid && tx_ready) begin
        $display("[%0t] %m: sent state %0d kind %0d attempt %0d bits[31:24] 0x%02h data %s", $time,
                 tx_msg.hdr[11:7], tx_msg.hdr[6:4], tx_msg.hdr[19:12], tx_msg.hdr[31:24],
                 tx_msg.has_data ? $sformatf("0x%016h", tx_msg.data) : "none");
      end
      if (act || notify) begin
        $display("[%0t] %m: %s state %0d kind %0d attempt %0d bits[31:24] 0x%02h", $time,
                 notify ? "notify" : "acted on", rx_state, rx_kind, rx_attempt, rx_hdr[31:24]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------------------------
  logic [9:0] step;
  logic       any_spare;
  logic       degraded;
  logic       any_reversed;
  assign step = {state_q, state};
  always_comb begin
    any_spare = 1'b0;
    for (int m = 0; m < NM; m++) if (module_active[m] && repaired[m] != '0) any_spare = 1'b1;
  end
  assign degraded = afe_rate < rate_target;
  // The flit format is known once the adapter has finished its parameter exchange after the
  // LTSM reached ACTIVE: one sample per stay in ACTIVE, at the first cycle with a format.
  logic outcome_done_q;
  logic outcome_now;
  assign outcome_now = state == S_ACTIVE && flit_fmt != 2'd3 && !outcome_done_q;
  always_ff @(posedge clk) begin
    if (!rst_n || state != S_ACTIVE) outcome_done_q <= 1'b0;
    else if (outcome_now) outcome_done_q <= 1'b1;
  end
  assign any_reversed = (reversed & module_active) != '0;

  covergroup cg_state @(posedge clk);
    option.per_instance = 1;
    cp_state: coverpoint state iff (rst_n && state != state_q) {
      bins reset = {S_RESET};
      bins sbinit = {S_SBINIT};
      bins param = {S_PARAM};
      bins cal = {S_CAL};
      bins repairclk = {S_REPAIRCLK};
      bins repairval = {S_REPAIRVAL};
      bins reversal = {S_REVERSAL};
      bins repairmb = {S_REPAIRMB};
      bins retrain = {S_RETRAIN};
      bins speedchange = {S_SPEEDCHANGE};
      bins datatrain = {S_DATATRAIN};
      bins repair = {S_REPAIR};
      bins speeddegrade = {S_SPEEDDEGRADE};
      bins linkinit = {S_LINKINIT};
      bins active = {S_ACTIVE};
      bins l1 = {S_L1};
      bins l2 = {S_L2};
      bins trainerror = {S_TRAINERROR};
    }
    cp_step: coverpoint step iff (rst_n && !first_q && state != state_q) {
      bins reset_sbinit = {{S_RESET, S_SBINIT}};
      bins sbinit_param = {{S_SBINIT, S_PARAM}};
      bins param_cal = {{S_PARAM, S_CAL}};
      bins cal_repairclk = {{S_CAL, S_REPAIRCLK}};
      bins repairclk_repairval = {{S_REPAIRCLK, S_REPAIRVAL}};
      bins repairval_reversal = {{S_REPAIRVAL, S_REVERSAL}};
      bins reversal_repairmb = {{S_REVERSAL, S_REPAIRMB}};
      bins repairmb_speedchange = {{S_REPAIRMB, S_SPEEDCHANGE}};
      bins retrain_datatrain = {{S_RETRAIN, S_DATATRAIN}};
      bins speedchange_datatrain = {{S_SPEEDCHANGE, S_DATATRAIN}};
      bins datatrain_linkinit = {{S_DATATRAIN, S_LINKINIT}};
      bins datatrain_repair = {{S_DATATRAIN, S_REPAIR}};
      bins datatrain_speeddegrade = {{S_DATATRAIN, S_SPEEDDEGRADE}};
      bins repair_datatrain = {{S_REPAIR, S_DATATRAIN}};
      bins speeddegrade_speedchange = {{S_SPEEDDEGRADE, S_SPEEDCHANGE}};
      bins linkinit_active = {{S_LINKINIT, S_ACTIVE}};
      bins active_retrain = {{S_ACTIVE, S_RETRAIN}};
      bins active_l1 = {{S_ACTIVE, S_L1}};
      bins active_l2 = {{S_ACTIVE, S_L2}};
      bins l1_retrain = {{S_L1, S_RETRAIN}};
      bins l2_param = {{S_L2, S_PARAM}};
      bins trainerror_reset = {{S_TRAINERROR, S_RESET}};
      bins sbinit_trainerror = {{S_SBINIT, S_TRAINERROR}};
      bins param_trainerror = {{S_PARAM, S_TRAINERROR}};
      bins cal_trainerror = {{S_CAL, S_TRAINERROR}};
      bins repairclk_trainerror = {{S_REPAIRCLK, S_TRAINERROR}};
      bins repairval_trainerror = {{S_REPAIRVAL, S_TRAINERROR}};
      bins reversal_trainerror = {{S_REVERSAL, S_TRAINERROR}};
      bins repairmb_trainerror = {{S_REPAIRMB, S_TRAINERROR}};
      bins retrain_trainerror = {{S_RETRAIN, S_TRAINERROR}};
      bins speedchange_trainerror = {{S_SPEEDCHANGE, S_TRAINERROR}};
      bins datatrain_trainerror = {{S_DATATRAIN, S_TRAINERROR}};
      bins repair_trainerror = {{S_REPAIR, S_TRAINERROR}};
      bins speeddegrade_trainerror = {{S_SPEEDDEGRADE, S_TRAINERROR}};
      bins linkinit_trainerror = {{S_LINKINIT, S_TRAINERROR}};
      bins active_trainerror = {{S_ACTIVE, S_TRAINERROR}};
      bins l1_trainerror = {{S_L1, S_TRAINERROR}};
      bins l2_trainerror = {{S_L2, S_TRAINERROR}};
    }
  endgroup

  // Outcome of each training, sampled once per stay in ACTIVE.
  covergroup cg_outcome @(posedge clk);
    option.per_instance = 1;
    cp_rate: coverpoint afe_rate iff (rst_n && outcome_now) {
      bins gt2 = {2'd0}; bins gt4 = {2'd1}; bins gt8 = {2'd2};
    }
    cp_width: coverpoint width iff (rst_n && outcome_now) {
      bins full = {2'd0}; bins half = {2'd1}; bins quarter = {2'd2};
    }
    cp_format: coverpoint flit_fmt iff (rst_n && outcome_now) {
      bins raw = {2'd0}; bins f68 = {2'd1}; bins f256 = {2'd2};
    }
    cp_spare: coverpoint any_spare iff (rst_n && outcome_now);
    cp_narrowed: coverpoint (width > base_width) iff (rst_n && outcome_now);
    cp_degraded: coverpoint degraded iff (rst_n && outcome_now);
    cp_reversed: coverpoint any_reversed iff (rst_n && outcome_now);
    x_rate_width_format: cross cp_rate, cp_width, cp_format;
  endgroup

  // ---- Module failover --------------------------------------------------------------------
  logic [NM-1:0] active_q;
  logic          failed_once_q;
  always_ff @(posedge clk) begin
    active_q <= module_active;
    if (!rst_n || state == S_RESET) failed_once_q <= 1'b0;
    else if (failover_event) failed_once_q <= 1'b1;
  end

  function automatic bit count_legal(logic [NM-1:0] act);
    int c;
    c = $countones(act);
    return c == 1 || c == 2 || c == 4;
  endfunction

  a_failover_active_count :
  assert property (@(posedge clk) disable iff (!rst_n) state == S_ACTIVE |-> count_legal(
      module_active
  ))
  else $error("dnb_ltsm_sva: ACTIVE on %0d modules", $countones(module_active));

  a_failover_event_exit :
  assert property (@(posedge clk) disable iff (!rst_n) failover_event |-> ($past(
      state
  ) == S_REPAIRMB && state == S_SPEEDCHANGE) || ($past(
      state
  ) == S_DATATRAIN && state == S_REPAIR))
  else $error("dnb_ltsm_sva: a failover event outside an exit of REPAIRMB or DATATRAIN");

  // A module leaves the active mask only in the map build after a failover (REPAIR or
  // SPEEDCHANGE entered from the failover exit), never in ACTIVE or LINKINIT.
  a_failover_shrink :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ((active_q & ~module_active) != '0) && state != S_RESET &&
      state != S_PARAM |-> state inside {S_REPAIR, S_SPEEDCHANGE, S_CAL})
  else $error("dnb_ltsm_sva: an active module left the mask outside a failover map build");

  // A module joins the active mask only at a rejoin in DATATRAIN (or at the negotiation).
  a_failover_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ((module_active & ~active_q) != '0) |-> state inside {S_DATATRAIN, S_CAL, S_PARAM, S_RESET})
  else $error("dnb_ltsm_sva: a module joined the mask outside DATATRAIN");

  for (genvar m = 0; m < NM; m++) begin : g_fo_reason
    a_failover_reason :
    assert property (@(posedge clk) disable iff (!rst_n) fo_failed[m] |-> fo_reason[m][2:0] != '0)
    else $error("dnb_ltsm_sva: module %0d failed over without a reason", m);
  end

  logic [3:0] fo_mask4;
  logic [3:0] fo_reasons_seen;
  assign fo_mask4 = 4'(module_active);
  always_comb begin
    fo_reasons_seen = '0;
    for (int m = 0; m < NM; m++) begin
      if (fo_failed[m]) fo_reasons_seen = fo_reason[m];
    end
  end

  // Sampled one cycle after the failover event (the reasons are registered with it) and while
  // the new mask is in place from the map build on.
  logic fo_sample_q;
  logic fo_mask_q;
  always_ff @(posedge clk) begin
    fo_sample_q <= rst_n && failover_event;
    if (!rst_n || failover_event) fo_mask_q <= rst_n && failover_event;
    else if (state == S_ACTIVE) fo_mask_q <= 1'b0;
  end

  covergroup cg_failover @(posedge clk);
    option.per_instance = 1;
    cp_mask: coverpoint fo_mask4 iff (rst_n && fo_mask_q && state == S_ACTIVE) {
      bins module0 = {4'b0001};
      bins higher_one = {4'b0010, 4'b0100, 4'b1000};
      bins two = {4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100};
    }
    cp_reason: coverpoint fo_reasons_seen iff (rst_n && fo_sample_q) {
      bins lanes = {4'h1};
      bins valid = {4'h2};
      bins clock = {4'h3};
      bins partner_lanes = {4'h9};
      bins partner_valid = {4'hA};
    }
    cp_rejoin: coverpoint (module_active == NM'('1))
        iff (rst_n && failed_once_q && state == S_ACTIVE && NM > 1) {
      bins all = {1'b1};
    }
  endgroup

  cg_state    u_cg_state = new();
  cg_outcome  u_cg_outcome = new();
  cg_failover u_cg_failover = new();

endmodule
