// dnb_tb_lsm_err_coincide: the adapter link state manager (RF-control) with a second error or
// request presented around the cycle in which a handshake timer of a phase expires, so that the
// LINKERROR row (or the ACTIVE.any row) and the phase's own timeout fall in one cycle at one
// offset. Three phases: RESET.PARAM (the partner never answers LM_PARAM_REQ:
// ERR_PARAM_TIMEOUT, LINKERROR), ACTIVE.PM_WAIT (the partner never answers LM_PM_REQ:
// ERR_PM_TIMEOUT, back to RUN) and L1.WAKE (the partner never answers LM_WAKE_REQ:
// ERR_PM_TIMEOUT, LINKERROR). Second sources: the PHY's LINKERROR, a received LM_LINKERROR,
// LINK_CMD.LINK_ERROR and (PM_WAIT) a received LM_RETRAIN_REQ. A run without a second source
// gives the timeout's decision cycle (its report is registered, chapter "Die-to-die adapter and
// link state manager"); a run with the second source early gives the cycle it acts in; then the
// source is presented so that it acts 2 cycles before to 2 cycles after the timeout.
// Expected (dnb_lsm_err_ref, chapters "Register map", "First-error capture", and "Error table";
// transition table of "Die-to-die adapter"): before the timeout, the second source alone (the
// PHY's LINKERROR and a retrain report nothing, and the phase's timer is gone with the phase);
// in the timeout's cycle, both: one report of the lower code with the other in its further
// errors; after it, the timeout, then the second source where the phase it lands in acts on it.
// Also checked: LM_LINKERROR is sent once unless the link went down on a received one.
module dnb_tb_lsm_err_coincide;

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_tb_pkg::*;

  typedef enum {
    CTX_PARAM,
    CTX_PM_WAIT,
    CTX_WAKE
  } ctx_e;

  typedef enum {
    K_NONE,
    K_PHY_LE,
    K_PARTNER_LE,
    K_SW_LE,
    K_RETRAIN
  } kind_e;

  localparam int TIMEOUT = 60;
  localparam int MAX_OFS = 2;
  localparam int TAIL = 40;
  localparam int EARLY = 3;

  dnb_lsm_tb_if tb ();
  dnb_lsm_harness u_h (.tb(tb));
  dnb_lsm_env  env;
  int unsigned runs;

  initial begin
    tb.clk = 1'b0;
    forever #1ns tb.clk = !tb.clk;
  end

  function automatic lsm_state_e ctx_state(ctx_e c);
    case (c)
      CTX_PARAM: return LSM_RESET;
      CTX_PM_WAIT: return LSM_ACTIVE;
      CTX_WAKE: return LSM_L1;
      default: return LSM_L1;
    endcase
  endfunction

  function automatic err_code_e ctx_code(ctx_e c);
    return (c == CTX_PARAM) ? ERR_PARAM_TIMEOUT : ERR_PM_TIMEOUT;
  endfunction

  // The code a second source reports (ERR_NONE: none of its own).
  function automatic err_code_e kind_code(kind_e k);
    case (k)
      K_PARTNER_LE: return ERR_PARTNER_LINKERROR;
      K_SW_LE: return ERR_SW_LINKERROR;
      K_NONE, K_PHY_LE, K_RETRAIN: return ERR_NONE;
      default: return ERR_NONE;
    endcase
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
      K_NONE: ;
      default: ;
    endcase
  endtask

  // One run: the source k presented in cycle at (none for K_NONE), the run ends at last_cycle.
  // Returns the cycle that ended prep, the first cycle sampled in another LSM state than the
  // phase's, the cycle of the first report, and the index of the first message sent after prep.
  task automatic run(ctx_e c, kind_e k, longint at, longint last_cycle, output longint ready,
                     output longint left, output longint rep, output int tx_from);
    prep(c);
    ready   = env.now;
    tx_from = env.txlog.size();
    left    = -1;
    rep     = -1;
    if (k != K_NONE) begin
      env.tick_until(at);
      apply(k);
    end
    while (env.now < last_cycle) begin
      env.tick();
      tb.link_ctrl.link_error_req = 1'b0;
      if ((left < 0) && (env.state_s != ctx_state(c))) left = env.now;
      if ((rep < 0) && (env.err.obs_q.size() != 0)) rep = env.err.obs_q[0].cycle;
    end
    runs++;
  endtask

  task automatic check_reports(string what);
    string msg = env.err.check();
    if (msg != "") env.fail({what, ":", msg});
  endtask

  task automatic sweep(ctx_e c, kind_e k, longint decision, longint ready);
    longint left;
    longint rep;
    longint r;
    longint at;
    longint lat;
    int     tx_from;
    int     le_sent;
    bit     want_le;
    string  what;
    // The cycle the source acts in, relative to the cycle it is presented in.
    run(c, k, ready + EARLY, decision + TAIL, r, left, rep, tx_from);
    if (left < 0)
      env.fail($sformatf("%s %s presented early: no change of state", c.name(), k.name()));
    lat = (left - 1) - (ready + EARLY);
    for (int d = -MAX_OFS; d <= MAX_OFS; d++) begin
      err_code_e both[$];
      at   = decision - lat + longint'(d);
      what = $sformatf("%s, %s acting %0d cycles from the timeout", c.name(), k.name(), d);
      run(c, k, at, ((at > decision) ? at : decision) + TAIL, r, left, rep, tx_from);
      // The expected reports, in order.
      if (d < 0) begin
        if (kind_code(k) != ERR_NONE) env.err.expect_errors('{kind_code(k)}, ctx_state(c));
      end else if (d == 0) begin
        both.push_back(ctx_code(c));
        if (kind_code(k) != ERR_NONE) both.push_back(kind_code(k));
        env.err.expect_errors(both, ctx_state(c));
      end else begin
        env.err.expect_errors('{ctx_code(c)}, ctx_state(c));
        // After PM_WAIT's timeout the LSM is back in RUN, which acts on a link error.
        if ((c == CTX_PM_WAIT) && (kind_code(k) != ERR_NONE)) begin
          env.err.expect_errors('{kind_code(k)}, LSM_ACTIVE);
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
    end
  endtask

  task automatic context_runs(ctx_e c, kind_e kinds[$]);
    longint        ready;
    longint        left;
    longint        rep;
    int            tx_from;
    logic   [63:0] d;
    // The timeout alone: one report of the phase's timeout in the phase's state.
    run(c, K_NONE, 0, 400, ready, left, rep, tx_from);
    env.err.expect_errors('{ctx_code(c)}, ctx_state(c));
    check_reports($sformatf("%s, timeout alone", c.name()));
    if (c != CTX_PM_WAIT) begin
      if (env.tx_count(LM_LINKERROR, tx_from) != 1) env.fail("LM_LINKERROR not sent once");
      foreach (env.txlog[i]) begin
        if (i >= tx_from && env.txlog[i].code == LM_LINKERROR) d = env.txlog[i].data;
      end
      if (d[7:0] != 8'(ctx_code(c))) env.fail($sformatf("LM_LINKERROR reason 0x%02h", d[7:0]));
    end
    foreach (kinds[i]) sweep(c, kinds[i], rep - 1, ready);
  endtask

  initial begin
    env  = new(tb, "dnb_tb_lsm_err_coincide");
    runs = 0;
    context_runs(CTX_PARAM, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE});
    context_runs(CTX_PM_WAIT, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE, K_RETRAIN});
    context_runs(CTX_WAKE, '{K_PHY_LE, K_PARTNER_LE, K_SW_LE});
    env.finish($sformatf("%0d runs", runs));
  end

endmodule
