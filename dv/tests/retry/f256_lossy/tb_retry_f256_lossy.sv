// tb_retry_f256_lossy: unit test of dnb_retry_engine in the Baseband-DFE configuration, F256.
//
// The engine talks to the partner adapter model through two lossy channels (6 cycles each way).
// Phases: clean traffic (no replay allowed); random bit errors and framing errors both ways with
// random retrains; directed nak during a replay (a flit and then one of its replayed copies
// corrupted, with the partner's acks slowed so that the replay is long); corrupted partner flits
// that carry acks and naks, reserved ack command and flit type; a NOP corrupted on an idle link
// in each direction (the nak finds nothing to replay and is answered with a NOP that carries the
// next sequence number, which ends NAK_SENT); ack loss (partner to engine
// blackout) until the retry buffer is full; acks stopped until the replay timer fires
// replay_limit times and escalate_retrain, once with acks back after the retrain, once until
// escalate_linkerror and the link down;
// mixed errors with retrains and a power-management drain; final drain. dnb_retry_checker and
// the partner model check every cycle; the test also requires that each directed case happened.
// The bound checker dnb_retry_engine_sva runs with assertions on.
module tb_retry_f256_lossy;

  import dnb_retry_tb_pkg::*;

  localparam dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE;
  localparam int unsigned LATENCY = 6;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned REPLAY_TIMEOUT = 256;
  // Escalation hold after a return to ACTIVE without a good flit: half a replay timeout, so that
  // its end falls between the return's replay and the first timer replay.
  localparam int unsigned HOLD_TIMEOUT = REPLAY_TIMEOUT / 2;
  localparam int unsigned NAK_TIMEOUT = 128;
  localparam int unsigned ACK_INTERVAL = 8;

  logic         clk;
  logic         rst_n;
  dnb_retry_env env;
  int unsigned  limit;

  dnb_retry_tb_if tbif ();
  dnb_fdi_if #(.CFG(CFG)) u_fdi ();

  assign tbif.clk = clk;
  assign tbif.rst_n = rst_n;
  assign u_fdi.lp_valid = tbif.lp_valid;
  assign u_fdi.lp_data = tbif.lp_data;
  assign u_fdi.lp_proto_id = tbif.lp_proto_id;
  assign u_fdi.lp_stack_id = tbif.lp_stack_id;
  assign tbif.pl_trdy = u_fdi.pl_trdy;
  assign tbif.pl_valid = u_fdi.pl_valid;
  assign tbif.pl_data = u_fdi.pl_data;
  assign tbif.pl_proto_id = u_fdi.pl_proto_id;
  assign tbif.pl_stack_id = u_fdi.pl_stack_id;

  dnb_retry_engine #(
      .CFG(CFG)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fdi                      (u_fdi),
      .tx_flit_valid            (tbif.tx_flit_valid),
      .tx_flit_ready            (tbif.tx_flit_ready),
      .tx_flit                  (tbif.tx_flit),
      .tx_flit_replay_start     (tbif.tx_flit_replay_start),
      .rx_flit_valid            (tbif.rx_flit_valid),
      .rx_flit                  (tbif.rx_flit),
      .rx_flit_err              (tbif.rx_flit_err),
      .rx_flit_crc_bad          (1'b0),
      .flit_fmt                 (tbif.flit_fmt),
      .fec                      (1'b0),
      .link_active              (tbif.link_active),
      .tx_hold                  (tbif.tx_hold),
      .link_reset               (tbif.link_reset),
      .local_stack_id           (tbif.local_stack_id),
      .retry_empty              (tbif.retry_empty),
      .rx_all_acked             (tbif.rx_all_acked),
      .escalate_retrain         (tbif.escalate_retrain),
      .escalate_linkerror       (tbif.escalate_linkerror),
      .ack_interval             (tbif.ack_interval),
      .nak_timeout              (tbif.nak_timeout),
      .replay_timeout           (tbif.replay_timeout),
      .replay_limit             (tbif.replay_limit),
      .escalation_hold          (24'(HOLD_TIMEOUT)),
      .evt_flit_tx              (tbif.evt_flit_tx),
      .evt_flit_rx              (tbif.evt_flit_rx),
      .evt_crc_error            (tbif.evt_crc_error),
      .evt_nak_tx               (tbif.evt_nak_tx),
      .evt_nak_rx               (tbif.evt_nak_rx),
      .evt_replay               (tbif.evt_replay),
      .evt_escalation           (tbif.evt_escalation),
      .evt_seq_error            (tbif.evt_seq_error),
      .evt_frame_error          (tbif.evt_frame_error),
      .evt_unsupported_flit_type(tbif.evt_unsupported_flit_type),
      .err_report               (tbif.err_report)
  );

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  // drive after the falling edge, sample just before the rising edge
  always @(negedge clk) begin
    if (env != null) begin
      env.drive();
      #0.8ns;
      env.sample();
    end
  end

  always @(posedge clk) begin
    if (env != null && env.now > WATCHDOG_CYCLES) begin
      dnb_retry_fail($sformatf("watchdog: %0d cycles", WATCHDOG_CYCLES));
    end
  end

  task automatic require(bit cond, string what);
    if (!cond) dnb_retry_fail({"directed case not reached: ", what});
  endtask

  // A flit error on an idle link: after a quiet time, one beat of one side makes the other side
  // send its ack alone in a NOP, which is corrupted. The receiver of the NOP naks; the sender has
  // nothing to replay and answers with a NOP carrying its next sequence number (TR5, TF5), which
  // ends NAK_SENT (TR9); the checker and the partner model check both sides of it.
  task automatic idle_nop_error(bit toward_engine);
    env.partner.src_enable = 1'b0;
    env.fdi_rate_pct = 0;
    env.wait_cycles(400);
    if (toward_engine) begin
      env.p2d_corrupt_nop = 1;
      env.fdi_rate_pct = 100;
      env.wait_cycles(1);
      env.fdi_rate_pct = 0;
    end else begin
      env.d2p_corrupt_nop = 1'b1;
      env.partner.rate_pct = 100;
      env.partner.src_enable = 1'b1;
      env.wait_cycles(1);
      env.partner.src_enable = 1'b0;
    end
    env.wait_cycles(400);
  endtask

  task automatic phase(string name);
    $display("[%0d] phase %s: %s", env.now, name, env.chk.summary());
  endtask

  function automatic int unsigned count_of(string what);
    case (what)
      "directed": return env.n_directed;
      "escalate_retrain": return env.chk.o_esc_retrain;
      "escalate_linkerror": return env.chk.o_esc_linkerror;
      default: dnb_retry_fail({"testbench: unknown count ", what});
    endcase
    return 0;
  endfunction

  // Wait until the count named what exceeds base, at most max_cycles.
  task automatic wait_count(string what, int unsigned base, int unsigned max_cycles);
    int unsigned c;
    c = 0;
    while (count_of(
        what
    ) <= base) begin
      env.wait_cycles(1);
      if (++c > max_cycles) dnb_retry_fail({"timed out waiting for ", what});
    end
  endtask

  // Nak during a replay: corrupt the first transmission of flit x; once the replay has started,
  // corrupt the replayed copy of flit x + 3 (and its first transmission, which the partner drops
  // anyway in NAK_SENT), so that the partner naks x + 2 while the engine is replaying.
  task automatic nak_during_replay();
    int unsigned x;
    int unsigned base;
    x = 32'(8'(env.chk.next_m + 8'd4));
    env.d2p_corrupt_seq = int'(x);
    env.d2p_corrupt_seq_count = 1;
    base = env.n_directed;
    wait_count("directed", base, 2000);
    env.d2p_corrupt_seq = int'(8'(x + 3));
    env.d2p_corrupt_seq_count = 2;
    env.wait_cycles(200);
    env.d2p_corrupt_seq = -1;
  endtask

  // Partner-to-engine blackout with flits outstanding: the replay timer must fire replay_limit
  // times, then escalate_retrain; the LSM model retrains. to_link_error: the blackout goes on
  // until escalate_linkerror and the link down; else it ends after the retrain and no link error
  // may follow.
  task automatic acks_stopped(bit to_link_error);
    int unsigned base_timer;
    int unsigned base_esc;
    int unsigned base_le;
    int unsigned base_down;
    int unsigned eff_limit;
    eff_limit = (limit == 0) ? 1 : limit;
    env.wait_cycles(300);
    base_timer = env.chk.n_timer_replay;
    base_esc = env.chk.o_esc_retrain;
    base_le = env.chk.o_esc_linkerror;
    base_down = env.n_linkdown;
    env.fdi_rate_pct = 50;
    env.p2d.blackout = 1'b1;
    wait_count("escalate_retrain", base_esc, (eff_limit + 2) * (REPLAY_TIMEOUT + 100));
    require(env.chk.n_timer_replay - base_timer >= eff_limit,
            "replay_limit timer replays before the escalation");
    env.wait_running(1000);
    if (to_link_error) begin
      wait_count("escalate_linkerror", base_le, (eff_limit + 2) * (REPLAY_TIMEOUT + 100));
      require(env.n_linkdown > base_down, "link down after escalate_linkerror");
      env.p2d.blackout = 1'b0;
      env.wait_running(1000);
    end else begin
      env.wait_cycles(20);
      env.p2d.blackout = 1'b0;
      env.wait_cycles(3 * REPLAY_TIMEOUT);
      if (env.chk.o_esc_linkerror != base_le) begin
        dnb_retry_fail("escalate_linkerror although acks resumed after the retrain");
      end
    end
    env.fdi_rate_pct = 70;
  endtask

  initial begin
    if (!dnb_retry_crc::self_test(4)) dnb_retry_fail("CRC table differs from the bit-serial form");
    limit = $urandom_range(4);  // 0 acts as 1
    rst_n = 1'b0;
    tbif.flit_fmt = dnb_pkg::FMT_F256;
    tbif.local_stack_id = 1'($urandom);
    tbif.lp_valid = 1'b0;
    env = new(tbif, CFG.retry_flits, LATENCY);
    env.set_timers(ACK_INTERVAL, NAK_TIMEOUT, REPLAY_TIMEOUT, limit);
    env.chk.hold_timeout = HOLD_TIMEOUT;
    $display("replay_limit %0d", limit);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    env.wait_running(100);

    phase("clean");
    env.wait_cycles(1500);
    if (env.chk.o_replay != 0) dnb_retry_fail("replay without any error on the link");
    if (env.chk.n_delivered == 0 || env.chk.n_accepted_by_partner == 0) begin
      dnb_retry_fail("no traffic in the clean phase");
    end

    phase("random errors and retrains");
    env.d2p.bit_err_ppm = 20_000;
    env.d2p.frame_err_ppm = 0;
    env.p2d.bit_err_ppm = 20_000;
    env.p2d.frame_err_ppm = 5_000;
    env.ready_pct = 80;
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles($urandom_range(1200, 600));
      env.start_retrain($urandom_range(120, 10));
      env.wait_running(2000);
    end
    env.d2p.bit_err_ppm   = 0;
    env.p2d.bit_err_ppm   = 0;
    env.p2d.frame_err_ppm = 0;
    env.wait_cycles(400);

    phase("nak during replay");
    env.partner.src_enable = 1'b0;
    env.partner.ack_interval = 48;
    env.fdi_rate_pct = 100;
    env.ready_pct = 100;
    env.wait_cycles(100);
    for (int i = 0; i < 4; i++) begin
      nak_during_replay();
    end
    env.partner.ack_interval = ACK_INTERVAL;
    env.partner.src_enable = 1'b1;
    env.fdi_rate_pct = 70;
    env.ready_pct = 90;
    require(env.chk.n_nak_in_replay > 0, "nak arriving during a replay");
    require(env.chk.n_nak_back > 0, "nak during a replay naming an earlier flit");

    phase("corrupted ack carriers and reserved headers");
    env.partner.rate_pct = 10;
    env.fdi_rate_pct = 30;
    for (int i = 0; i < 6; i++) begin
      env.p2d_corrupt_nop = 1;
      env.wait_cycles(150);
      env.p2d_corrupt_any = 1;
      env.wait_cycles(150);
      env.p2d_frame_any = 1;
      env.wait_cycles(150);
    end
    phase("NOP corrupted on an idle link");
    for (int i = 0; i < 4; i++) begin
      idle_nop_error(i[0]);
    end
    require(env.chk.n_answer_due > 0, "nak with nothing to replay, answered by the engine");
    require(env.chk.n_in_sync > 0, "NAK_SENT ended by a NOP numbered rx_expected");
    env.partner.src_enable = 1'b1;
    env.partner.rate_pct = 10;
    env.fdi_rate_pct = 30;
    env.partner.inject_rsvd_cmd = 1'b1;
    env.wait_cycles(300);
    require(env.partner.injected_rsvd_cmd, "payload flit with reserved ack command");
    env.partner.inject_rsvd_type = 1'b1;
    env.wait_cycles(600);
    require(!env.partner.inject_rsvd_type, "reserved flit type");
    env.partner.rate_pct = 50;

    phase("retry buffer full");
    env.fdi_rate_pct = 100;
    env.ready_pct = 100;
    env.wait_cycles(50);
    env.p2d.blackout = 1'b1;
    env.wait_cycles(180);
    env.p2d.blackout = 1'b0;
    env.wait_cycles(300);
    require(env.chk.n_max_out == unsigned'(CFG.retry_flits), "retry_flits flits unacknowledged");
    require(env.chk.n_full_stall > 0, "FDI stalled with the retry buffer full");

    // First the acks resume after the retrain (no link error may follow), then they stay away
    // until the second escalation takes the link down.
    phase("acks stopped: replay timer, escalation, acks back after the retrain");
    acks_stopped(1'b0);
    phase("acks stopped: replay timer, escalation, link error");
    acks_stopped(1'b1);

    phase("mixed errors, retrains, power management");
    env.fdi_rate_pct = 60;
    env.d2p.bit_err_ppm = 10_000;
    env.p2d.bit_err_ppm = 10_000;
    env.p2d.frame_err_ppm = 2_000;
    env.wait_cycles(1500);
    env.start_retrain($urandom_range(60, 5));
    env.wait_running(2000);
    env.wait_cycles(800);
    env.d2p.bit_err_ppm   = 0;
    env.p2d.bit_err_ppm   = 0;
    env.p2d.frame_err_ppm = 0;
    env.wait_cycles(300);
    env.start_pm($urandom_range(80, 10));
    env.wait_running(6000);
    require(env.n_pm > 0, "power-management drain");
    env.wait_cycles(800);

    phase("drain");
    env.drain(20_000);
    phase("end");
    $display("partner: accepted %0d dup %0d gap %0d flit errors %0d naks tx %0d rx %0d %s",
             env.partner.n_accept, env.partner.n_dup, env.partner.n_gap, env.partner.n_flit_err,
             env.partner.n_nak_tx, env.partner.n_nak_rx,
             $sformatf("replays %0d retrains %0d link downs %0d directed %0d",
                       env.partner.n_replay, env.n_retrain, env.n_linkdown, env.n_directed));
    $display("TEST PASSED");
    $finish;
  end

endmodule
