// dnb_ltsm_fsm_core: state register and transition of the link training state machine.
//
// Function: takes the local exit of the current state from the unit that owns it (dnb_ltsm_fsm_if)
//   and the TRAINERROR causes ranked by dnb_ltsm_fsm_error, and forms the next state: a
//   transition that is not caused by a message pop blocks the pop of that cycle (hold), so a
//   message is always judged in the state that takes it; the partner's TRAINERROR_NOTIFY is taken
//   only in a cycle without another transition. It keeps the state, entry flag, training attempt
//   (A1 at the exit of SBINIT, A2 at every backward transition) and retrain path, the partner's
//   last REQ fields, the state timer and the wait timer (SB_SETTLE, CAL_WAIT, TRAINERROR hold),
//   and drives the effects of a transition on the lane map, results and negotiation, the
//   messages acted on, the requests to the handshake engine and the fields of the main REQ.
// Latency: a transition takes effect at the next clock edge; entry_q marks the first cycle.
// Handshakes: none of its own.
module dnb_ltsm_fsm_core #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // Register block: state timeouts
    input  logic                     [  dnb_reg_pkg::TIMER_W-1:0] sbinit_timeout,
    input  logic                     [  dnb_reg_pkg::TIMER_W-1:0] mbinit_timeout,
    input  logic                     [  dnb_reg_pkg::TIMER_W-1:0] mbtrain_timeout,
    input  logic                     [  dnb_reg_pkg::TIMER_W-1:0] linkinit_timeout,
    // AFE status (synchronized)
    input  logic                     [       CFG.num_modules-1:0] rx_clk_lock,
    // State
    output dnb_phy_pkg::ltsm_state_e                              state,
    output dnb_phy_pkg::ltsm_state_e                              state_next,
    output logic                                                  state_change,
    output logic                                                  entry,
    output logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] attempt,
    output logic                                                  retrain_path_next,
    // Received messages
    input  logic                                                  act,
    input  logic                     [                       2:0] act_kind,
    input  logic                     [  dnb_ltsm_pkg::INFO_W-1:0] act_info,
    input  logic                                                  notify,
    output logic                                                  hold,
    // Handshake engine
    input  logic                                                  req_answered,
    input  logic                                                  peer_req,
    input  logic                                                  rsp_pending,
    input  logic                     [       CFG.num_modules-1:0] mreq_answered,
    input  logic                     [       CFG.num_modules-1:0] peer_mreq,
    input  logic                     [       CFG.num_modules-1:0] mrsp_pending,
    output logic                                                  issue_req,
    output logic                     [       CFG.num_modules-1:0] issue_mreq,
    output logic                                                  issue_notify,
    output logic                     [  dnb_ltsm_pkg::INFO_W-1:0] req_info,
    output logic                     [  dnb_ltsm_pkg::INFO_W-1:0] result_info,
    // Negotiation
    output logic                                                  neg_sample,
    output logic                                                  neg_clear,
    output logic                                                  neg_compute,
    input  dnb_pkg::width_e                                       base_width,
    input  logic                     [  dnb_ltsm_pkg::LCNT_W-1:0] peer_phys_lanes,
    // Results
    output logic                                                  start_compare,
    output logic                                                  peer_result,
    input  logic                     [                       3:0] local_mask_a,
    input  logic                     [                       3:0] local_mask_b,
    input  dnb_phy_pkg::verdict_e                                 link_verdict,
    output logic                                                  f_clear,
    output logic                                                  f_save,
    output logic                                                  f_restore,
    // Lane map
    output logic                                                  map_clear,
    output logic                                                  map_set_base,
    output logic                                                  map_apply,
    output logic                                                  map_restore,
    output dnb_pkg::width_e                                       apply_width,
    input  dnb_pkg::width_e                                       width,
    input  logic                     [       CFG.num_modules-1:0] module_active,
    // Module failover: modules powered on (active, or rejoining in RETRAIN), the end of the
    // receive clock wait of RETRAIN
    input  logic                     [       CFG.num_modules-1:0] lock_mask,
    input  logic                                                  lock_wait_over,
    // Units of the state machine
           dnb_ltsm_fsm_if.core                                   fsm
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;
  import dnb_reg_pkg::TIMER_W;

  localparam int NM = CFG.num_modules;
  localparam logic [LCNT_W-1:0] N = LCNT_W'(CFG.lanes);
  localparam int WAIT_W = 9;  // the fixed waits: at most 256 cycles
  localparam logic [WAIT_W-1:0] WAIT_CAL = WAIT_W'(CAL_WAIT_CYCLES);
  localparam logic [WAIT_W-1:0] WAIT_SETTLE = WAIT_W'(SB_SETTLE_CYCLES);
  localparam logic [WAIT_W-1:0] WAIT_HOLD = WAIT_W'(TRAINERROR_HOLD_CYCLES);

  if (TRAINERROR_HOLD_CYCLES >= 2 ** WAIT_W || SB_SETTLE_CYCLES >= 2 ** WAIT_W ||
      CAL_WAIT_CYCLES >= 2 ** WAIT_W) begin : g_bad_waits
    $error("dnb_ltsm_fsm_core: a fixed wait does not fit the wait timer");
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  ltsm_state_e                 state_q;
  logic                        entry_q;
  logic        [ATTEMPT_W-1:0] attempt_q;
  logic                        path_q;  // on the retrain path: pl_state_sts RETRAIN until ACTIVE
  logic        [   INFO_W-1:0] peer_info_q;

  // ---------------------------------------------------------------------------------------------
  // Conditions shared by the units
  // ---------------------------------------------------------------------------------------------

  // Active lanes of the partner's width code equal to the local ones (a mixed pair runs different
  // width codes on the same number of lanes).
  function automatic logic lanes_match(logic [1:0] peer_width_code);
    return (peer_phys_lanes >> peer_width_code) == (N >> 2'(width));
  endfunction

  assign fsm.state = state_q;
  assign fsm.entry = entry_q;
  assign fsm.attempt = attempt_q;
  assign fsm.peer_info = peer_info_q;
  assign fsm.clk_lock_all = (rx_clk_lock | ~lock_mask) == '1;
  // A module whose forwarded clock does not lock within the wait goes on unlocked and fails its
  // alignment in DATATRAIN, where the module failover takes it out.
  assign
      fsm.clk_lock_ok = fsm.clk_lock_all || (lock_wait_over && ((rx_clk_lock & lock_mask) != '0));
  assign fsm.main_done = req_answered && peer_req && !rsp_pending;
  assign fsm.res_mask = is_record_state(state_q) ? module_active : NM'(1);
  assign fsm.mod_done = ((mreq_answered | ~fsm.res_mask) == '1) &&
      ((peer_mreq | ~fsm.res_mask) == '1) && (mrsp_pending == '0);
  assign fsm.mask4 = 4'(module_active);
  assign fsm.peer_lanes_ok = lanes_match(peer_info_q[INFO_WIDTH_LSB+:2]);

  // Requests of the state's unit (each is 0 outside its states).
  assign issue_req = fsm.init_issue_req || fsm.train_issue_req || fsm.link_issue_req;
  assign issue_mreq = fsm.init_issue_mreq | fsm.train_issue_mreq;

  // Message acted on in the current state: the handshake engine answers it; these start the work.
  assign neg_compute = act && (act_kind == TK_REQ) && (state_q == LTSM_MBINIT_PARAM) && !peer_req;
  assign start_compare = act && (act_kind == TK_REQ) && is_pattern_state(state_q) && !peer_req;
  assign peer_result = act && (act_kind == TK_RESULT_REQ) && is_pattern_state(state_q);

  // ---------------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------------

  ltsm_state_e state_base_d;
  logic        change_base;
  ltsm_state_e state_d;
  logic        change;
  logic        send_notify;

  always_comb begin
    if (is_init_state(state_q)) fsm.exit_sel = fsm.init_exit;
    else if (is_train_state(state_q)) fsm.exit_sel = fsm.train_exit;
    else if (is_link_state(state_q)) fsm.exit_sel = fsm.link_exit;
    else fsm.exit_sel = fsm.error_exit;
  end

  // Transitions not caused by a message pop: a TRAINERROR cause, else the local exit.
  always_comb begin
    state_base_d = state_q;
    if (fsm.error_base) state_base_d = LTSM_TRAINERROR;
    else if (fsm.exit_sel.go) state_base_d = fsm.exit_sel.go_state;
  end

  assign change_base = fsm.error_base || (state_base_d != state_q);

  // A transition of another cause blocks the pops of this cycle; the partner's TRAINERROR_NOTIFY
  // is therefore popped only in a cycle without another transition.
  assign hold = change_base;
  assign change = change_base || notify;
  assign fsm.to_error = fsm.error_base || (!change_base && notify);
  assign state_d = (!change_base && notify) ? LTSM_TRAINERROR : state_base_d;
  assign send_notify = !(!change_base && notify);
  assign fsm.change = change;
  assign fsm.state_d = state_d;

  // ---------------------------------------------------------------------------------------------
  // Attempt number and retrain path
  // ---------------------------------------------------------------------------------------------

  logic                 attempt_inc;
  logic [ATTEMPT_W-1:0] attempt_d;
  logic                 path_d;

  // A2: ACTIVE or L1 to RETRAIN, L2 to MBINIT.PARAM, REPAIR to DATATRAIN, SPEEDDEGRADE to
  // SPEEDCHANGE.
  assign attempt_inc = change && (state_d < state_q) && (state_d != LTSM_TRAINERROR) &&
      (state_d != LTSM_RESET);

  always_comb begin
    attempt_d = attempt_q;
    if (change && (state_q == LTSM_SBINIT) && (state_d == LTSM_MBINIT_PARAM)) begin
      attempt_d = attempt_newer(attempt_q, fsm.peer_attempt) + 1'b1;
    end else if (attempt_inc) begin
      attempt_d = attempt_q + 1'b1;
    end
  end

  always_comb begin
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

  // ---------------------------------------------------------------------------------------------
  // Effects of a transition on the lane map, the results and the negotiation
  // ---------------------------------------------------------------------------------------------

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
  assign issue_notify = change && fsm.to_error && send_notify;

  // ---------------------------------------------------------------------------------------------
  // State timer and wait timer
  // ---------------------------------------------------------------------------------------------

  logic [TIMER_W-1:0] st_value;
  logic               st_start;
  logic               wait_start;
  logic [ WAIT_W-1:0] wait_value;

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

  assign st_start = (entry_q && state_has_timer(state_q)) || fsm.stall_start;

  always_comb begin
    wait_start = 1'b0;
    wait_value = WAIT_CAL;
    if (fsm.settle_start) begin
      wait_start = 1'b1;
      wait_value = WAIT_SETTLE;
    end else if (entry_q && (state_q == LTSM_TRAINERROR)) begin
      wait_start = 1'b1;
      wait_value = WAIT_HOLD;
    end else if (entry_q && (state_q == LTSM_MBINIT_CAL)) begin
      wait_start = 1'b1;
    end
  end

  (* maybe_unused *)logic unused_running;
  logic st_running;
  logic wait_running;

  dnb_ltsm_timer #(
      .W(TIMER_W)
  ) u_state_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (st_start && !change),
      .value  (st_value),
      .stop   (change),
      .expired(fsm.st_expired),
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
      .expired(fsm.wait_expired),
      .running(wait_running)
  );

  assign unused_running = st_running ^ wait_running;

  // ---------------------------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= LTSM_RESET;
      entry_q   <= 1'b1;
      attempt_q <= '0;
      path_q    <= 1'b0;
    end else begin
      state_q   <= state_d;
      entry_q   <= change;
      attempt_q <= attempt_d;
      path_q    <= path_d;
    end
  end

  // The partner's fields of its last REQ outside SBINIT (rate, width, mask, PM request).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peer_info_q <= '0;
    end else if (act && (act_kind == TK_REQ) && (state_q != LTSM_SBINIT)) begin
      peer_info_q <= act_info;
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

  // Fields of the main REQ of the current state.
  always_comb begin
    req_info = '0;
    if (state_q == LTSM_RETRAIN) begin
      req_info[INFO_REASON_LSB+:8] = fsm.reason;
    end else if (state_q == LTSM_MBTRAIN_SPEEDCHANGE) begin
      req_info[INFO_RATE_LSB+:2] = fsm.afe_rate;
    end else if (state_q == LTSM_MBTRAIN_REPAIR) begin
      req_info[INFO_WIDTH_LSB+:2] = width;
    end else if (state_q == LTSM_MBTRAIN_SPEEDDEGRADE) begin
      req_info[INFO_RATE_LSB+:2] = fsm.rate_tgt;
    end else if (state_q == LTSM_LINKINIT) begin
      req_info[INFO_RATE_LSB+:2]  = fsm.afe_rate;
      req_info[INFO_WIDTH_LSB+:2] = width;
      req_info[INFO_MASK2_LSB+:4] = fsm.mask4;
    end else if (state_q == LTSM_ACTIVE) begin
      req_info[INFO_PM_LSB] = fsm.own_l2;
    end
  end

  // Fields of the one RESULT_REQ of REPAIRCLK, REPAIRVAL and REVERSAL.
  always_comb begin
    result_info                    = '0;
    result_info[INFO_MASK_LSB+:4]  = local_mask_a;
    result_info[INFO_MASK2_LSB+:4] = local_mask_b;
  end

endmodule
