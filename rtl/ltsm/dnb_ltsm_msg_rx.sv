// dnb_ltsm_msg_rx: acceptance of the TRAIN message at the head of the sideband receive queue.
//
// Function: applies the message acceptance table of chapter "Link training state machine" to the
//   head message, with d = (message attempt - local attempt) mod 256 and st = code[7:3]: leave it
//   (RESET), flush it (stale, at SBINIT entry and in TRAINERROR), act on it in SBINIT when it is of
//   SBINIT, act on a TRAINERROR_NOTIFY of d 0..127, answer again a REQ of the handshake that led
//   into the current state (its state and attempt, rule H2; it waits while the answer slot is
//   busy), discard an older attempt or an earlier state (stale), act on d = 0 of the current
//   state, and otherwise let it wait at the head. A waiting message of a later state or newer
//   attempt signals the implied response (rule H3). The two "leave it and exit" rows (RETRAIN_REQ
//   of d = 1 in ACTIVE or L1, PARAM_REQ of d = 1 in L2) are reported as leave_retrain and
//   leave_param. A pop happens only when hold is low (the state does not change in this cycle),
//   so every message is judged in the state that takes it.
// Latency: combinational; rx_ready and the action pulses are in the same cycle.
// Handshakes: sb_train rx side (pop = rx_valid && rx_ready).
module dnb_ltsm_msg_rx (
    // Head of the TRAIN receive queue
    input  logic                                                  rx_valid,
    input  dnb_pkg::sb_msg_t                                      rx_msg,
    output logic                                                  rx_ready,
    // LTSM context
    input  dnb_phy_pkg::ltsm_state_e                              state,
    input  logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] attempt,
    input  logic                                                  flush,
    input  logic                                                  hold,
    input  logic                                                  start_ok,
    // The handshake that led into the current state (state left and its attempt), answer slot
    input  logic                                                  prev_valid,
    input  dnb_phy_pkg::ltsm_state_e                              prev_state,
    input  logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] prev_attempt,
    input  logic                                                  again_ready,
    // Actions
    output logic                                                  act,
    output logic                     [                       2:0] act_kind,
    output logic                     [   dnb_ltsm_pkg::MOD_W-1:0] act_module,
    output logic                     [  dnb_ltsm_pkg::INFO_W-1:0] act_info,
    output logic                     [                      63:0] act_data,
    output logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] act_attempt,
    output logic                                                  notify,
    output logic                                                  again,
    output logic                                                  stale,
    output logic                     [dnb_phy_pkg::ATTEMPT_W-1:0] stale_attempt,
    output logic                                                  implied,
    output logic                                                  leave_retrain,
    output logic                                                  leave_param
);

  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam logic [ATTEMPT_W-1:0] D_ONE = 1;

  sb_hdr_t                     hdr;
  ltsm_state_e                 st;
  logic        [          2:0] kind;
  logic        [ATTEMPT_W-1:0] d;
  logic                        d_zero;
  logic                        d_one;
  logic                        d_older;
  logic                        is_notify;
  logic                        prev_req;

  assign hdr = sb_hdr_t'(rx_msg.hdr);
  assign st = train_code_state(hdr.code);
  assign kind = hdr.code[2:0];
  assign d = hdr.attempt - attempt;
  assign d_zero = (d == '0);
  assign d_one = (d == D_ONE);
  assign d_older = d[ATTEMPT_W-1];
  assign is_notify = (hdr.code == SB_TRAINERROR_NOTIFY);

  // A REQ or RESULT_REQ of the handshake that led into the current state: its partner resends it
  // because the response was lost.
  assign prev_req = prev_valid && (st == prev_state) && (hdr.attempt == prev_attempt) &&
      ((kind == TK_REQ) || (kind == TK_RESULT_REQ));

  // Decision of the first matching row.
  logic pop_act;
  logic pop_stale;
  logic pop_notify;
  logic pop_again;
  logic wait_implied;

  always_comb begin
    pop_act       = 1'b0;
    pop_stale     = 1'b0;
    pop_notify    = 1'b0;
    pop_again     = 1'b0;
    wait_implied  = 1'b0;
    leave_retrain = 1'b0;
    leave_param   = 1'b0;
    if (!rx_valid || (state == LTSM_RESET)) begin
      // Nothing at the head, or RESET: leave the message.
    end else if (flush) begin
      pop_stale = 1'b1;
    end else if (state == LTSM_SBINIT) begin
      if (st == LTSM_SBINIT) pop_act = 1'b1;
      else wait_implied = !is_notify && (st > LTSM_SBINIT);
    end else if (is_notify && !d_older) begin
      pop_notify = 1'b1;
    end else if (prev_req) begin
      pop_again = again_ready;
    end else if (d_older) begin
      pop_stale = 1'b1;
    end else if (d_zero && (st < state)) begin
      pop_stale = 1'b1;
    end else if (d_zero && (st == state)) begin
      // A START_REQ waits until a new lane map has settled (pattern substate, step 1).
      if (!(is_pattern_state(state) && (kind == TK_REQ) && !start_ok)) pop_act = 1'b1;
    end else if (d_zero) begin
      wait_implied = 1'b1;
    end else if (d_one && (hdr.code == SB_RETRAIN_REQ) &&
                 ((state == LTSM_ACTIVE) || (state == LTSM_L1))) begin
      leave_retrain = 1'b1;
    end else if (d_one && (hdr.code == SB_PARAM_REQ) && (state == LTSM_L2)) begin
      leave_param = 1'b1;
    end else begin
      wait_implied = 1'b1;
    end
  end

  assign rx_ready      = (pop_act || pop_stale || pop_notify || pop_again) && !hold;
  assign act           = pop_act && !hold;
  assign notify        = pop_notify && !hold;
  assign again         = pop_again && !hold;
  assign stale         = pop_stale && !hold;
  assign implied       = wait_implied && !hold;
  assign act_kind      = kind;
  assign act_info      = hdr.info;
  assign act_data      = rx_msg.data;
  assign act_attempt   = hdr.attempt;
  assign stale_attempt = hdr.attempt;

  // Module named by the message: the receiving module in SBINIT, the record's module in the
  // RESULT messages of REPAIRMB and DATATRAIN (of the state left, for a REQ answered again).
  always_comb begin
    if (state == LTSM_SBINIT) act_module = hdr.sb_module;
    else if (is_record_state(prev_req ? prev_state : state))
      act_module = hdr.info[INFO_MOD_LSB+:MOD_W];
    else act_module = '0;
  end

  (* maybe_unused *) logic unused_hdr;
  assign unused_hdr = ^{hdr.rsvd22, hdr.rsvd3, hdr.has_data, hdr.msg_class, rx_msg.has_data};

endmodule
