// dnb_tb_ltsm_early_msg: messages that reach the LTSM unit ahead of its state, and stale ones.
// Three scenarios per seed, each a full bring-up:
//   ahead: before LINK_EN two messages wait in the TRAIN queue (the unit in RESET must leave
//     them; SBINIT entry flushes them as stale). The partner is eager in MBINIT.CAL and in
//     MBTRAIN.SPEEDCHANGE: once its own request is answered it moves on, so its REPAIRCLK and
//     DATATRAIN START_REQ reach the unit while the unit still waits for CAL_WAIT_CYCLES and for
//     the PLL relock timer, and the unit's own DONE_REQ is answered only by the implied response
//     (H3). Injected: an older-attempt LINKINIT_REQ (later state code) in REPAIRCLK, a same-attempt
//     CAL_DONE_REQ (earlier state) in REVERSAL, an older-attempt REPAIRMB_START_REQ (the current
//     state's own code) in REPAIRMB.
//   boundary: eager in SPEEDCHANGE with the forwarded clock late and the PLL unlocked at power-up;
//     injected: an attempt 128 older DATATRAIN_START_REQ (d = 128) in SPEEDCHANGE, a same-attempt
//     SPEEDCHANGE_DONE_REQ in LINKINIT.
//   again (rule H2, a lost final response): the partner resends requests of the handshake that
//     led the unit into its state, as a partner whose response was lost does: module 1's
//     REPAIRMB_RESULT_REQ in SPEEDCHANGE (the forwarded clock late, so the unit is still there)
//     and LINKINIT_REQ in ACTIVE, both of the same attempt; and, not of that handshake, an older
//     attempt's LINKINIT_REQ and a same-attempt DATATRAIN_START_REQ in ACTIVE.
// Checked: the early messages waited at the head in the earlier state and were acted on in
// their own state without a resend (the partner never resends), the stale ones were discarded,
// counted by phy_events.stale_msg and never answered, the resent requests of the handshake that
// led into the state were answered again from the next state (the response of their state,
// module and attempt) and not counted stale, plus the checker's every-cycle rules.
module dnb_tb_ltsm_early_msg;

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_ltsm_tb_pkg::*;

  localparam longint WATCHDOG_CYCLES = 80000;
  localparam int SCN_CYCLES = 20000;
  localparam longint ACT_DEADLINE = 64;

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

  task automatic run_to_active(string name);
    int n;
    n = 0;
    while (n < SCN_CYCLES && !(env.st == LTSM_ACTIVE && env.now - env.chk.st_since > 200) &&
           env.st != LTSM_TRAINERROR) begin
      @(negedge clk);
      n++;
    end
    void'(dnb_ltsm_log::check(
        env.st == LTSM_ACTIVE,
        $sformatf(
            "%s: unit in state %0d after %0d cycles, expected ACTIVE", name, env.st, n)
    ));
  endtask

  // The partner's request 'code' waited at the head while the unit was in an earlier state,
  // was popped only after the unit entered its state, and was answered within ACT_DEADLINE.
  function automatic void check_early(string name, ltsm_state_e s, logic [7:0] code);
    longint t_enter;
    longint t_pop;
    longint t_rsp;
    t_enter = env.chk.entered(s);
    t_pop   = -1;
    foreach (env.chk.poplog[k]) begin
      if (t_pop < 0 && env.chk.poplog[k].msg.hdr[11:4] == code &&
          env.chk.poplog[k].acc == ACC_ACT) begin
        t_pop = env.chk.poplog[k].cycle;
      end
    end
    t_rsp = env.chk.first_tx(code + 8'd1);
    void'(dnb_ltsm_log::check(
        env.chk.early_seen.exists(
            int'(code)
        ) && env.chk.early_seen[int'(code)] < t_enter,
        $sformatf(
            "%s: message 0x%02h did not arrive ahead of state %0d", name, code, s)
    ));
    void'(dnb_ltsm_log::check(
        t_pop >= t_enter && t_enter >= 0,
        $sformatf(
            "%s: message 0x%02h popped at %0d, state %0d entered at %0d",
            name,
            code,
            t_pop,
            s,
            t_enter)
    ));
    void'(dnb_ltsm_log::check(
        t_rsp >= t_enter && t_rsp - t_enter <= ACT_DEADLINE,
        $sformatf(
            "%s: response 0x%02h at %0d, state %0d entered at %0d",
            name,
            code + 8'd1,
            t_rsp,
            s,
            t_enter)
    ));
    void'(dnb_ltsm_log::check(
        env.chk.count_tx(
            code + 8'd1
        ) == 1,
        $sformatf(
            "%s: response 0x%02h sent %0d times, expected once",
            name,
            code + 8'd1,
            env.chk.count_tx(
                code + 8'd1
            ))
    ));
    if (dnb_ltsm_partner::pattern_state(s)) begin
      foreach (env.chk.cmps[k]) begin
        if (env.chk.cmps[k].state == s) begin
          void'(dnb_ltsm_log::check(
              env.chk.cmps[k].cycle >= t_pop,
              $sformatf(
                  "%s: compare of state %0d before the START_REQ was popped", name, s)
          ));
        end
      end
    end
  endfunction

  // The injected request code (attempt delta 0) was popped once in state s as a request of the
  // handshake that led into s, and its response was sent once more after that pop.
  function automatic void check_again(string name, ltsm_state_e s, logic [7:0] code, int exp_rsp);
    int n;
    longint t_pop;
    longint t_rsp;
    n = 0;
    t_pop = -1;
    foreach (env.chk.poplog[k]) begin
      if (env.chk.poplog[k].msg.hdr[11:4] == code && env.chk.poplog[k].acc == ACC_AGAIN) begin
        n++;
        t_pop = env.chk.poplog[k].cycle;
        void'(dnb_ltsm_log::check(
            env.chk.poplog[k].state == s && env.chk.poplog[k].msg.hdr[19:12] == env.partner.pa,
            $sformatf(
                "%s: 0x%02h answered again in state %0d, expected %0d",
                name,
                code,
                env.chk.poplog[k].state,
                s)
        ));
      end
    end
    void'(dnb_ltsm_log::check(
        n == 1,
        $sformatf(
            "%s: 0x%02h popped %0d times as a request to answer again, expected once",
            name,
            code,
            n)
    ));
    t_rsp = -1;
    foreach (env.chk.txlog[k]) begin
      if (env.chk.txlog[k].msg.hdr[11:4] == code + 8'd1 && env.chk.txlog[k].cycle > t_pop) begin
        t_rsp = env.chk.txlog[k].cycle;
      end
    end
    void'(dnb_ltsm_log::check(
        t_pop >= 0 && t_rsp > t_pop && t_rsp - t_pop <= ACT_DEADLINE,
        $sformatf(
            "%s: response 0x%02h at %0d, the request answered again popped at %0d",
            name,
            code + 8'd1,
            t_rsp,
            t_pop)
    ));
    void'(dnb_ltsm_log::check(
        env.chk.count_tx(
            code + 8'd1
        ) == exp_rsp,
        $sformatf(
            "%s: response 0x%02h sent %0d times, expected %0d",
            name,
            code + 8'd1,
            env.chk.count_tx(
                code + 8'd1
            ),
            exp_rsp)
    ));
  endfunction

  // Each injected message was popped as stale exactly once and nothing answered it.
  function automatic void check_stale(string name, logic [7:0] code, int attempt_delta);
    int n;
    logic [7:0] att;
    att = 8'(unsigned'(int'(env.partner.pa) + attempt_delta));
    n   = 0;
    foreach (env.chk.poplog[k]) begin
      if (env.chk.poplog[k].msg.hdr[11:4] == code && env.chk.poplog[k].msg.hdr[19:12] == att &&
          env.chk.poplog[k].acc == ACC_STALE) begin
        n++;
      end
    end
    // Same-attempt injections repeat a message the partner also sent in its own state.
    void'(dnb_ltsm_log::check(
        n == 1,
        $sformatf(
            "%s: injected 0x%02h attempt %0d discarded %0d times, expected once",
            name,
            code,
            att,
            n)
    ));
  endfunction

  initial begin
    dnb_ltsm_scn s;
    inject_t inj;
    sb_msg_t m;
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(negedge clk);

    // Scenario "ahead"
    s = new("ahead");
    s.eager[LTSM_MBINIT_CAL] = 1;
    s.eager[LTSM_MBTRAIN_SPEEDCHANGE] = 1;
    inj.info = '0;
    inj.in_state = LTSM_MBINIT_REPAIRCLK;
    inj.code = SB_LINKINIT_REQ;
    inj.attempt_delta = -3;
    s.injects.push_back(inj);
    inj.in_state = LTSM_MBINIT_REVERSAL;
    inj.code = SB_CAL_DONE_REQ;
    inj.attempt_delta = 0;
    s.injects.push_back(inj);
    inj.in_state = LTSM_MBINIT_REPAIRMB;
    inj.code = SB_REPAIRMB_START_REQ;
    inj.attempt_delta = -1;
    s.injects.push_back(inj);
    env = new(s);
    env.link_en = 0;
    reset_unit();
    repeat (100) @(negedge clk);
    m = dnb_ltsm_ref::make_msg(SB_PARAM_REQ, 8'd200, 2'd0, 40'd0, 64'h1234);
    env.sb.inject_rx(m);
    m = dnb_ltsm_ref::make_msg(SB_SBINIT_DONE_REQ, 8'd7, 2'd1, 40'd3, 64'd0);
    env.sb.inject_rx(m);
    repeat (300) @(negedge clk);
    void'(dnb_ltsm_log::check(
        env.st == LTSM_RESET && env.chk.poplog.size() == 0 && env.chk.flushed == 0 &&
            env.sb.rxq.size() == 2,
        $sformatf(
            "ahead: RESET, LINK_EN 0: queue must stay (state %0d, %0d pops, %0d left)",
            env.st,
            env.chk.poplog.size() + env.chk.flushed,
            env.sb.rxq.size())
    ));
    env.link_en = 1;
    run_to_active("ahead");
    void'(dnb_ltsm_log::check(
        env.chk.flushed == 2,
        $sformatf(
            "ahead: %0d messages flushed at SBINIT entry, expected 2", env.chk.flushed)
    ));
    env.check_bringup(2'b11, 2);
    check_early("ahead", LTSM_MBINIT_REPAIRCLK, SB_REPAIRCLK_START_REQ);
    check_early("ahead", LTSM_MBTRAIN_DATATRAIN, SB_DATATRAIN_START_REQ);
    foreach (s.injects[k]) check_stale("ahead", s.injects[k].code, s.injects[k].attempt_delta);
    void'(dnb_ltsm_log::check(
        env.chk.exp_stale == 5,
        $sformatf(
            "ahead: %0d stale messages, expected 5", env.chk.exp_stale)
    ));
    void'(dnb_ltsm_log::check(
        env.chk.count_tx(
            SB_REPAIRMB_START_RSP
        ) == 1 && env.chk.count_tx(
            SB_CAL_DONE_RSP
        ) == 1 && env.chk.count_tx(
            SB_LINKINIT_RSP
        ) == 1,
        "ahead: a stale request was answered"
    ));
    env.final_checks();

    // Scenario "boundary"
    s = new("boundary");
    s.eager[LTSM_MBTRAIN_SPEEDCHANGE] = 1;
    s.pll_start_unlocked = 1;
    s.rx_clk_extra_cycles = 250;
    inj.in_state = LTSM_MBTRAIN_SPEEDCHANGE;
    inj.code = SB_DATATRAIN_START_REQ;
    inj.attempt_delta = -128;
    s.injects.push_back(inj);
    inj.in_state = LTSM_LINKINIT;
    inj.code = SB_SPEEDCHANGE_DONE_REQ;
    inj.attempt_delta = 0;
    s.injects.push_back(inj);
    env = new(s);
    reset_unit();
    run_to_active("boundary");
    env.check_bringup(2'b11, 1);
    check_early("boundary", LTSM_MBTRAIN_DATATRAIN, SB_DATATRAIN_START_REQ);
    foreach (s.injects[k]) check_stale("boundary", s.injects[k].code, s.injects[k].attempt_delta);
    void'(dnb_ltsm_log::check(
        env.chk.exp_stale == 2,
        $sformatf(
            "boundary: %0d stale messages, expected 2", env.chk.exp_stale)
    ));
    env.final_checks();

    // Scenario "again"
    s = new("again");
    s.rx_clk_extra_cycles = 250;
    inj.in_state = LTSM_MBTRAIN_SPEEDCHANGE;
    inj.code = SB_REPAIRMB_RESULT_REQ;
    inj.attempt_delta = 0;
    inj.info = 40'(NM - 1);  // header bits [25:24]: the record's module
    inj.delay = 100;
    s.injects.push_back(inj);
    inj.info = '0;
    inj.in_state = LTSM_ACTIVE;
    inj.code = SB_LINKINIT_REQ;
    inj.delay = 300;
    s.injects.push_back(inj);
    inj.attempt_delta = -1;
    s.injects.push_back(inj);
    inj.code = SB_DATATRAIN_START_REQ;
    inj.attempt_delta = 0;
    s.injects.push_back(inj);
    env = new(s);
    reset_unit();
    run_to_active("again");
    // Let the ACTIVE injections arrive and be answered.
    repeat (600) @(negedge clk);
    // The partner, already in the next state, discards the two responses sent again.
    env.check_bringup(2'b11, 2);
    check_again("again", LTSM_MBTRAIN_SPEEDCHANGE, SB_REPAIRMB_RESULT_REQ, NM + 1);
    check_again("again", LTSM_ACTIVE, SB_LINKINIT_REQ, 2);
    check_stale("again", SB_LINKINIT_REQ, -1);
    check_stale("again", SB_DATATRAIN_START_REQ, 0);
    void'(dnb_ltsm_log::check(
        env.chk.exp_stale == 2,
        $sformatf(
            "again: %0d stale messages, expected 2", env.chk.exp_stale)
    ));
    env.final_checks();

    if (dnb_ltsm_log::errors == 0) $display("TEST PASSED: ltsm_early_msg");
    else $display("TEST FAILED: %0d failures", dnb_ltsm_log::errors);
    $finish;
  end

endmodule
