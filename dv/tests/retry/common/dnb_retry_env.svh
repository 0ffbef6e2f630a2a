// dnb_retry_env: one dnb_retry_engine (through dnb_retry_tb_if) linked to the partner model by two
// lossy channels, with the port checker, an FDI source, random transmit backpressure and a small
// model of the adapter LSM: retrain (receive stops at a flit boundary, link_active low, flits on
// the wire lost, return to ACTIVE), link down (link_reset) and power-management drain (tx_hold,
// wait for retry_empty and rx_all_acked on both dies, link_active low, wake). With auto_lsm it
// answers escalate_retrain with a retrain and escalate_linkerror with a link down, as the LSM
// table says. drive() runs after the falling clock edge, sample() just before the rising edge.
class dnb_retry_env;

  localparam int FLIT_W = dnb_retry_f256::FLIT_W;
  localparam int PAYLOAD_W = dnb_retry_f256::PAYLOAD_W;

  typedef enum {
    LSM_RUN,
    LSM_QUIESCE,
    LSM_DOWN,
    LSM_RESET,
    LSM_PM_DRAIN
  } lsm_e;

  virtual dnb_retry_tb_if vif;
  dnb_retry_channel       d2p;
  dnb_retry_channel       p2d;
  dnb_retry_partner       partner;
  dnb_retry_checker       chk;
  longint unsigned        now;

  // Knobs
  int unsigned            fdi_rate_pct;
  bit                     fdi_enable;
  int unsigned            ready_pct;
  bit                     auto_lsm;
  bit                     trace;
  int unsigned            retrain_len;
  int unsigned            pm_timeout;

  // Directed corruption: the next engine flit with this number (or the next NOP); the next
  // partner flit of a kind
  int                     d2p_corrupt_seq;
  int unsigned            d2p_corrupt_seq_count;
  bit                     d2p_corrupt_nop;
  int unsigned            p2d_corrupt_nop;
  int unsigned            p2d_corrupt_any;
  int unsigned            p2d_frame_any;
  int unsigned            n_directed;

  // LSM model
  lsm_e                   lsm;
  int unsigned            lsm_cnt;
  int unsigned            lsm_down_len;
  bit                     link_active;
  bit                     tx_hold;
  bit                     link_reset;
  int unsigned            n_retrain;
  int unsigned            n_linkdown;
  int unsigned            n_pm;
  int unsigned            drained_cycles;

  // Per-cycle state
  bit                     fdi_taken;
  bit                     rx_corrupted;

  function new(virtual dnb_retry_tb_if vif, int unsigned retry_flits, int unsigned latency);
    this.vif = vif;
    d2p = new("engine->partner", latency);
    p2d = new("partner->engine", latency);
    partner = new("partner", retry_flits);
    chk = new("engine", retry_flits);
    now = 0;
    fdi_rate_pct = 70;
    fdi_enable = 1'b1;
    ready_pct = 90;
    auto_lsm = 1'b1;
    trace = $test$plusargs("RETRY_TRACE");
    retrain_len = 50;
    pm_timeout = 4000;
    d2p_corrupt_seq = -1;
    d2p_corrupt_seq_count = 0;
    d2p_corrupt_nop = 1'b0;
    p2d_corrupt_nop = 0;
    p2d_corrupt_any = 0;
    p2d_frame_any = 0;
    lsm = LSM_RESET;
    lsm_cnt = 8;
    lsm_down_len = 4;
    link_active = 1'b0;
    tx_hold = 1'b0;
    link_reset = 1'b1;
    fdi_taken = 1'b0;
  endfunction

  function void fail(string msg);
    dnb_retry_fail({"env: ", msg});
  endfunction

  function void set_timers(int unsigned ack_interval, int unsigned nak_timeout,
                           int unsigned replay_timeout, int unsigned replay_limit);
    vif.ack_interval = 24'(ack_interval);
    vif.nak_timeout = 24'(nak_timeout);
    vif.replay_timeout = 24'(replay_timeout);
    vif.replay_limit = 8'(replay_limit);
    chk.set_timers(ack_interval, nak_timeout, replay_timeout, replay_limit);
    partner.ack_interval = ack_interval;
    partner.nak_timeout = nak_timeout;
    partner.replay_timeout = replay_timeout;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // LSM requests
  // ---------------------------------------------------------------------------------------------

  function bit link_running();
    return lsm == LSM_RUN;
  endfunction

  function void start_retrain(int unsigned len);
    if (lsm != LSM_RUN) return;
    lsm = LSM_QUIESCE;
    lsm_cnt = 4;
    lsm_down_len = len;
    n_retrain++;
  endfunction

  function void start_link_down(int unsigned len);
    lsm = LSM_RESET;
    lsm_cnt = len;
    link_active = 1'b0;
    link_reset = 1'b1;
    tx_hold = 1'b0;
    partner.hold = 1'b0;
    d2p.flush();
    p2d.flush();
    partner.link_reset();
    n_linkdown++;
  endfunction

  function void start_pm(int unsigned len);
    if (lsm != LSM_RUN) return;
    lsm = LSM_PM_DRAIN;
    lsm_cnt = pm_timeout;
    lsm_down_len = len;
    tx_hold = 1'b1;
    partner.hold = 1'b1;
    drained_cycles = 0;
    n_pm++;
  endfunction

  function void lsm_step();
    case (lsm)
      LSM_QUIESCE: begin
        if (--lsm_cnt == 0) begin
          link_active = 1'b0;
          d2p.flush();
          p2d.flush();
          partner.link_down();
          lsm = LSM_DOWN;
          lsm_cnt = lsm_down_len;
        end
      end
      LSM_DOWN: begin
        if (lsm_cnt > 0) lsm_cnt--;
        if (lsm_cnt == 0 && !link_reset) begin
          link_active = 1'b1;
          tx_hold = 1'b0;
          partner.hold = 1'b0;
          partner.link_up();
          lsm = LSM_RUN;
        end
      end
      LSM_RESET: begin
        if (--lsm_cnt == 0) begin
          link_reset = 1'b0;
          lsm = LSM_DOWN;
          lsm_cnt = 2;
        end
      end
      LSM_PM_DRAIN: begin
        if (vif.retry_empty && vif.rx_all_acked && partner.drained() && d2p.empty() &&
            p2d.empty()) begin
          drained_cycles++;
        end else begin
          drained_cycles = 0;
        end
        if (drained_cycles >= 4) begin
          link_active = 1'b0;
          partner.link_down();
          lsm = LSM_DOWN;
          lsm_cnt = lsm_down_len;
        end else if (--lsm_cnt == 0) begin
          fail($sformatf(
               "power-management drain not done in %0d cycles %s",
               pm_timeout,
               $sformatf(
                   "(retry_empty %0d rx_all_acked %0d partner drained %0d)",
                   vif.retry_empty,
                   vif.rx_all_acked,
                   partner.drained()
               )
               ));
        end
      end
      LSM_RUN: ;
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per cycle
  // ---------------------------------------------------------------------------------------------

  function void drive();
    dnb_retry_channel::entry_t e;
    logic [FLIT_W-1:0] d;
    // FDI source: a beat is held until taken; lp_valid never depends on pl_trdy
    if (!vif.lp_valid || fdi_taken) begin
      if (fdi_enable && $urandom_range(99) < fdi_rate_pct) begin
        d = '0;
        d[PAYLOAD_W-1:0] = dnb_retry_f256::random_payload();
        vif.lp_data = d;
        vif.lp_proto_id = 2'($urandom);
        vif.lp_stack_id = 1'($urandom);
        vif.lp_valid = 1'b1;
      end else begin
        vif.lp_valid = 1'b0;
      end
    end
    fdi_taken = 1'b0;
    vif.tx_flit_ready = link_active && ($urandom_range(99) < ready_pct);
    vif.rx_flit_valid = 1'b0;
    vif.rx_flit_err = 1'b0;
    rx_corrupted = 1'b0;
    if (lsm != LSM_QUIESCE && link_active && p2d.pop(now, e)) begin
      vif.rx_flit_valid = 1'b1;
      vif.rx_flit = e.flit;
      vif.rx_flit_err = e.err;
      rx_corrupted = e.corrupted;
    end
    vif.link_active = link_active;
    vif.tx_hold = tx_hold;
    vif.link_reset = link_reset;
  endfunction

  function dnb_retry_sample_t capture();
    dnb_retry_sample_t s;
    s.link_active = vif.link_active;
    s.tx_hold = vif.tx_hold;
    s.link_reset = vif.link_reset;
    s.lp_valid = vif.lp_valid;
    s.pl_trdy = vif.pl_trdy;
    s.lp_data = vif.lp_data;
    s.lp_proto = vif.lp_proto_id;
    s.lp_stack = vif.lp_stack_id;
    s.pl_valid = vif.pl_valid;
    s.pl_data = vif.pl_data;
    s.pl_proto = vif.pl_proto_id;
    s.pl_stack = vif.pl_stack_id;
    s.tx_valid = vif.tx_flit_valid;
    s.tx_ready = vif.tx_flit_ready;
    s.tx_flit = vif.tx_flit;
    s.rx_valid = vif.rx_flit_valid;
    s.rx_flit = vif.rx_flit;
    s.rx_err = vif.rx_flit_err;
    s.rx_corrupted = rx_corrupted;
    s.retry_empty = vif.retry_empty;
    s.rx_all_acked = vif.rx_all_acked;
    s.esc_retrain = vif.escalate_retrain;
    s.esc_linkerror = vif.escalate_linkerror;
    s.evt_flit_tx = vif.evt_flit_tx;
    s.evt_flit_rx = vif.evt_flit_rx;
    s.evt_crc_error = vif.evt_crc_error;
    s.evt_nak_tx = vif.evt_nak_tx;
    s.evt_nak_rx = vif.evt_nak_rx;
    s.evt_replay = vif.evt_replay;
    s.evt_escalation = vif.evt_escalation;
    s.evt_seq_error = vif.evt_seq_error;
    s.evt_frame_error = vif.evt_frame_error;
    s.evt_unsupported = vif.evt_unsupported_flit_type;
    s.err = vif.err_report;
    return s;
  endfunction

  static function string flit_text(logic [FLIT_W-1:0] f);
    return $sformatf(
        "t%0d s%0d c%0d a%0d",
        dnb_retry_f256::ftype(
            f
        ),
        dnb_retry_f256::seq(
            f
        ),
        dnb_retry_f256::cmd(
            f
        ),
        dnb_retry_f256::ack_seq(
            f
        )
    );
  endfunction

  // +RETRY_TRACE: one line per cycle with activity, for debugging a failing seed.
  function void trace_cycle(dnb_retry_sample_t s);
    string line;
    line = "";
    if (s.lp_valid && s.pl_trdy) line = {line, $sformatf(" fdi#%0d", chk.next_m)};
    if (s.tx_valid && s.tx_ready) line = {line, " TX[", flit_text(s.tx_flit), "]"};
    if (s.rx_valid) begin
      line = {
        line,
        " RX[",
        flit_text(s.rx_flit),
        s.rx_corrupted ? " BAD" : "",
        s.rx_err ? " FRM" : "",
        "]"
      };
    end
    if (s.pl_valid) line = {line, " pl_valid"};
    if (s.evt_replay) line = {line, " evt_replay"};
    if (s.esc_retrain) line = {line, " esc_retrain"};
    if (s.esc_linkerror) line = {line, " esc_linkerror"};
    if (s.err.valid) line = {line, $sformatf(" err%0h", s.err.code)};
    if (line != "" || !s.link_active) begin
      $display("%0d: la%0d una%0d/%0d next%0d%s", now, s.link_active, chk.una_m, chk.una_early,
               chk.next_m, line);
    end
  endfunction

  function bit d2p_force(logic [FLIT_W-1:0] f);
    if (dnb_retry_f256::ftype(
            f
        ) == dnb_retry_f256::TYPE_PAYLOAD && d2p_corrupt_seq >= 0 && int'(dnb_retry_f256::seq(
            f
        )) == d2p_corrupt_seq) begin
      if (d2p_corrupt_seq_count <= 1) d2p_corrupt_seq = -1;
      else d2p_corrupt_seq_count--;
      n_directed++;
      return 1'b1;
    end
    if (dnb_retry_f256::ftype(f) == dnb_retry_f256::TYPE_NOP && d2p_corrupt_nop) begin
      d2p_corrupt_nop = 1'b0;
      n_directed++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void sample ();
    dnb_retry_sample_t                      s;
    dnb_retry_channel::entry_t              e;
    logic                      [FLIT_W-1:0] pf;
    bit                                     pv;
    bit                                     in_valid;
    bit                                     force_c;
    bit                                     force_f;
    s = capture();
    if (trace) trace_cycle(s);
    chk.observe(now, s);
    if (s.lp_valid && s.pl_trdy) fdi_taken = 1'b1;
    if (s.tx_valid && s.tx_ready && s.link_active) d2p.push(now, s.tx_flit, d2p_force(s.tx_flit));
    // partner
    in_valid = d2p.pop(now, e);
    pv = partner.step(link_active, in_valid, e.flit, e.err, pf);
    while (partner.sent_q.size() > 0) begin
      dnb_retry_partner::beat_t b;
      b = partner.sent_q.pop_front();
      chk.partner_sent(b.payload, b.proto, b.stack);
    end
    while (partner.accepted_q.size() > 0) begin
      dnb_retry_partner::beat_t b;
      b = partner.accepted_q.pop_front();
      chk.partner_accepted(b.payload, b.proto, b.stack, b.seq);
    end
    if (pv) begin
      force_c = 1'b0;
      force_f = 1'b0;
      if (p2d_corrupt_any > 0) begin
        p2d_corrupt_any--;
        force_c = 1'b1;
      end else if (p2d_frame_any > 0) begin
        p2d_frame_any--;
        force_f = 1'b1;
      end else if (p2d_corrupt_nop > 0 && dnb_retry_f256::ftype(
              pf
          ) == dnb_retry_f256::TYPE_NOP) begin
        p2d_corrupt_nop--;
        force_c = 1'b1;
      end
      if (force_c || force_f) n_directed++;
      p2d.push(now, pf, force_c, force_f);
    end
    // LSM reactions (the LSM table: first escalation retrains, the second takes the link down)
    if (auto_lsm && s.esc_linkerror) start_link_down(8);
    else if (auto_lsm && s.esc_retrain) start_retrain(retrain_len);
    lsm_step();
    now++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------------------------------

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  task wait_running(int unsigned max_cycles);
    int unsigned c;
    c = 0;
    while (lsm != LSM_RUN) begin
      @(posedge vif.clk);
      if (++c > max_cycles) fail($sformatf("link not back in ACTIVE after %0d cycles", c));
    end
  endtask

  // Stop both sources and the errors, then wait until everything sent is delivered and both
  // sides are drained.
  task drain(int unsigned max_cycles);
    int unsigned c;
    int unsigned quiet;
    fdi_enable = 1'b0;
    partner.src_enable = 1'b0;
    d2p.bit_err_ppm = 0;
    d2p.frame_err_ppm = 0;
    p2d.bit_err_ppm = 0;
    p2d.frame_err_ppm = 0;
    d2p.blackout = 1'b0;
    p2d.blackout = 1'b0;
    partner.mute = 1'b0;
    c = 0;
    quiet = 0;
    while (quiet < 16) begin
      @(posedge vif.clk);
      if (lsm == LSM_RUN && !vif.lp_valid && chk.d2p_expect_q.size() == 0 &&
          chk.p2d_expect_q.size() == 0 && partner.drained() && vif.retry_empty &&
          vif.rx_all_acked && d2p.empty() && p2d.empty()) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (++c > max_cycles) begin
        fail($sformatf(
             {
               "drain not done in %0d cycles: %0d beats to the partner, %0d to the ",
               "engine, retry_empty %0d rx_all_acked %0d partner drained %0d"
             },
             max_cycles,
             chk.d2p_expect_q.size(),
             chk.p2d_expect_q.size(),
             vif.retry_empty,
             vif.rx_all_acked,
             partner.drained()
             ));
      end
    end
    chk.final_check(vif.retry_empty, vif.rx_all_acked);
  endtask

endclass
