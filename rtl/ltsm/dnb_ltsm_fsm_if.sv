// dnb_ltsm_fsm_if: signals between the units of the LTSM state machine (dnb_ltsm_fsm), all lclk.
// dnb_ltsm_fsm_core holds the state register and drives the state, the transition of this cycle
// and the conditions every unit shares; each state group unit (dnb_ltsm_fsm_init: RESET, SBINIT,
// MBINIT; dnb_ltsm_fsm_train: MBTRAIN and the PLL relock; dnb_ltsm_fsm_link: RETRAIN, LINKINIT,
// ACTIVE, L1, L2) returns the local exit of its states and its requests, which are 0 outside
// them; dnb_ltsm_fsm_error ranks the causes of TRAINERROR and owns that state. The transition
// (change, state_d) depends on every unit's exit within the cycle; no unit's exit depends on it,
// so the paths are free of combinational loops. Registers are updated at the clock edge after a
// transition (change); entry marks the first cycle of a state.
interface dnb_ltsm_fsm_if #(
    parameter int NM = 1  // number of modules
);
  import dnb_ltsm_pkg::*;

  // Core: current state, the transition of this cycle, attempt and shared conditions
  dnb_phy_pkg::ltsm_state_e state;
  logic entry;  // first cycle of the state
  logic change;  // a transition at the next edge
  dnb_phy_pkg::ltsm_state_e state_d;  // the state after the next edge
  logic [dnb_phy_pkg::ATTEMPT_W-1:0] attempt;
  logic [INFO_W-1:0] peer_info;  // fields of the partner's last REQ outside SBINIT
  logic main_done;  // the state's main handshake is complete
  logic mod_done;  // every per-module handshake of the state is complete
  logic [NM-1:0] res_mask;  // modules that send a RESULT_REQ in the state
  logic clk_lock_all;  // forwarded clock locked on every active module
  logic clk_lock_ok;  // RETRAIN: every active module locked, or some after the lock wait
  logic [3:0] mask4;  // active modules, 4 bits
  logic peer_lanes_ok;  // the partner's active lanes (peer_info width) equal the local ones
  logic st_expired;  // state timer expired
  logic wait_expired;  // wait timer expired

  // Sideband and mainband init unit
  exit_t init_exit;
  logic init_issue_req;
  logic [NM-1:0] init_issue_mreq;
  logic settle;  // SBINIT: SB_SETTLE started (the SBINIT timeout no longer applies)
  logic settle_start;  // SBINIT: the first module came up, start SB_SETTLE
  logic cal_relock_start;  // MBINIT.CAL: relock to 2 GT/s
  logic [dnb_phy_pkg::ATTEMPT_W-1:0] peer_attempt;  // partner's attempt of SBINIT_DONE_REQ

  // Mainband training unit (with the PLL relock of CAL and SPEEDCHANGE)
  exit_t train_exit;
  logic train_issue_req;
  logic [NM-1:0] train_issue_mreq;
  logic relock_expired;  // the relock timer expired
  dnb_pkg::rate_e afe_rate;  // current rate
  dnb_pkg::rate_e rate_tgt;  // SPEEDCHANGE and SPEEDDEGRADE target

  // Link init, active, retrain and low-power unit
  exit_t link_exit;
  logic link_issue_req;
  logic stall_start;  // ACTIVE: the stall handshake starts (state timer)
  logic [7:0] reason;  // RETRAIN_REQ reason
  logic own_l2;  // ACTIVE: the own PM_REQ asks L2

  // Train error unit
  exit_t error_exit;
  logic error_base;  // to TRAINERROR for a cause other than the partner's notify
  logic report;  // ... with an error report of report_code
  logic report_fail;  // ... of a local failure (module and lane in the context)
  dnb_reg_pkg::err_code_e report_code;
  logic to_error;  // the transition of this cycle goes to TRAINERROR
  exit_t exit_sel;  // the exit of the current state, from its unit

  modport core(
      output state, entry, change, state_d, attempt, peer_info, main_done, mod_done, res_mask,
      output clk_lock_all, clk_lock_ok, mask4, peer_lanes_ok, st_expired, wait_expired, to_error,
      output exit_sel,
      input init_exit, init_issue_req, init_issue_mreq, settle, settle_start, cal_relock_start,
      input peer_attempt, train_exit, train_issue_req, train_issue_mreq, afe_rate, rate_tgt,
      input link_exit, link_issue_req, stall_start, reason, own_l2, error_exit, error_base,
      input report, report_fail, report_code
  );

  modport init(
      input state, entry, change, state_d, attempt, main_done, mod_done, res_mask, mask4,
      input wait_expired, relock_expired, afe_rate,
      output init_exit, init_issue_req, init_issue_mreq, settle, settle_start, cal_relock_start,
      output peer_attempt
  );

  modport train(
      input state, entry, change, state_d, peer_info, main_done, mod_done, res_mask,
      input clk_lock_all, peer_lanes_ok, cal_relock_start,
      output train_exit, train_issue_req, train_issue_mreq, relock_expired, afe_rate, rate_tgt
  );

  modport link(
      input state, entry, change, state_d, peer_info, main_done, clk_lock_ok, mask4,
      input peer_lanes_ok, afe_rate,
      output link_exit, link_issue_req, stall_start, reason, own_l2
  );

  modport error(
      input state, entry, change, attempt, st_expired, wait_expired, settle, to_error, exit_sel,
      output error_exit, error_base, report, report_fail, report_code
  );

endinterface
