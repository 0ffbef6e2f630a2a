// dnb_tb_lsm_phases: the adapter link state manager (RF-control) through the rows of the
// transition table of the chapter "Die-to-die adapter" ("Adapter link state manager", "Sideband
// message acceptance", "Parameter exchange", "PM entry ordering"), one scenario after a reset
// each, the partner's messages and the PHY's RDI state played by the environment. Scenarios:
// bring-up (RESET to ACTIVE); retrain asked by the partner, by LINK_CMD.RETRAIN, by the retry
// engine's escalation and by the PHY's stall; L1 asked by this die with an exit by PM_REQ = 0
// and by the partner's LM_WAKE_REQ; L2 asked by the partner with a wake by traffic and the
// active handshake after it; a lost LM_PM_ACK sent again; PM timeouts in PM_DRAIN, PM_WAIT,
// PM_REMOTE and the PM entry; PM aborts in PM_DRAIN and PM_WAIT; the parameter exchange's
// resends and timeout, no common format, the implied LM_ACTIVE_RSP, a width mismatch; a stale
// message; LINKERROR by LINK_CMD.LINK_ERROR, the escalation, the protocol layer's down request
// and LINK_EN = 0, with the hold, the flush and the return to RESET. Each scenario checks the
// messages sent in order with their data, the LSM state, the RDI request, link_up, the epoch,
// the events and every error report against dnb_lsm_err_ref.
module dnb_tb_lsm_phases;

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_lsm_tb_pkg::*;

  localparam int TIMEOUT = 120;

  dnb_lsm_tb_if tb ();
  dnb_lsm_harness u_h (.tb(tb));
  dnb_lsm_env  env;
  int unsigned scenarios;

  initial begin
    tb.clk = 1'b0;
    forever #1ns tb.clk = !tb.clk;
  end

  task automatic start(string what);
    env.reset_dut();
    tb.lsm_timeout = TIMER_W'(TIMEOUT);
    env.name = {"dnb_tb_lsm_phases: ", what};
    scenarios++;
  endtask

  task automatic done();
    string msg = env.err.check();
    if (msg != "") env.fail({"error reports:", msg});
  endtask

  task automatic expect_flag(logic v, logic want, string what);
    if (v !== want) env.fail($sformatf("%s is %b, expected %b", what, v, want));
  endtask

  task automatic expect_count(int unsigned got, int unsigned want, string what);
    if (got != want) env.fail($sformatf("%s: %0d, expected %0d", what, got, want));
  endtask

  // ACTIVE.RUN, the controls of the table's "Controls" list.
  task automatic expect_run();
    if (env.state_s != LSM_ACTIVE) env.fail("not in ACTIVE");
    expect_flag(tb.link_up, 1'b1, "link_up");
    expect_flag(tb.tx_open, 1'b1, "tx_open");
    expect_flag(tb.tx_hold, 1'b0, "tx_hold");
    expect_flag(tb.link_reset, 1'b0, "link_reset");
    if (tb.lp_state_req != RDI_REQ_NOP) env.fail("lp_state_req not NOP in ACTIVE.RUN");
  endtask

  // The PHY retrains for a few cycles and returns to ACTIVE; the LSM resumes in ACTIVE.RUN with
  // the link kept up (no new epoch, no credits_load).
  task automatic retrain_back(logic [3:0] epoch, int unsigned loads);
    env.wait_state(LSM_RETRAIN, 10);
    expect_flag(tb.link_up, 1'b1, "link_up in RETRAIN");
    tb.pl_state_sts = RDI_STS_RETRAIN;
    env.ticks(6);
    if (env.state_s != LSM_RETRAIN) env.fail("left RETRAIN while the PHY retrains");
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_state(LSM_ACTIVE, 10);
    env.ticks(2);
    expect_run();
    if (tb.epoch != epoch) env.fail("epoch changed in a retrain");
    expect_count(env.n_credits_load, loads, "credits_load pulses");
  endtask

  // -------------------------------------------------------------------------------------------

  task automatic sc_bringup();
    start("bring-up");
    env.bring_up();
    expect_run();
    if (tb.flit_fmt != FMT_F68) env.fail("retry engine format not F68");
    if (tb.status.partner.valid !== 1'b1) env.fail("partner parameters not valid");
    done();
  endtask

  task automatic sc_retrain_partner();
    logic [3:0] ep;
    start("retrain asked by the partner");
    env.bring_up();
    ep = tb.epoch;
    env.send(LM_RETRAIN_REQ, 64'(ERR_NONE));
    env.wait_req(RDI_REQ_RETRAIN, 10);
    retrain_back(ep, 1);
    env.quiet_tx(5);
    done();
  endtask

  task automatic sc_retrain_local(bit escalation);
    logic [63:0] d;
    logic [ 3:0] ep;
    start(escalation ? "retrain on the escalation" : "retrain by LINK_CMD.RETRAIN");
    env.bring_up();
    ep = tb.epoch;
    if (escalation) tb.escalate_retrain = 1'b1;
    else tb.link_ctrl.retrain_req = 1'b1;
    env.tick();
    tb.escalate_retrain      = 1'b0;
    tb.link_ctrl.retrain_req = 1'b0;
    env.wait_tx(LM_RETRAIN_REQ, 10, d);
    if (d[7:0] != (escalation ? 8'(ERR_ESCALATION) : 8'h00)) begin
      env.fail($sformatf("LM_RETRAIN_REQ reason 0x%02h", d[7:0]));
    end
    env.wait_req(RDI_REQ_RETRAIN, 10);
    retrain_back(ep, 1);
    done();
  endtask

  task automatic sc_retrain_stall();
    logic [3:0] ep;
    start("retrain on the PHY's stall request");
    env.bring_up();
    ep = tb.epoch;
    tb.pl_stall_req = 1'b1;
    env.wait_state(LSM_RETRAIN, 10);
    env.ticks(4);
    if (env.n_stall_ack == 0) env.fail("no lp_stall_ack while stalled and stopped");
    tb.pl_stall_req = 1'b0;
    env.quiet_tx(2);
    retrain_back(ep, 1);
    done();
  endtask

  // L1 asked by this die; exit by PM_REQ = 0 (wake_by_partner 0) or the partner's LM_WAKE_REQ.
  task automatic sc_l1(bit wake_by_partner);
    logic [3:0] ep;
    start(wake_by_partner ? "L1, the partner wakes" : "L1, PM_REQ = 0 wakes");
    env.bring_up();
    ep = tb.epoch;
    env.enter_l1();
    env.ticks(2);
    expect_count(env.n_pm_entry, 1, "pm_entry events");
    expect_flag(tb.link_up, 1'b1, "link_up in L1");
    expect_flag(tb.link_active, 1'b0, "link_active in L1");
    if (wake_by_partner) begin
      // This die's PM_REQ stays L1: it does not wake by itself.
      env.quiet_tx(20);
      env.send(LM_WAKE_REQ);
      env.wait_tx_code(LM_WAKE_RSP, 10);
    end else begin
      tb.link_ctrl.pm_req = PM_REQ_NONE;
      env.wait_tx_code(LM_WAKE_REQ, 10);
      env.send(LM_WAKE_RSP);
    end
    env.wait_req(RDI_REQ_ACTIVE, 10);
    tb.link_ctrl.pm_req = PM_REQ_NONE;
    tb.pl_state_sts = RDI_STS_RETRAIN;
    env.ticks(5);
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_state(LSM_ACTIVE, 10);
    env.ticks(2);
    expect_run();
    expect_count(env.n_pm_exit, 1, "pm_exit events");
    if (tb.epoch != ep) env.fail("epoch changed in L1");
    done();
  endtask

  // L2 asked by the partner; this die wakes on traffic; full training; the active handshake
  // without a parameter exchange.
  task automatic sc_l2_partner();
    logic [63:0] d;
    logic [ 3:0] ep;
    start("L2 asked by the partner, wake by traffic");
    env.bring_up();
    ep = tb.epoch;
    env.send(LM_PM_REQ, 64'(PM_REQ_L2));
    env.wait_tx(LM_PM_ACK, 10, d);
    if (d[1:0] != 2'(PM_REQ_L2)) env.fail("LM_PM_ACK state");
    expect_flag(tb.tx_hold, 1'b1, "tx_hold while the PM handshake runs");
    env.send(LM_PM_ACK, 64'(PM_REQ_L2));
    env.wait_req(RDI_REQ_L2, 10);
    tb.pl_state_sts = RDI_STS_L2;
    env.wait_state(LSM_L2, 10);
    env.quiet_tx(10);
    tb.fdi_lp_valid = 1'b1;
    env.wait_tx_code(LM_WAKE_REQ, 10);
    env.wait_req(RDI_REQ_ACTIVE, 10);
    env.send(LM_WAKE_RSP);
    tb.pl_state_sts = RDI_STS_RESET;
    env.ticks(20);
    if (env.state_s != LSM_L2) env.fail("left L2 while the PHY trains");
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_tx_code(LM_ACTIVE_REQ, 10);
    env.send(LM_ACTIVE_REQ);
    env.wait_tx_code(LM_ACTIVE_RSP, 10);
    env.send(LM_ACTIVE_RSP);
    env.wait_state(LSM_ACTIVE, 10);
    tb.fdi_lp_valid = 1'b0;
    env.ticks(2);
    expect_run();
    expect_count(env.n_pm_entry, 1, "pm_entry events");
    expect_count(env.n_pm_exit, 1, "pm_exit events");
    expect_count(env.n_credits_load, 1, "credits_load pulses");
    if (tb.epoch != ep) env.fail("epoch changed in L2");
    done();
  endtask

  // This die's final LM_PM_ACK is lost: it is sent again on each resend timeout, at most
  // TMR_RESEND_LIMIT times, until the PHY reaches L1.
  task automatic sc_pm_resend();
    logic   [63:0] d;
    longint        t0;
    start("lost LM_PM_ACK sent again");
    tb.resend_timeout = TIMER_W'(12);
    tb.resend_limit   = LIMIT_W'(3);
    tb.lsm_timeout    = TIMER_W'(400);
    env.bring_up();
    tb.link_ctrl.pm_req = PM_REQ_L1;
    env.wait_tx(LM_PM_REQ, 200, d);
    env.send(LM_PM_ACK, 64'(PM_REQ_L1));
    env.wait_tx(LM_PM_ACK, 20, d);
    t0 = env.now;
    for (int i = 0; i < 3; i++) begin
      env.wait_tx(LM_PM_ACK, 30, d);
      if (d[1:0] != 2'(PM_REQ_L1)) env.fail("resent LM_PM_ACK state");
      if (env.now - t0 < 12) env.fail("LM_PM_ACK resent before the resend timeout");
      t0 = env.now;
    end
    env.quiet_tx(40);
    env.ticks(2);
    expect_count(env.n_pm_resend, 3, "pm_resend events");
    tb.pl_state_sts = RDI_STS_L1;
    env.wait_state(LSM_L1, 10);
    done();
  endtask

  // PM timeouts that abandon the entry (back to ACTIVE.RUN) and the one of the PM entry itself
  // (LINKERROR). where: 0 PM_DRAIN, 1 PM_WAIT, 2 PM_REMOTE, 3 PM entry.
  task automatic sc_pm_timeout(int where);
    logic   [63:0] d;
    longint        t0;
    string         names[4] = '{"PM_DRAIN", "PM_WAIT", "PM_REMOTE", "PM entry"};
    start({"PM timeout in ", names[where]});
    env.bring_up();
    case (where)
      0: begin
        tb.retry_empty = 1'b0;
        tb.link_ctrl.pm_req = PM_REQ_L1;
        while (!tb.tx_hold) env.tick();
        t0 = env.now;
      end
      1: begin
        tb.link_ctrl.pm_req = PM_REQ_L1;
        env.wait_tx(LM_PM_REQ, 200, d);
        t0 = env.now;
      end
      2: begin
        tb.retry_empty = 1'b0;
        env.send(LM_PM_REQ, 64'(PM_REQ_L1));
        env.tick();
        t0 = env.now;
      end
      default: begin
        tb.link_ctrl.pm_req = PM_REQ_L1;
        env.wait_tx(LM_PM_REQ, 200, d);
        env.send(LM_PM_ACK, 64'(PM_REQ_L1));
        env.wait_tx(LM_PM_ACK, 20, d);
        t0 = env.now;
      end
    endcase
    tb.link_ctrl.pm_req = PM_REQ_NONE;
    while ((env.err.obs_q.size() == 0) && (env.now < t0 + 2 * TIMEOUT)) env.tick();
    if (env.now < t0 + TIMEOUT) env.fail("PM timeout reported before TMR_LSM_TIMEOUT");
    env.err.expect_errors('{ERR_PM_TIMEOUT}, LSM_ACTIVE);
    if (where == 2) begin
      // The responder answers LM_PM_NAK, ABORT 0.
      env.wait_tx(LM_PM_NAK, 5, d);
      if (d[0] != 1'b0) env.fail("LM_PM_NAK with ABORT after a timeout");
    end
    if (where == 3) begin
      env.wait_req(RDI_REQ_LINKERROR, 5);
      env.wait_tx(LM_LINKERROR, 10, d);
      if (d[7:0] != 8'(ERR_PM_TIMEOUT)) env.fail("LM_LINKERROR reason");
      expect_flag(tb.link_up, 1'b0, "link_up in LINKERROR");
    end else begin
      tb.retry_empty = 1'b1;
      env.ticks(3);
      expect_run();
      env.quiet_tx(5);
    end
    done();
  endtask

  // Traffic at the FDI ends an entry: in PM_DRAIN nothing was sent; in PM_WAIT before this die's
  // answer it sends LM_PM_NAK with ABORT and waits for the partner's answer.
  task automatic sc_pm_abort(bit in_wait);
    logic [63:0] d;
    start(in_wait ? "PM abort in PM_WAIT" : "PM abort in PM_DRAIN");
    env.bring_up();
    tb.link_ctrl.pm_req = PM_REQ_L1;
    if (!in_wait) begin
      tb.retry_empty = 1'b0;
      while (!tb.tx_hold) env.tick();
      env.ticks(5);
      tb.fdi_lp_valid = 1'b1;
      env.tick();
      tb.link_ctrl.pm_req = PM_REQ_NONE;
      env.ticks(3);
      env.quiet_tx(5);
    end else begin
      env.wait_tx(LM_PM_REQ, 200, d);
      tb.link_ctrl.pm_req = PM_REQ_NONE;
      tb.fdi_lp_valid = 1'b1;
      env.wait_tx(LM_PM_NAK, 5, d);
      if (d[0] != 1'b1) env.fail("LM_PM_NAK without ABORT");
      env.ticks(5);
      expect_flag(tb.tx_hold, 1'b1, "tx_hold while the partner's answer is awaited");
      env.send(LM_PM_NAK, 64'h0);
      env.ticks(3);
    end
    expect_run();
    expect_count(env.n_pm_abort, 1, "pm_abort events");
    tb.fdi_lp_valid = 1'b0;
    tb.retry_empty  = 1'b1;
    done();
  endtask

  // The partner never answers LM_PARAM_REQ: resent on each resend timeout, at most
  // TMR_RESEND_LIMIT times, then ERR_PARAM_TIMEOUT and LINKERROR; the hold, the flush and a new
  // attempt from RESET.
  task automatic sc_param_resend();
    logic   [63:0] d;
    longint        t0;
    start("parameter exchange resends exhausted");
    tb.resend_timeout = TIMER_W'(10);
    tb.resend_limit = LIMIT_W'(2);
    tb.link_ctrl.link_en = 1'b1;
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_tx(LM_PARAM_REQ, 10, d);
    t0 = env.now;
    for (int i = 0; i < 2; i++) begin
      env.wait_tx(LM_PARAM_REQ, 30, d);
      if (env.now - t0 < 10) env.fail("LM_PARAM_REQ resent before the resend timeout");
      t0 = env.now;
    end
    env.wait_tx(LM_LINKERROR, 40, d);
    if (d[7:0] != 8'(ERR_PARAM_TIMEOUT)) env.fail("LM_LINKERROR reason");
    env.wait_req(RDI_REQ_LINKERROR, 5);
    env.err.expect_errors('{ERR_PARAM_TIMEOUT}, LSM_RESET);
    // The hold: TMR_LSM_TIMEOUT in LINKERROR with the PHY in RESET, then RESET and a new
    // attempt (LINK_EN still 1). A message at the head in LINKERROR: LM_PARAM_REQ waits, and is
    // flushed on the way to RESET.IDLE.
    tb.pl_state_sts = RDI_STS_RESET;
    t0 = env.now;
    env.send(LM_PARAM_REQ, env.partner_offer(CFG_RF_CONTROL.formats));
    env.ticks(10);
    if (tb.sb_rx_valid !== 1'b1) env.fail("LM_PARAM_REQ not left waiting in LINKERROR");
    while (env.state_s == LSM_LINKERROR) env.tick();
    if (env.now - t0 < TIMEOUT - 10) env.fail("LINKERROR left before its hold");
    if (env.rxq.size() != 0) env.fail("receive queue not flushed");
    env.wait_req(RDI_REQ_ACTIVE, 10);
    expect_count(env.n_stale, 0, "stale events");
    done();
  endtask

  // The partner's offer shares no format with this die's: ERR_NO_COMMON_FORMAT with both masks.
  task automatic sc_no_common();
    logic [63:0] d;
    start("no common format");
    tb.link_ctrl.link_en = 1'b1;
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_tx(LM_PARAM_REQ, 10, d);
    env.send(LM_PARAM_REQ, env.partner_offer(3'b100));
    env.wait_tx(LM_LINKERROR, 20, d);
    if (d[7:0] != 8'(ERR_NO_COMMON_FORMAT)) env.fail("LM_LINKERROR reason");
    env.err.expect_errors('{ERR_NO_COMMON_FORMAT}, LSM_RESET);
    // Context: [2:0] local mask, [6:4] partner mask.
    if ((env.err.obs_q.size() != 0) && ((env.err.obs_q[0].ctx[2:0] != env.local_offer()) ||
                                        (env.err.obs_q[0].ctx[6:4] != 3'b100))) begin
      env.fail($sformatf("ERR_NO_COMMON_FORMAT context %h", env.err.obs_q[0].ctx));
    end
    done();
  endtask

  // The mainband word that implies LM_ACTIVE_RSP; the real one arrives later in ACTIVE.RUN and
  // is popped without counting it stale. The partner's protocol width cannot be converted
  // (256 against 32 bits): ERR_WIDTH_MISMATCH at link up and width_mismatch set.
  task automatic sc_implied_rsp();
    logic [63:0] d;
    logic [ 2:0] sel;
    start("implied LM_ACTIVE_RSP, width mismatch");
    tb.phy_partner.valid = 1'b1;
    tb.phy_partner.axi_data_w = AXI_DATA_W_FIELD_W'(32);
    tb.link_ctrl.link_en = 1'b1;
    tb.pl_state_sts = RDI_STS_ACTIVE;
    env.wait_tx(LM_PARAM_REQ, 10, d);
    sel = dnb_lsm_px_ref::select(env.local_offer(), CFG_RF_CONTROL.formats, 1'b1);
    env.send(LM_PARAM_REQ, env.partner_offer(CFG_RF_CONTROL.formats));
    env.wait_tx(LM_PARAM_RSP, 10, d);
    env.send(LM_PARAM_RSP, env.partner_offer(sel));
    env.wait_tx_code(LM_ACTIVE_REQ, 10);
    env.send(LM_ACTIVE_REQ);
    env.wait_tx_code(LM_ACTIVE_RSP, 10);
    env.ticks(5);
    if (env.state_s != LSM_RESET) env.fail("ACTIVE without this die's LM_ACTIVE_RSP");
    tb.mb_rx_valid = 1'b1;
    env.tick();
    tb.mb_rx_valid = 1'b0;
    env.wait_state(LSM_ACTIVE, 5);
    env.err.expect_errors('{ERR_WIDTH_MISMATCH}, LSM_RESET);
    env.ticks(2);
    expect_flag(tb.width_mismatch, 1'b1, "width_mismatch");
    env.send(LM_ACTIVE_RSP);
    env.ticks(5);
    expect_count(env.n_stale, 0, "stale events for the late LM_ACTIVE_RSP");
    // Now stale: a second LM_ACTIVE_RSP.
    env.send(LM_ACTIVE_RSP);
    env.ticks(5);
    expect_count(env.n_stale, 1, "stale events for a second LM_ACTIVE_RSP");
    env.err.expect_errors('{ERR_SB_STALE}, LSM_ACTIVE);
    expect_run();
    // Contexts: the partner's data width; the message's and the current attempt (both 0).
    if ((env.err.obs_q.size() == 2) &&
        ((env.err.obs_q[0].ctx[10:0] != 11'd32) || (env.err.obs_q[1].ctx[15:0] != 16'h0000))) begin
      env.fail($sformatf("contexts %h %h", env.err.obs_q[0].ctx, env.err.obs_q[1].ctx));
    end
    done();
  endtask

  // LINKERROR from ACTIVE by each cause of the LINKERROR row that needs no partner.
  // cause: 0 LINK_CMD.LINK_ERROR, 1 escalation, 2 protocol-layer down request, 3 LINK_EN = 0.
  task automatic sc_linkerror(int cause);
    logic  [63:0] d;
    logic  [ 3:0] ep;
    string        names[4] = '{"LINK_CMD.LINK_ERROR", "escalation", "proto_down_req", "LINK_EN 0"};
    start({"LINKERROR by ", names[cause]});
    env.bring_up();
    ep = tb.epoch;
    case (cause)
      0: tb.link_ctrl.link_error_req = 1'b1;
      1: tb.escalate_linkerror = 1'b1;
      2: tb.proto_down_req = 1'b1;
      default: tb.link_ctrl.link_en = 1'b0;
    endcase
    env.tick();
    tb.link_ctrl.link_error_req = 1'b0;
    tb.escalate_linkerror = 1'b0;
    env.wait_req(RDI_REQ_LINKERROR, 5);
    env.wait_tx(LM_LINKERROR, 10, d);
    case (cause)
      0: if (d[7:0] != 8'(ERR_SW_LINKERROR)) env.fail("LM_LINKERROR reason");
      1: if (d[7:0] != 8'(ERR_ESCALATION)) env.fail("LM_LINKERROR reason");
      default: ;
    endcase
    if (cause == 0) env.err.expect_errors('{ERR_SW_LINKERROR}, LSM_ACTIVE);
    env.ticks(2);
    expect_flag(tb.link_up, 1'b0, "link_up in LINKERROR");
    expect_flag(tb.link_reset, 1'b1, "link_reset in LINKERROR");
    if (tb.epoch != ep + 4'd1) env.fail("epoch not incremented at link down");
    tb.pl_state_sts   = RDI_STS_RESET;
    tb.proto_down_req = 1'b0;
    while (env.state_s == LSM_LINKERROR) env.tick();
    if (cause == 3) begin
      env.ticks(20);
      if (env.state_s != LSM_RESET || tb.lp_state_req != RDI_REQ_NOP) begin
        env.fail("RESET.IDLE not kept with LINK_EN = 0");
      end
    end else begin
      env.wait_req(RDI_REQ_ACTIVE, 10);
    end
    done();
  endtask

  initial begin
    env = new(tb, "dnb_tb_lsm_phases");
    scenarios = 0;
    sc_bringup();
    sc_retrain_partner();
    sc_retrain_local(1'b0);
    sc_retrain_local(1'b1);
    sc_retrain_stall();
    sc_l1(1'b0);
    sc_l1(1'b1);
    sc_l2_partner();
    sc_pm_resend();
    for (int w = 0; w < 4; w++) sc_pm_timeout(w);
    sc_pm_abort(1'b0);
    sc_pm_abort(1'b1);
    sc_param_resend();
    sc_no_common();
    sc_implied_rsp();
    for (int c = 0; c < 4; c++) sc_linkerror(c);
    env.name = "dnb_tb_lsm_phases";
    env.finish($sformatf("%0d scenarios", scenarios));
  end

endmodule
