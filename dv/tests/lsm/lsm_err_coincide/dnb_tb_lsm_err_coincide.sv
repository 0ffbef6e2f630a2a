// dnb_tb_lsm_err_coincide: the adapter link state manager (RF-control) with a second error or
// request presented around the cycle in which a handshake timer of a phase expires, so that the
// LINKERROR row (or the ACTIVE.any row, or another error row of the phase) and the phase's
// timeout fall in one cycle at one offset. Phases: RESET.PARAM (the partner never answers
// LM_PARAM_REQ: ERR_PARAM_TIMEOUT, LINKERROR; also with the partner's request answered, and with
// the resends run out first), ACTIVE.PM_WAIT (LM_PM_REQ unanswered: ERR_PM_TIMEOUT, back to RUN)
// and L1.WAKE (LM_WAKE_REQ unanswered: ERR_PM_TIMEOUT, LINKERROR). Second sources: the PHY's
// LINKERROR, a received LM_LINKERROR, LINK_CMD.LINK_ERROR, (PM_WAIT) LM_RETRAIN_REQ, (PARAM) a
// partner's LM_PARAM_REQ sharing no format with this die's offer (PX2) or LM_PARAM_RSP selecting
// another format (PX3): ERR_NO_COMMON_FORMAT. A run without a second source gives the timeout's
// decision cycle, a run with the source early the cycle it acts in; then the source is presented
// so that it acts 2 cycles before to 2 cycles after the timeout. Expected (dnb_lsm_err_ref,
// chapters "Register map", "First-error capture", and "Error table"; transition table and
// message acceptance of "Die-to-die adapter"): before the timeout, the source alone (the PHY's
// LINKERROR and a retrain report nothing); in the timeout's cycle both, one report of the lower
// code with the other in its further errors; after it, the timeout, then the source where the
// phase it lands in acts on it (in LINKERROR an LM_PARAM_RSP is stale, an LM_PARAM_REQ waits).
// Also checked: LM_LINKERROR sent once unless received; with a format error up to the timeout's
// cycle, the format row (listed first) acts: its reason in LM_LINKERROR, the REQ popped.
module dnb_tb_lsm_err_coincide;

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_tb_pkg::*;

  typedef enum {
    CTX_PARAM,
    CTX_PARAM_ANSWERED,
    CTX_PARAM_RESEND,
    CTX_PM_WAIT,
    CTX_WAKE
  } ctx_e;

  typedef enum {
    K_NONE,
    K_PHY_LE,
    K_PARTNER_LE,
    K_SW_LE,
    K_RETRAIN,
    K_FMT_REQ,
    K_FMT_RSP
  } kind_e;

  localparam int TIMEOUT = 60;
  localparam int MAX_OFS = 2;
  localparam int TAIL = 40;
  localparam int EARLY = 3;
  // CTX_PARAM_RESEND: LM_PARAM_REQ sent again every RESEND cycles, RESEND_LIMIT times, so that
  // the resends run out well before the handshake timer.
  localparam int RESEND = 12;
  localparam int RESEND_LIMIT = 2;

  dnb_lsm_tb_if tb ();
  dnb_lsm_harness u_h (.tb(tb));
  dnb_lsm_env  env;
  int unsigned runs;

  initial begin
    tb.clk = 1'b0;
    forever #1ns tb.clk = !tb.clk;
  end

  function automatic bit ctx_param(ctx_e c);
    return c inside {CTX_PARAM, CTX_PARAM_ANSWERED, CTX_PARAM_RESEND};
  endfunction

  function automatic lsm_state_e ctx_state(ctx_e c);
    case (c)
      CTX_PARAM, CTX_PARAM_ANSWERED, CTX_PARAM_RESEND: return LSM_RESET;
      CTX_PM_WAIT: return LSM_ACTIVE;
      CTX_WAKE: return LSM_L1;
      default: return LSM_L1;
    endcase
  endfunction

  function automatic err_code_e ctx_code(ctx_e c);
    return ctx_param(c) ? ERR_PARAM_TIMEOUT : ERR_PM_TIMEOUT;
  endfunction

  // The code a second source reports (ERR_NONE: none of its own).
  function automatic err_code_e kind_code(kind_e k);
    case (k)
      K_PARTNER_LE: return ERR_PARTNER_LINKERROR;
      K_SW_LE: return ERR_SW_LINKERROR;
      K_FMT_REQ, K_FMT_RSP: return ERR_NO_COMMON_FORMAT;
      K_NONE, K_PHY_LE, K_RETRAIN: return ERR_NONE;
      default: return ERR_NONE;
    endcase
  endfunction

  // The code a second source gives after the timeout, in the phase the timeout leads to, and
  // that phase's LSM state (ERR_NONE: none). After PM_WAIT's timeout the LSM is back in RUN,
  // which acts on a link error; in LINKERROR a received LM_PARAM_RSP is stale and an
  // LM_PARAM_REQ waits (message acceptance table).
  function automatic err_code_e after_code(ctx_e c, kind_e k);
    if (c == CTX_PM_WAIT) return kind_code(k);
    if (k == K_FMT_RSP) return ERR_SB_STALE;
    return ERR_NONE;
  endfunction

  function automatic lsm_state_e after_state(ctx_e c);
    return (c == CTX_PM_WAIT) ? LSM_ACTIVE : LSM_LINKERROR;
  endfunction

  // A partner offer that shares no format with this die's (PX2, from the model).
  function automatic logic [2:0] no_common_offer();
    logic [2:0] offer;
    offer = ~env.local_offer();
    if (dnb_lsm_px_ref::select(env.local_offer(), offer, 1'b1) != 3'b000) begin
      env.fail("the configuration offers every format: no offer without a common one");
    end
    return offer;
  endfunction

  // A format that this die, with the partner's offer of CTX_PARAM_ANSWERED, did not select.
  function automatic logic [2:0] other_selection();
    logic [2:0] sel;
    sel = dnb_lsm_px_ref::select(env.local_offer(), CFG_RF_CONTROL.formats, 1'b1);
    return (sel == dnb_lsm_px_ref::MASK_F68) ? dnb_lsm_px_ref::MASK_RAW : dnb_lsm_px_ref::MASK_F68;
  endfunction

  // Brings the LSM to the phase whose timer is to expire, the partner silent from there on.
  task automatic prep(ctx_e c);
    env.reset_dut();
    tb.lsm_timeout = TIMER_W'(TIMEOUT);
    case (c)
      CTX_PARAM: begin
        tb.link_ctrl.link_en = 1'b1;
        tb.pl_state_sts      = RDI_STS_ACTIVE;
        env.wait_tx_code(LM_PARAM_REQ, 10);
      end
      CTX_PARAM_ANSWERED: begin
        tb.link_ctrl.link_en = 1'b1;
        tb.pl_state_sts      = RDI_STS_ACTIVE;
        env.wait_tx_code(LM_PARAM_REQ, 10);
        env.send(LM_PARAM_REQ, env.partner_offer(CFG_RF_CONTROL.formats));
        env.wait_tx_code(LM_PARAM_RSP, 10);
      end
      CTX_PARAM_RESEND: begin
        tb.resend_timeout    = TIMER_W'(RESEND);
        tb.resend_limit      = LIMIT_W'(RESEND_LIMIT);
        tb.link_ctrl.link_en = 1'b1;
        tb.pl_state_sts      = RDI_STS_ACTIVE;
        env.wait_tx_code(LM_PARAM_REQ, 10);
      end
      CTX_PM_WAIT: begin
        env.bring_up();
        tb.link_ctrl.pm_req = PM_REQ_L1;
        env.wait_tx_code(LM_PM_REQ, 200);
        tb.link_ctrl.pm_req = PM_REQ_NONE;
      end
      CTX_WAKE: begin
        env.bring_up();
        env.enter_l1();
        tb.link_ctrl.pm_req = PM_REQ_NONE;
        env.wait_tx_code(LM_WAKE_REQ, 20);
      end
      default: env.fail("unknown phase");
    endcase
  endtask

  // Presents the second source in the next cycle (a pulse or a message at the head for one
  // cycle, the PHY's LINKERROR from then on).
  task automatic apply(kind_e k);
    case (k)
      K_PHY_LE: tb.pl_state_sts = RDI_STS_LINKERROR;
      K_PARTNER_LE: env.send(LM_LINKERROR, 64'(ERR_NONE));
      K_SW_LE: tb.link_ctrl.link_error_req = 1'b1;
      K_RETRAIN: env.send(LM_RETRAIN_REQ, 64'(ERR_NONE));
      K_FMT_REQ: env.send(LM_PARAM_REQ, env.partner_offer(no_common_offer()));
      K_FMT_RSP: begin
        env.send(LM_PARAM_RSP, dnb_lsm_px_ref::param_data(
                 other_selection(), 1'b0, 1'b0, 1'b0, dnb_lsm_env::PARTNER_POOLS, 3'd0));
      end
      K_NONE: ;
      default: ;
    endcase
  endtask

  // One run: the source k presented in cycle at (none for K_NONE), the run ends at last_cycle.
  // Returns the cycle that ended prep, the first cycle sampled in another LSM state than the
  // phase's, the cycle of the first report, the index of the first message sent after prep and
  // the messages in the receive queue in the cycle first sampled in another state.
  task automatic run(ctx_e c, kind_e k, longint at, longint last_cycle, output longint ready,
                     output longint left, output longint rep, output int tx_from,
                     output int q_left);
    prep(c);
    ready   = env.now;
    tx_from = env.txlog.size();
    left    = -1;
    rep     = -1;
    q_left  = -1;
    if (k != K_NONE) begin
      env.tick_until(at);
      apply(k);
    end
    while (env.now < last_cycle) begin
      env.tick();
      tb.link_ctrl.link_error_req = 1'b0;
      if ((left < 0) && (env.state_s != ctx_state(c))) begin
        left   = env.now;
        q_left = env.rxq.size();
      end
      if ((rep < 0) && (env.err.obs_q.size() != 0)) rep = env.err.obs_q[0].cycle;
    end
    runs++;
  endtask

  task automatic check_reports(string what);
    string msg = env.err.check();
    if (msg != "") env.fail({what, ":", msg});
  endtask

  // The reason of the last LM_LINKERROR sent from the given index of the log (0 when none).
  function automatic logic [7:0] le_reason(int tx_from);
    logic [7:0] reason = '0;
    for (int i = tx_from; i < env.txlog.size(); i++) begin
      if (env.txlog[i].code == LM_LINKERROR) reason = env.txlog[i].data[7:0];
    end
    return reason;
  endfunction

  task automatic sweep(ctx_e c, kind_e k, longint decision, longint ready);
    longint left;
    longint rep;
    longint r;
    longint at;
    longint lat;
    int     tx_from;
    int     q_left;
    int     le_sent;
    bit     want_le;
    bit     fmt;
    string  what;
    fmt = (k == K_FMT_REQ) || (k == K_FMT_RSP);
    // The cycle the source acts in, relative to the cycle it is presented in.
    run(c, k, ready + EARLY, decision + TAIL, r, left, rep, tx_from, q_left);
    if (left < 0)
      env.fail($sformatf("%s %s presented early: no change of state", c.name(), k.name()));
    lat = (left - 1) - (ready + EARLY);
    for (int d = -MAX_OFS; d <= MAX_OFS; d++) begin
      err_code_e both[$];
      at   = decision - lat + longint'(d);
      what = $sformatf("%s, %s acting %0d cycles from the timeout", c.name(), k.name(), d);
      run(c, k, at, ((at > decision) ? at : decision) + TAIL, r, left, rep, tx_from, q_left);
      // The expected reports, in order.
      if (d < 0) begin
        if (kind_code(k) != ERR_NONE) env.err.expect_errors('{kind_code(k)}, ctx_state(c));
      end else if (d == 0) begin
        both.push_back(ctx_code(c));
        if (kind_code(k) != ERR_NONE) both.push_back(kind_code(k));
        env.err.expect_errors(both, ctx_state(c));
      end else begin
        env.err.expect_errors('{ctx_code(c)}, ctx_state(c));
        if (after_code(c, k) != ERR_NONE) begin
          env.err.expect_errors('{after_code(c, k)}, after_state(c));
        end
      end
      check_reports(what);
      // LM_LINKERROR is sent when the link goes down for any cause but a received one.
      if (k == K_PARTNER_LE) want_le = (c != CTX_PM_WAIT) && (d > 0);
      else want_le = (k != K_RETRAIN);
      le_sent = int'(env.tx_count(LM_LINKERROR, tx_from));
      if (le_sent != int'(want_le)) begin
        env.fail($sformatf("%s: LM_LINKERROR sent %0d times, expected %0d", what, le_sent, want_le
                 ));
      end
      // A format error up to the timeout's cycle acts: the row of no common format is listed
      // before the timeout's, so LM_LINKERROR carries its code, and a LM_PARAM_REQ is received.
      if (fmt) begin
        if (le_reason(tx_from) != 8'((d <= 0) ? kind_code(k) : ctx_code(c))) begin
          env.fail($sformatf("%s: LM_LINKERROR reason 0x%02h", what, le_reason(tx_from)));
        end
        if ((k == K_FMT_REQ) && (d <= 0) && (q_left != 0)) begin
          env.fail($sformatf("%s: LM_PARAM_REQ not taken in RESET.PARAM", what));
        end
      end
    end
  endtask

  task automatic context_runs(ctx_e c, kind_e kinds[$]);
    longint ready;
    longint left;
    longint rep;
    int     tx_from;
    int     q_left;
    // The timeout alone: one report of the phase's timeout in the phase's state.
    run(c, K_NONE, 0, 400, ready, left, rep, tx_from, q_left);
    env.err.expect_errors('{ctx_code(c)}, ctx_state(c));
    check_reports($sformatf("%s, timeout alone", c.name()));
    if (c != CTX_PM_WAIT) begin
      if (env.tx_count(LM_LINKERROR, tx_from) != 1) env.fail("LM_LINKERROR not sent once");
      if (le_reason(tx_from) != 8'(ctx_code(c))) begin
        env.fail($sformatf("LM_LINKERROR reason 0x%02h", le_reason(tx_from)));
      end
    end
    if ((c == CTX_PARAM_RESEND) && (int'(env.tx_count(LM_PARAM_REQ)) != 1 + RESEND_LIMIT)) begin
      env.fail($sformatf("LM_PARAM_REQ sent %0d times", env.tx_count(LM_PARAM_REQ)));
    end
    if ((c == CTX_PARAM_RESEND) && (rep - ready >= TIMEOUT)) begin
      env.fail("the resends did not run out before the handshake timer");
    end
    foreach (kinds[i]) sweep(c, kinds[i], rep - 1, ready);
  endtask

  initial begin
    env  = new(tb, "dnb_tb_lsm_err_coincide");
    runs = 0;
    context_runs(CTX_PARAM, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE, K_FMT_REQ});
    context_runs(CTX_PARAM_ANSWERED, '{K_SW_LE, K_FMT_REQ, K_FMT_RSP});
    context_runs(CTX_PARAM_RESEND, '{K_PHY_LE, K_SW_LE, K_FMT_REQ});
    context_runs(CTX_PM_WAIT, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE, K_RETRAIN});
    context_runs(CTX_WAKE, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE});
    env.finish($sformatf("%0d runs", runs));
  end

endmodule
