// dnb_tb_ltsm_timeout: the partner model stops answering; the LTSM unit must resend on
// TMR_RESEND_TIMEOUT at most TMR_RESEND_LIMIT times and then enter TRAINERROR, or time out the
// state, or fail a repair. Six scenarios per seed:
//   cal_silent: MBINIT.CAL, the partner sends and answers nothing (limit 4);
//   repairmb_module1: MBINIT.REPAIRMB, the partner answers the result record of module 0 only;
//     limit 0 (acts as 1), resend interval 700: only module 1's record is resent (H5);
//   speedchange_no_rsp: MBTRAIN.SPEEDCHANGE, the partner sends its own request but answers none
//     (limit 2);
//   repairval_no_req: MBINIT.REPAIRVAL, the partner answers but never sends its START_REQ: no
//     resend (the unit's request is answered), TMR_MBINIT_TIMEOUT ends the state;
//   pll_never: the PLL never relocks in SPEEDCHANGE: ERR_PLL_LOCK at TMR_PLL_RELOCK;
//   repairmb_speed_module1: the partner's REPAIRMB record of module 1 is SPEED (5 lanes) at the
//     bottom rate and that of module 0 WIDTH (no module left to fail over to): ERR_LANE_REPAIR
//     with module 1 and the lane count in its context.
// Checked: number and spacing of the sends, the time of TRAINERROR, one error report with its
// code and context (state, attempt or rate), one phy_events.train_error, TRAINERROR_NOTIFY with
// the code, TRAIN_STATUS.TRAINERROR_STATE, RESET after TRAINERROR_HOLD_CYCLES and a new SBINIT,
// plus the checker's every-cycle rules (RDI LINKERROR, mainband off in TRAINERROR).
module dnb_tb_ltsm_timeout;

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_ltsm_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 150000;
  localparam int SCN_CYCLES = 25000;
  localparam longint TOL_LO = 2;  // cycles a timer may end early (synchronizers, pipeline)
  localparam longint TOL_HI = 10;  // cycles it may end late

  logic        clk;
  logic        rst_n;
  ltsm_in_t    din;
  ltsm_out_t   dout;
  longint      cycle;
  dnb_ltsm_env env;

  dnb_ltsm_harness u_h (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (din),
      .dout (dout)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
    if (env != null) din <= rst_n ? env.step(dout) : env.idle_inputs();
  end

  task automatic reset_unit();
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic bit near(longint got, longint exp);
    return got >= exp - TOL_LO && got <= exp + TOL_HI;
  endfunction

  // Runs the scenario until TRAINERROR, RESET and the next SBINIT (or the budget); checks the
  // TRAINERROR entry, report, notify, hold and restart. Returns the TRAINERROR entry cycle.
  task automatic run_to_error(dnb_ltsm_scn s, ltsm_state_e fail_state, err_code_e exp_code,
                              bit ctx_state, output longint t_te);
    int n;
    longint t_reset;
    longint t_sbinit;
    err_rec_t e[$];
    dnb_ltsm_log::info($sformatf("=== scenario %s ===", s.name));
    env = new(s);
    reset_unit();
    n = 0;
    t_te = -1;
    while (n < SCN_CYCLES) begin
      @(negedge clk);
      n++;
      if (env.st == LTSM_TRAINERROR && t_te < 0) t_te = env.chk.st_since;
      if (t_te >= 0 && env.st == LTSM_SBINIT && env.now - env.chk.st_since > 30) break;
    end
    if (!dnb_ltsm_log::check(
            t_te >= 0,
            $sformatf(
                "%s: no TRAINERROR after %0d cycles (state %0d)", s.name, n, env.st)
        )) begin
      return;
    end
    void'(dnb_ltsm_log::check(
        env.chk.entered(
            LTSM_TRAINERROR
        ) == t_te && env.chk.trans[env.chk.trans.size()-3].state == LTSM_TRAINERROR &&
            env.chk.trans[env.chk.trans.size()-4].state == fail_state,
        $sformatf(
            "%s: TRAINERROR not entered from state %0d", s.name, fail_state)
    ));
    void'(dnb_ltsm_log::check(
        env.chk.trans[env.chk.trans.size()-2].state == LTSM_RESET &&
            env.chk.trans[env.chk.trans.size()-1].state == LTSM_SBINIT,
        $sformatf(
            "%s: TRAINERROR is not followed by RESET and SBINIT", s.name)
    ));
    t_reset  = env.chk.trans[env.chk.trans.size()-2].cycle;
    t_sbinit = env.chk.trans[env.chk.trans.size()-1].cycle;
    void'(dnb_ltsm_log::check(
        near(
            t_reset - t_te, longint'(TRAINERROR_HOLD_CYCLES)
        ),
        $sformatf(
            "%s: TRAINERROR held %0d cycles, TRAINERROR_HOLD_CYCLES %0d",
            s.name,
            t_reset - t_te,
            TRAINERROR_HOLD_CYCLES)
    ));
    void'(dnb_ltsm_log::check(
        t_sbinit - t_reset <= 8,
        $sformatf(
            "%s: RESET to SBINIT took %0d cycles with LINK_EN and RDI_REQ_ACTIVE",
            s.name,
            t_sbinit - t_reset)
    ));
    foreach (env.chk.errs[k])
      if (env.chk.errs[k].rep.code != ERR_SB_STALE) e.push_back(env.chk.errs[k]);
    if (dnb_ltsm_log::check(
            e.size() == 1,
            $sformatf(
                "%s: %0d error reports besides stale discards, expected 1", s.name, e.size())
        )) begin
      void'(dnb_ltsm_log::check(
          e[0].rep.code == exp_code && near(
              e[0].cycle, t_te
          ),
          $sformatf(
              "%s: error 0x%02h at cycle %0d, expected 0x%02h at TRAINERROR entry %0d",
              s.name,
              e[0].rep.code,
              e[0].cycle,
              exp_code,
              t_te)
      ));
      if (ctx_state) begin
        void'(dnb_ltsm_log::check(
            ltsm_state_e'(e[0].rep.err_context[4:0]) == fail_state &&
                e[0].rep.err_context[15:8] == env.partner.pa,
            $sformatf(
                "%s: error context 0x%08h, expected state %0d attempt %0d",
                s.name,
                e[0].rep.err_context,
                fail_state,
                env.partner.pa)
        ));
      end
    end
    void'(dnb_ltsm_log::check(
        env.chk.train_error_ev.size() == 1 && near(
            env.chk.train_error_ev[0], t_te
        ),
        $sformatf(
            "%s: %0d train_error events, expected one at TRAINERROR entry",
            s.name,
            env.chk.train_error_ev.size())
    ));
    void'(dnb_ltsm_log::check(
        env.chk.count_tx(
            SB_TRAINERROR_NOTIFY
        ) == 1,
        $sformatf(
            "%s: TRAINERROR_NOTIFY sent %0d times", s.name, env.chk.count_tx(SB_TRAINERROR_NOTIFY))
    ));
    foreach (env.chk.txlog[k]) begin
      if (env.chk.txlog[k].msg.hdr[11:4] == SB_TRAINERROR_NOTIFY) begin
        void'(dnb_ltsm_log::check(
            err_code_e'(env.chk.txlog[k].msg.hdr[31:24]) == exp_code,
            $sformatf(
                "%s: TRAINERROR_NOTIFY code 0x%02h, expected 0x%02h",
                s.name,
                env.chk.txlog[k].msg.hdr[31:24],
                exp_code)
        ));
      end
    end
    void'(dnb_ltsm_log::check(
        env.partner.got_notify, $sformatf("%s: the partner got no TRAINERROR_NOTIFY", s.name)
    ));
    void'(dnb_ltsm_log::check(
        ltsm_state_e'(dout.phy_status.trainerror_state) == fail_state,
        $sformatf(
            "%s: TRAINERROR_STATE %0d, expected %0d",
            s.name,
            dout.phy_status.trainerror_state,
            fail_state)
    ));
    env.final_checks();
  endtask

  // The sends of request 'code' (of module 'mod' in header bits [25:24] when mod >= 0): their
  // number, the resend interval, and TRAINERROR one interval after the last.
  function automatic void check_resends(string name, logic [7:0] code, int mod, int exp_n,
                                        longint t_te);
    longint t  [$];
    longint iv;
    iv = longint'(env.scn.ltsm_ctrl.resend_timeout);
    foreach (env.chk.txlog[k]) begin
      if (env.chk.txlog[k].msg.hdr[11:4] == code &&
          (mod < 0 || int'(env.chk.txlog[k].msg.hdr[25:24]) == mod) &&
          env.chk.txlog[k].cycle < t_te) begin
        t.push_back(env.chk.txlog[k].cycle);
      end
    end
    if (!dnb_ltsm_log::check(
            t.size() == exp_n,
            $sformatf(
                "%s: request 0x%02h (module %0d) sent %0d times, expected %0d",
                name,
                code,
                mod,
                t.size(),
                exp_n)
        )) begin
      return;
    end
    for (int k = 1; k < t.size(); k++) begin
      void'(dnb_ltsm_log::check(
          near(
              t[k] - t[k-1], iv
          ),
          $sformatf(
              "%s: resend %0d of 0x%02h %0d cycles after the previous send, TMR_RESEND_TIMEOUT %0d",
              name,
              k,
              code,
              t[k] - t[k-1],
              iv)
      ));
    end
    void'(dnb_ltsm_log::check(
        near(
            t_te - t[$], iv
        ),
        $sformatf(
            "%s: TRAINERROR %0d cycles after the last send, TMR_RESEND_TIMEOUT %0d",
            name,
            t_te - t[$],
            iv)
    ));
  endfunction

  initial begin
    dnb_ltsm_scn s;
    longint t_te;
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(negedge clk);

    s = new("cal_silent");
    s.silent_state = LTSM_MBINIT_CAL;
    s.silent_mode = SIL_ALL;
    run_to_error(s, LTSM_MBINIT_CAL, ERR_RESEND_EXHAUSTED, 1, t_te);
    if (t_te >= 0)
      check_resends(s.name, SB_CAL_DONE_REQ, -1, 1 + int'(s.ltsm_ctrl.resend_limit), t_te);

    s = new("repairmb_module1");
    s.silent_state = LTSM_MBINIT_REPAIRMB;
    s.silent_mode = SIL_RES_MOD1;
    s.ltsm_ctrl.resend_limit = 8'd0;
    s.ltsm_ctrl.resend_timeout = 24'd700;
    run_to_error(s, LTSM_MBINIT_REPAIRMB, ERR_RESEND_EXHAUSTED, 1, t_te);
    if (t_te >= 0) begin
      check_resends(s.name, SB_REPAIRMB_RESULT_REQ, 1, 2, t_te);
      void'(dnb_ltsm_log::check(
          env.chk.count_tx(
              SB_REPAIRMB_RESULT_REQ
          ) == 3,
          $sformatf(
              "%s: %0d result records sent, expected module 0 once, module 1 twice",
              s.name,
              env.chk.count_tx(
                  SB_REPAIRMB_RESULT_REQ
              ))
      ));
    end

    s = new("speedchange_no_rsp");
    s.silent_state = LTSM_MBTRAIN_SPEEDCHANGE;
    s.silent_mode = SIL_NO_RSP;
    s.ltsm_ctrl.resend_limit = 8'd2;
    run_to_error(s, LTSM_MBTRAIN_SPEEDCHANGE, ERR_RESEND_EXHAUSTED, 1, t_te);
    if (t_te >= 0) check_resends(s.name, SB_SPEEDCHANGE_DONE_REQ, -1, 3, t_te);

    s = new("repairval_no_req");
    s.silent_state = LTSM_MBINIT_REPAIRVAL;
    s.silent_mode = SIL_NO_OWN;
    run_to_error(s, LTSM_MBINIT_REPAIRVAL, ERR_TRAIN_TIMEOUT, 1, t_te);
    if (t_te >= 0) begin
      longint t_in;
      t_in = env.chk.entered(LTSM_MBINIT_REPAIRVAL);
      void'(dnb_ltsm_log::check(
          near(
              t_te - t_in, longint'(s.ltsm_ctrl.mbinit_timeout)
          ),
          $sformatf(
              "%s: TRAINERROR %0d cycles after REPAIRVAL entry, TMR_MBINIT_TIMEOUT %0d",
              s.name,
              t_te - t_in,
              s.ltsm_ctrl.mbinit_timeout)
      ));
      void'(dnb_ltsm_log::check(
          env.chk.count_tx(
              SB_REPAIRVAL_START_REQ
          ) == 1,
          $sformatf(
              "%s: answered START_REQ sent %0d times",
              s.name,
              env.chk.count_tx(
                  SB_REPAIRVAL_START_REQ
              ))
      ));
      foreach (env.chk.cmps[k]) begin
        void'(dnb_ltsm_log::check(
            env.chk.cmps[k].state != LTSM_MBINIT_REPAIRVAL,
            $sformatf(
                "%s: compare in REPAIRVAL without the partner's START_REQ", s.name)
        ));
      end
    end

    s = new("pll_never");
    s.pll_relock_cycles = -1;
    run_to_error(s, LTSM_MBTRAIN_SPEEDCHANGE, ERR_PLL_LOCK, 0, t_te);
    if (t_te >= 0) begin
      longint t_rl;
      t_rl = -1;
      foreach (env.chk.relocks[k]) t_rl = env.chk.relocks[k].cycle;
      void'(dnb_ltsm_log::check(
          near(
              t_te - t_rl, longint'(s.ltsm_ctrl.pll_relock)
          ),
          $sformatf(
              "%s: TRAINERROR %0d cycles after the relock request, TMR_PLL_RELOCK %0d",
              s.name,
              t_te - t_rl,
              s.ltsm_ctrl.pll_relock)
      ));
      foreach (env.chk.errs[k]) begin
        if (env.chk.errs[k].rep.code == ERR_PLL_LOCK) begin
          void'(dnb_ltsm_log::check(
              rate_e'(env.chk.errs[k].rep.err_context[17:16]) == env.neg.rate,
              $sformatf(
                  "%s: ERR_PLL_LOCK context 0x%08h, rate %0d",
                  s.name,
                  env.chk.errs[k].rep.err_context,
                  env.neg.rate)
          ));
        end
      end
      void'(dnb_ltsm_log::check(
          env.chk.count_tx(
              SB_SPEEDCHANGE_DONE_REQ
          ) == 0,
          "pll_never: SPEEDCHANGE_DONE_REQ without PLL lock"
      ));
    end

    // The partner's REPAIRMB record of module 1 says SPEED (at 2 GT/s, the bottom of the
    // ladder) and that of module 0 WIDTH, so no working module is left for a module failover:
    // TRAINERROR ERR_LANE_REPAIR whose context names module 1 (the worst record) and its failed
    // lanes.
    s = new("repairmb_speed_module1");
    s.partner_repairmb_rec[1].verdict = VERDICT_SPEED;
    s.partner_repairmb_rec[1].count = 4'd5;
    s.partner_repairmb_rec[0].verdict = VERDICT_WIDTH;
    s.partner_repairmb_rec[0].count = 4'd5;
    run_to_error(s, LTSM_MBINIT_REPAIRMB, ERR_LANE_REPAIR, 0, t_te);
    if (t_te >= 0) begin
      foreach (env.chk.errs[k]) begin
        if (env.chk.errs[k].rep.code == ERR_LANE_REPAIR) begin
          void'(dnb_ltsm_log::check(
              env.chk.errs[k].rep.err_context[25:16] == {2'd1, 8'd5},
              $sformatf(
                  "%s: ERR_LANE_REPAIR context 0x%08h, expected module 1 and 5 lanes",
                  s.name,
                  env.chk.errs[k].rep.err_context)
          ));
        end
      end
    end

    if (dnb_ltsm_log::errors == 0) $display("TEST PASSED: ltsm_timeout");
    else $display("TEST FAILED: %0d failures", dnb_ltsm_log::errors);
    $finish;
  end

endmodule
