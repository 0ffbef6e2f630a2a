// dnb_retry_checker: checks one dnb_retry_engine from its ports against a model written from the
// chapter "Die-to-die adapter" (TF1..TF7, RF1..RF3, TR1..TR14) and the error table. It sees every
// sampled cycle (observe()) with the channel's knowledge of which received flits were damaged.
// Transmit: no FDI beat is taken outside ACTIVE, under hold, or with retry_flits beats
// unacknowledged by acks that reached the engine (the retry buffer is never overwritten); every
// payload flit carries the beat of its number; the flit stream only goes back to a number when a
// nak, the replay timer or a return to ACTIVE asks for it, and only skips numbers already
// acknowledged; a requested replay starts from the requested number within REPLAY_BUDGET cycles;
// NOPs carry acks no earlier than ack_interval (except the NOP that answers a nak) and pending
// acks leave no later than ack_interval plus ACK_SLACK cycles; a NOP's sequence field is the next
// new number (TF5), and a valid nak with nothing outstanding is answered by a flit within
// NAK_BUDGET cycles. Timers: a replay without a nak must come replay_timeout cycles after the
// last progress or replay start, and one must come then; escalation after replay_limit replays
// (0 acts as 1) without progress, link error at the second, none counted from a return to ACTIVE
// until the first good flit from the partner has been taken (TR7). Receive: pl_valid exactly 2
// cycles
// after each good in-order payload flit and never otherwise, with its payload and IDs; event and
// error-report counts at the end. NAK_SENT ends at an in-order payload flit, at a good NOP whose
// number is rx_expected (TR9) and at a return to ACTIVE.
class dnb_retry_checker;

  localparam int FLIT_W = dnb_retry_f256::FLIT_W;
  localparam int PAYLOAD_W = dnb_retry_f256::PAYLOAD_W;
  localparam int REPLAY_BUDGET = 12;
  localparam int unsigned ACK_SLACK = 8;
  localparam int unsigned TIMER_SLACK = 8;
  localparam int unsigned ESC_SLACK = 8;
  localparam int unsigned RX_LATENCY = 2;
  localparam int unsigned ACK_APPLY = 3;
  localparam int NAK_BUDGET = 12;

  typedef struct {
    logic [PAYLOAD_W-1:0] payload;
    logic [1:0]           proto;
    logic                 stack;
  } beat_t;

  typedef struct {
    longint unsigned      due;
    bit                   accept;
    logic [PAYLOAD_W-1:0] payload;
    logic [1:0]           proto;
    logic                 stack;
    // counts of this flit, applied when its decision is due (dropped at link down)
    bit                   good;
    bit                   crc_error;
    bit                   frame_error;
    bit                   rsvd;
    bit                   rsvd_type;
    bit                   gap;
    bit                   enter_nak;    // a flit error or gap while NORMAL: a nak is due
    bit                   in_sync;      // a NOP that ends NAK_SENT: a nak not yet sent is dropped
  } pred_t;

  typedef struct {
    longint unsigned due;
    bit              nak;
    logic [7:0]      a;
  } ack_t;

  typedef struct {
    longint unsigned at;
    bit              linkerror;
    bit              rx_cause;
  } esc_t;

  string name;
  int unsigned retry_flits;
  int unsigned ack_interval;
  int unsigned nak_timeout;
  int unsigned replay_timeout;
  int unsigned limit;

  // Transmit model
  logic [7:0] next_m;
  logic [7:0] una_early;  // acks applied on arrival (the earliest the engine can know)
  logic [7:0] una_m;  // acks applied ACK_APPLY cycles after arrival
  logic [7:0] next_hist[3];
  beat_t fdi_beat[256];
  beat_t d2p_expect_q[$];  // beats taken, to be accepted by the partner in order
  ack_t ack_q[$];
  logic [7:0] exp_next;  // next number expected in stream order
  logic [7:0] tx_new_next;  // the number after the newest payload flit transmitted
  bit answer_due;  // a valid nak found nothing outstanding: a flit with the number is due
  int answer_budget;
  longint unsigned answer_until;  // a NOP may carry a new ack early until then (the answer)
  bit restart_active;
  logic [7:0] restart_target;
  string restart_cause;
  int restart_budget;
  bit replay_active;
  int unsigned timer_m;
  int unsigned repl_cnt;
  int unsigned esc_cnt;
  esc_t esc_q[$];
  longint unsigned nak_replay_q[$];
  // TR7: from a return to ACTIVE (and from reset) no replay or nak expiry counts toward
  // escalation until a good flit has been received, or until hold_timeout cycles (0: never) have
  // passed without one. Replays are seen one cycle after the engine decides them (evt_replay).
  // The engine reports the good flit one cycle after its receive decision (RX_LATENCY after the
  // receive input) and counts attempts from that cycle on, so a replay seen ESC_OPEN cycles or
  // more after the flit reached the receive input counts; after hold_timeout, one seen
  // hold_timeout + ESC_TIMEOUT_OPEN cycles or more after the return (the hold counter, its
  // registered compare, the hold register).
  localparam int unsigned ESC_OPEN = RX_LATENCY + 2;
  localparam int unsigned ESC_TIMEOUT_OPEN = 3;
  int unsigned hold_timeout = 0;
  bit esc_hold = 1'b1;
  bit esc_opening = 1'b0;
  longint unsigned esc_open_at;
  longint unsigned esc_return_at = 0;
  int unsigned inactive_cycles;
  bit link_active_q;

  // Ack field of the engine's flits
  logic [7:0] last_dut_ack;
  longint unsigned ack_since;
  int unsigned ack_ready_cycles;

  // Receive model
  logic [7:0] rx_exp_m;  // engine's rx_expected as decided by the model
  logic [7:0] delivered;  // engine's rx_expected from its pl_valid
  longint unsigned deliver_time[256];
  pred_t pred_q[$];
  bit pred_enter_nak;
  bit nak_due_active;  // the engine owes a nak of rx_last_good (TR9)
  int nak_due_budget;
  int nak_allowed_budget;  // a nak in the stream is justified for a while
  int unsigned n_nak_due_ok;
  int unsigned n_answer_due;  // naks that found nothing outstanding (TR5: answered)
  int unsigned n_in_sync;  // NAK_SENT ended by a NOP numbered rx_expected (TR9)
  beat_t p2d_expect_q[$];  // partner beats, to be delivered by the engine in order
  bit rx_nak_state;
  int unsigned rx_nak_timer;
  int unsigned rx_expiries;

  // Counts: expected (model) and observed (engine events)
  int unsigned x_flit_rx;
  int unsigned x_crc_error;
  int unsigned x_rsvd_type;
  int unsigned x_frame_error;
  int unsigned x_rsvd;
  int unsigned x_seq_error;
  int unsigned x_flit_tx;
  int unsigned o_flit_rx;
  int unsigned o_crc_error;
  int unsigned o_frame_error;
  int unsigned o_rsvd;
  int unsigned o_seq_error;
  int unsigned o_flit_tx;
  int unsigned o_replay;
  int unsigned o_nak_tx;
  int unsigned o_nak_rx;
  int unsigned o_escalation;
  int unsigned o_esc_retrain;
  int unsigned o_esc_linkerror;
  int unsigned o_err_code[256];

  // Coverage of the directed cases
  int unsigned n_full_stall;
  int unsigned n_max_out;
  int unsigned n_timer_replay;
  int unsigned n_nak_replay;
  int unsigned n_nak_in_replay;
  int unsigned n_nak_back;
  int unsigned n_restart_ok;
  int unsigned n_tx_payload;
  int unsigned n_tx_nop;
  int unsigned n_delivered;
  int unsigned n_accepted_by_partner;
  int unsigned n_rx_cause_esc;

  function new(string name, int unsigned retry_flits);
    this.name = name;
    this.retry_flits = retry_flits;
    link_reset();
  endfunction

  function void fail(string msg);
    dnb_retry_fail({name, ": ", msg});
  endfunction

  function void set_timers(int unsigned ack_interval, int unsigned nak_timeout,
                           int unsigned replay_timeout, int unsigned replay_limit);
    this.ack_interval = ack_interval;
    this.nak_timeout = nak_timeout;
    this.replay_timeout = replay_timeout;
    this.limit = (replay_limit == 0) ? 1 : replay_limit;
  endfunction

  // TR14: everything cleared; beats not yet accepted by the partner are lost.
  function void link_reset();
    next_m = '0;
    una_early = '0;
    una_m = '0;
    foreach (next_hist[i]) next_hist[i] = '0;
    d2p_expect_q.delete();
    ack_q.delete();
    exp_next = '0;
    tx_new_next = '0;
    answer_due = 1'b0;
    answer_until = 0;
    restart_active = 1'b0;
    replay_active = 1'b0;
    timer_m = 0;
    repl_cnt = 0;
    esc_cnt = 0;
    esc_q.delete();
    nak_replay_q.delete();
    last_dut_ack = 8'hFF;
    ack_ready_cycles = 0;
    rx_exp_m = '0;
    delivered = '0;
    pred_q.delete();
    p2d_expect_q.delete();
    rx_nak_state = 1'b0;
    rx_nak_timer = 0;
    rx_expiries = 0;
    esc_hold = 1'b1;
    esc_opening = 1'b0;
    nak_due_active = 1'b0;
    nak_allowed_budget = 0;
  endfunction

  function logic [7:0] out_m();
    return next_m - una_m;
  endfunction

  // a lies in [lo, hi] modulo 256 (window shorter than 128)
  static function bit in_window(logic [7:0] a, logic [7:0] lo, logic [7:0] hi);
    return 8'(a - lo) <= 8'(hi - lo);
  endfunction

  function void partner_sent(logic [PAYLOAD_W-1:0] payload, logic [1:0] proto, logic stack_id);
    beat_t b;
    b.payload = payload;
    b.proto   = proto;
    b.stack   = stack_id;
    p2d_expect_q.push_back(b);
  endfunction

  // The partner accepted a payload flit: it must be the oldest beat the engine took (exactly once,
  // in order).
  function void partner_accepted(logic [PAYLOAD_W-1:0] payload, logic [1:0] proto, logic stack_id,
                                 logic [7:0] seq);
    beat_t b;
    if (d2p_expect_q.size() == 0) fail($sformatf("partner accepted flit %0d never sent", seq));
    b = d2p_expect_q.pop_front();
    if (b.payload != payload || b.proto != proto || b.stack != stack_id) begin
      fail($sformatf(
           "partner accepted flit %0d with the wrong payload or IDs %s",
           seq,
           "(lost, duplicated or reordered beat)"
           ));
    end
    n_accepted_by_partner++;
  endfunction

  function void request_restart(logic [7:0] target, string cause);
    restart_cause  = cause;
    restart_active = 1'b1;
    restart_target = target;
    restart_budget = REPLAY_BUDGET;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Transmit flit checks
  // ---------------------------------------------------------------------------------------------

  function void nak_due();
    nak_due_active = 1'b1;
    nak_due_budget = NAK_BUDGET;
    nak_allowed_budget = NAK_BUDGET + 8;
  endfunction

  function void check_ack_field(longint unsigned now, logic [FLIT_W-1:0] f, bit is_nop, bit hold);
    logic [1:0] c;
    logic [7:0] a;
    logic [7:0] last_good;
    c = dnb_retry_f256::cmd(f);
    a = dnb_retry_f256::ack_seq(f);
    last_good = delivered - 8'd1;
    if (c != dnb_retry_f256::CMD_ACK && c != dnb_retry_f256::CMD_NAK) begin
      fail($sformatf("flit with ack command %0d (TF3)", c));
    end
    if (c == dnb_retry_f256::CMD_NAK) begin
      if (nak_allowed_budget <= 0)
        fail($sformatf("nak %0d without a flit error or nak timeout", a));
      if (nak_due_active) begin
        nak_due_active = 1'b0;
        n_nak_due_ok++;
      end
    end
    if (!in_window(a, last_dut_ack, last_good)) begin
      fail($sformatf(
           "ack field %0d outside [last sent %0d, rx_last_good %0d]", a, last_dut_ack, last_good));
    end
    // the ack became pending at the earliest when the flit after the last value sent was
    // delivered
    ack_since = deliver_time[last_dut_ack+8'd1];
    if (is_nop && c == dnb_retry_f256::CMD_ACK && a != last_dut_ack && !hold &&
        now < ack_since + 64'(ack_interval) && now > answer_until) begin
      fail($sformatf(
           "NOP carries a new ack %0d cycles after it became pending (ack_interval %0d)",
           now - ack_since,
           ack_interval
           ));
    end
    if (a != last_dut_ack) begin
      last_dut_ack = a;
      ack_ready_cycles = 0;
    end
  endfunction

  function void check_tx_flit(longint unsigned now, logic [FLIT_W-1:0] f, bit hold);
    logic  [1:0] t;
    logic  [7:0] s;
    beat_t       b;
    if (!dnb_retry_crc::check(f)) fail("transmitted flit with a wrong CRC-32C");
    t = dnb_retry_f256::ftype(f);
    if (dnb_retry_f256::rsvd5(f) != 0 || dnb_retry_f256::rsvd_hi(f) != 0) begin
      fail("transmitted flit with reserved header bits set");
    end
    x_flit_tx++;
    answer_due = 1'b0;
    if (t == dnb_retry_f256::TYPE_NOP) begin
      n_tx_nop++;
      if (dnb_retry_f256::proto(
              f
          ) != 0 || dnb_retry_f256::stack(
              f
          ) != 0 || dnb_retry_f256::payload(
              f
          ) != '0) begin
        fail("NOP flit with nonzero IDs or payload (TF5)");
      end
      // TF5: the sequence field is next_seq, the number of the next new flit: at least the one
      // after the newest payload flit sent, at most the beats taken (some may still be in the
      // transmit pipeline, or were dropped from it by a retrain and wait for the replay)
      if (8'(dnb_retry_f256::seq(f) - tx_new_next) > 8'(next_m - tx_new_next)) begin
        fail($sformatf(
             "NOP sequence field %0d, expected the next new number (%0d to %0d, TF5)",
             dnb_retry_f256::seq(
                 f
             ),
             tx_new_next,
             next_m
             ));
      end
      check_ack_field(now, f, 1'b1, hold);
      return;
    end
    if (t != dnb_retry_f256::TYPE_PAYLOAD) fail($sformatf("transmitted flit type %0d", t));
    n_tx_payload++;
    check_ack_field(now, f, 1'b0, hold);
    s = dnb_retry_f256::seq(f);
    if (8'(next_m - 8'd1 - s) >= retry_flits) begin
      fail($sformatf(
           "payload flit %0d is not among the last %0d beats taken (next %0d)",
           s,
           retry_flits,
           next_m
           ));
    end
    b = fdi_beat[s];
    if (dnb_retry_f256::payload(
            f
        ) != b.payload || dnb_retry_f256::proto(
            f
        ) != b.proto || dnb_retry_f256::stack(
            f
        ) != b.stack) begin
      fail($sformatf("payload flit %0d differs from the FDI beat of that number", s));
    end
    // stream order: next in order; the requested restart (or, while one is requested, flits of
    // the old order); or a forward jump over acknowledged flits only
    // the requested replay: from the requested number, or further on where acks that arrived
    // since moved una (the read pointer jumps to una); never the plain continuation of the old
    // order, which may still drain from the pipeline, unless it is the requested number itself
    if (restart_active && in_window(
            s, restart_target, una_early
        ) && (s != exp_next || s == restart_target)) begin
      restart_active = 1'b0;
      replay_active  = 1'b1;
      n_restart_ok++;
    end else if (s != exp_next && !restart_active) begin
      if (!(8'(s - exp_next) < 8'd128 && in_window(s, exp_next, una_early))) begin
        fail($sformatf(
             "payload flit %0d out of order: expected %0d (una %0d, next %0d)",
             s,
             exp_next,
             una_m,
             next_m
             ));
      end
    end
    exp_next = s + 8'd1;
    if (s == tx_new_next) tx_new_next = s + 8'd1;
    if (s == next_m - 8'd1) replay_active = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Receive model
  // ---------------------------------------------------------------------------------------------

  function void rx_error();
    if (!rx_nak_state) begin
      pred_enter_nak = 1'b1;
      rx_nak_state   = 1'b1;
      rx_nak_timer   = 0;
    end
  endfunction

  function void rx_input(longint unsigned now, logic [FLIT_W-1:0] f, bit err, bit corrupted);
    pred_t       p;
    ack_t        k;
    logic  [1:0] t;
    logic  [1:0] c;
    logic  [7:0] d;
    t = dnb_retry_f256::ftype(f);
    c = dnb_retry_f256::cmd(f);
    p = '{default: 0};
    p.due = now + 64'(RX_LATENCY);
    pred_enter_nak = 1'b0;
    if (corrupted || err) begin
      p.crc_error   = 1'b1;
      p.frame_error = err;
      rx_error();
    end else if (t == dnb_retry_f256::TYPE_RSVD) begin
      p.crc_error = 1'b1;
      p.rsvd = 1'b1;
      p.rsvd_type = 1'b1;
      rx_error();
    end else begin
      p.good = 1'b1;
      if (esc_hold && !esc_opening) begin
        esc_opening = 1'b1;
        esc_open_at = now + 64'(ESC_OPEN);
      end
      if (c == dnb_retry_f256::CMD_RSVD) p.rsvd = 1'b1;
      if (c == dnb_retry_f256::CMD_ACK || c == dnb_retry_f256::CMD_NAK) begin
        k.due = now + 64'(ACK_APPLY);
        k.nak = (c == dnb_retry_f256::CMD_NAK);
        k.a   = dnb_retry_f256::ack_seq(f);
        if ((8'(k.a - (una_early - 8'd1))) <= 8'(next_m - una_early)) begin
          una_early = k.a + 8'd1;
          ack_q.push_back(k);
        end
      end
      // TR9: a NOP whose number is rx_expected shows that nothing is missing
      if (t == dnb_retry_f256::TYPE_NOP && rx_nak_state && dnb_retry_f256::seq(f) == rx_exp_m) begin
        p.in_sync = 1'b1;
        n_in_sync++;
        rx_nak_state = 1'b0;
        rx_expiries  = 0;
      end
      if (t == dnb_retry_f256::TYPE_PAYLOAD) begin
        d = dnb_retry_f256::seq(f) - rx_exp_m;
        if (d == 0) begin
          p.accept = 1'b1;
          p.payload = dnb_retry_f256::payload(f);
          p.proto = dnb_retry_f256::proto(f);
          p.stack = dnb_retry_f256::stack(f);
          rx_exp_m = rx_exp_m + 8'd1;
          rx_nak_state = 1'b0;
          rx_expiries = 0;
        end else if (d < 8'd128) begin
          if (!rx_nak_state) p.gap = 1'b1;
          rx_error();
        end
      end
    end
    p.enter_nak = pred_enter_nak;
    pred_q.push_back(p);
  endfunction

  function void rx_output(longint unsigned now, bit pl_valid, logic [FLIT_W-1:0] pl_data,
                          logic [1:0] pl_proto, logic pl_stack);
    pred_t p;
    beat_t b;
    bit    want;
    want = 1'b0;
    if (pred_q.size() > 0 && pred_q[0].due <= now) begin
      p = pred_q.pop_front();
      want = p.accept;
      x_flit_rx += 32'(p.good);
      x_crc_error += 32'(p.crc_error);
      x_frame_error += 32'(p.frame_error);
      x_rsvd += 32'(p.rsvd);
      x_rsvd_type += 32'(p.rsvd_type);
      x_seq_error += 32'(p.gap);
      if (p.enter_nak) nak_due();
      if (p.accept || p.in_sync) nak_due_active = 1'b0;
    end
    if (pl_valid != want) begin
      fail(
          want ? "good in-order payload flit not delivered 2 cycles after it arrived" :
              "pl_valid without a good in-order payload flit 2 cycles before");
    end
    if (!pl_valid) return;
    if (pl_data[PAYLOAD_W+:FLIT_W-PAYLOAD_W] != '0) fail("delivered beat with unit 31 nonzero");
    if (pl_data[PAYLOAD_W-1:0] != p.payload || pl_proto != p.proto || pl_stack != p.stack) begin
      fail("delivered payload or IDs differ from the received flit");
    end
    if (p2d_expect_q.size() == 0) fail("delivered a beat the partner never sent");
    b = p2d_expect_q.pop_front();
    if (b.payload != p.payload || b.proto != p.proto || b.stack != p.stack) begin
      fail("delivered beat is not the partner's next beat (lost, duplicated or reordered)");
    end
    delivered = delivered + 8'd1;
    deliver_time[delivered-8'd1] = now;
    n_delivered++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Timers and escalation
  // ---------------------------------------------------------------------------------------------

  // Whether an attempt in cycle now is held from counting toward escalation.
  function bit esc_held(longint unsigned now);
    if (esc_hold && esc_opening && now >= esc_open_at) begin
      esc_hold = 1'b0;
      esc_opening = 1'b0;
    end
    if (esc_hold && hold_timeout != 0 &&
        now >= esc_return_at + 64'(hold_timeout) + 64'(ESC_TIMEOUT_OPEN)) begin
      esc_hold = 1'b0;
      esc_opening = 1'b0;
    end
    return esc_hold;
  endfunction

  function void expect_escalation(longint unsigned now, bit rx_cause);
    esc_t e;
    e.at = now;
    e.rx_cause = rx_cause;
    if (rx_cause) begin
      e.linkerror = 1'b0;
    end else begin
      esc_cnt++;
      e.linkerror = (esc_cnt >= 2);
    end
    esc_q.push_back(e);
  endfunction

  function void apply_acks(longint unsigned now);
    ack_t       k;
    logic [7:0] new_una;
    while (ack_q.size() > 0 && ack_q[0].due <= now) begin
      k = ack_q.pop_front();
      new_una = k.a + 8'd1;
      if (new_una != una_m) begin
        una_m = new_una;
        timer_m = 0;
        repl_cnt = 0;
        esc_cnt = 0;
      end
      if (k.nak && out_m() != 0) begin
        if (replay_active) begin
          n_nak_in_replay++;
          if (8'(exp_next - new_una) > 8'd1 && 8'(exp_next - new_una) < 8'd128) n_nak_back++;
        end
        nak_replay_q.push_back(now);
        request_restart(una_m, "nak");
      end else if (k.nak) begin
        n_answer_due++;
        answer_due = 1'b1;
        answer_budget = NAK_BUDGET;
        answer_until = now + 64'(unsigned'(NAK_BUDGET));
      end
    end
    if (restart_active && out_m() == 0) restart_active = 1'b0;
    if (out_m() == 0) replay_active = 1'b0;
  endfunction

  function void replay_event(longint unsigned now);
    o_replay++;
    if (nak_replay_q.size() > 0 && now - nak_replay_q[0] <= 4) begin
      void'(nak_replay_q.pop_front());
      n_nak_replay++;
    end else begin
      if (timer_m + TIMER_SLACK < replay_timeout || out_m() == 0) begin
        fail($sformatf(
             "replay without a nak %0d cycles after progress or the last replay %s",
             timer_m,
             $sformatf(
                 "(replay_timeout %0d, out %0d)", replay_timeout, out_m()
             )
             ));
      end
      n_timer_replay++;
      request_restart(una_m, "replay timer");
    end
    timer_m = 0;
    if (esc_held(now)) return;
    repl_cnt++;
    if (repl_cnt >= limit) begin
      repl_cnt = 0;
      expect_escalation(now, 1'b0);
    end
  endfunction

  function void escalation_event(longint unsigned now, bit linkerror);
    int hit;
    hit = -1;
    foreach (esc_q[i]) begin
      if (hit < 0 && (esc_q[i].linkerror == linkerror || esc_q[i].rx_cause) &&
          now + 64'(ESC_SLACK) >= esc_q[i].at && now <= esc_q[i].at + 64'(ESC_SLACK))
        hit = i;
    end
    if (hit < 0) begin
      fail($sformatf(
           "unexpected %s (replays without progress %0d of %0d, escalations %0d)",
           linkerror ? string'("escalate_linkerror") : string'("escalate_retrain"),
           repl_cnt,
           limit,
           esc_cnt
           ));
    end
    if (esc_q[hit].rx_cause) n_rx_cause_esc++;
    esc_q.delete(hit);
  endfunction

  function void timers(longint unsigned now, bit active);
    if (active && out_m() != 0) timer_m++;
    else if (out_m() == 0) timer_m = 0;
    if (active && out_m() != 0 && timer_m > replay_timeout + TIMER_SLACK) begin
      fail($sformatf(
           "replay timer did not fire: %0d cycles without progress (timeout %0d)",
           timer_m,
           replay_timeout
           ));
    end
    if (active && rx_nak_state) begin
      rx_nak_timer++;
      if (rx_nak_timer >= nak_timeout) begin
        rx_nak_timer = 0;
        if (!esc_held(now)) rx_expiries++;
        nak_due();
        if (rx_expiries >= limit) begin
          rx_expiries = 0;
          expect_escalation(now, 1'b1);
        end
      end
    end
    if (nak_replay_q.size() > 0 && now > nak_replay_q[0] + 4) begin
      fail("valid nak with flits outstanding did not start a replay (evt_replay)");
    end
    foreach (esc_q[i]) begin
      if (!esc_q[i].rx_cause && now > esc_q[i].at + 64'(ESC_SLACK)) begin
        fail($sformatf(
             "%s missing after %0d replays without progress",
             esc_q[i].linkerror ? string'("escalate_linkerror") : string'("escalate_retrain"),
             limit
             ));
      end
    end
    // a receiver-side expectation that was not taken is dropped (a nak may have been lost)
    while (esc_q.size() > 0 && esc_q[0].rx_cause && now > esc_q[0].at + 64'(ESC_SLACK))
    void'(esc_q.pop_front());
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One sampled cycle
  // ---------------------------------------------------------------------------------------------

  function void observe(longint unsigned now, dnb_retry_sample_t s);
    beat_t b;
    // events
    if (s.evt_flit_tx) o_flit_tx++;
    if (s.evt_flit_rx) o_flit_rx++;
    if (s.evt_crc_error) o_crc_error++;
    if (s.evt_frame_error) o_frame_error++;
    if (s.evt_unsupported) o_rsvd++;
    if (s.evt_seq_error) o_seq_error++;
    if (s.evt_nak_tx) o_nak_tx++;
    if (s.evt_nak_rx) o_nak_rx++;
    if (s.evt_escalation) o_escalation++;
    if (s.err.valid) o_err_code[s.err.code]++;
    if (s.link_reset) begin
      link_reset();
      esc_return_at = now + 1;
      link_active_q = s.link_active;
      return;
    end
    // link state edges
    if (s.link_active && !link_active_q) begin
      // TR12: replay from una when flits are outstanding; the receiver returns to NORMAL
      if (out_m() != 0) request_restart(una_m, "return to ACTIVE");
      exp_next = (out_m() != 0) ? una_m : next_m;
      replay_active = 1'b0;
      rx_nak_state = 1'b0;
      rx_expiries = 0;
      ack_ready_cycles = 0;
      esc_hold = 1'b1;
      esc_opening = 1'b0;
      esc_return_at = now;
    end
    if (!s.link_active && link_active_q) begin
      restart_active = 1'b0;
      nak_due_active = 1'b0;
      answer_due     = 1'b0;
      replay_active  = 1'b0;
      if (pred_q.size() > 0) fail("testbench: link_active fell with received flits in flight");
    end
    link_active_q   = s.link_active;
    inactive_cycles = s.link_active ? 0 : inactive_cycles + 1;
    // FDI transmit
    if (s.lp_valid && s.pl_trdy) begin
      if (!s.link_active) fail("FDI beat taken outside ACTIVE");
      if (s.tx_hold) fail("FDI beat taken under tx_hold");
      if (8'(next_m - una_early) >= retry_flits) begin
        fail($sformatf(
             "FDI beat taken with %0d flits unacknowledged: retry buffer overwritten",
             8'(next_m - una_early)
             ));
      end
      b.payload = s.lp_data[PAYLOAD_W-1:0];
      b.proto = s.lp_proto;
      b.stack = s.lp_stack;
      fdi_beat[next_m] = b;
      d2p_expect_q.push_back(b);
      next_m = next_m + 8'd1;
      if (8'(next_m - una_early) > n_max_out) n_max_out = 32'(8'(next_m - una_early));
    end else if (s.lp_valid && s.link_active && !s.tx_hold &&
                 8'(next_m - una_early) >= retry_flits) begin
      n_full_stall++;
    end
    // retry_empty must not claim empty while a beat taken 2 cycles ago is unacknowledged
    if (s.retry_empty && 8'(next_hist[1] - una_early) != 0) begin
      fail("retry_empty high with flits unacknowledged");
    end
    next_hist[2] = next_hist[1];
    next_hist[1] = next_hist[0];
    next_hist[0] = next_m;
    // transmit flits
    if (s.tx_valid && !s.link_active && inactive_cycles > 2) begin
      fail("tx_flit_valid outside ACTIVE");
    end
    if (s.tx_valid && s.tx_ready && s.link_active) check_tx_flit(now, s.tx_flit, s.tx_hold);
    if (s.link_active && (s.tx_ready || !s.tx_valid)) begin
      if (restart_active) begin
        restart_budget--;
        if (restart_budget <= 0) begin
          fail($sformatf(
               "replay from %0d (%s) did not start within %0d cycles (una %0d next %0d)",
               restart_target,
               restart_cause,
               REPLAY_BUDGET,
               una_m,
               next_m
               ));
        end
      end
      if (answer_due && --answer_budget <= 0) begin
        fail($sformatf("nak with nothing to replay not answered within %0d cycles (TF5)", NAK_BUDGET
             ));
      end
      if (nak_due_active && --nak_due_budget <= 0) begin
        fail($sformatf(
             "nak of %0d not sent within %0d cycles of the flit error", delivered - 8'd1, NAK_BUDGET
             ));
      end
      if (nak_allowed_budget > 0) nak_allowed_budget--;
      if (last_dut_ack != delivered - 8'd1) begin
        ack_ready_cycles++;
        if (ack_ready_cycles > ack_interval + ACK_SLACK) begin
          fail($sformatf(
               "pending ack %0d not sent within ack_interval %0d + %0d cycles",
               delivered - 8'd1,
               ack_interval,
               ACK_SLACK
               ));
        end
      end
    end
    if (last_dut_ack == delivered - 8'd1) ack_ready_cycles = 0;
    // receive
    rx_output(now, s.pl_valid, s.pl_data, s.pl_proto, s.pl_stack);
    if (s.rx_valid) begin
      if (!s.link_active) fail("testbench: flit delivered outside ACTIVE");
      rx_input(now, s.rx_flit, s.rx_err, s.rx_corrupted);
    end
    apply_acks(now);
    if (s.evt_replay) replay_event(now);
    if (s.esc_retrain && s.esc_linkerror) fail("escalate_retrain and escalate_linkerror together");
    if (s.esc_retrain) begin
      o_esc_retrain++;
      escalation_event(now, 1'b0);
    end
    if (s.esc_linkerror) begin
      o_esc_linkerror++;
      escalation_event(now, 1'b1);
    end
    timers(now, s.link_active);
  endfunction

  // End of test: all traffic delivered, counts agree with the model.
  function void final_check(bit retry_empty, bit rx_all_acked);
    if (d2p_expect_q.size() != 0) begin
      fail($sformatf("%0d beats taken from the FDI never reached the partner", d2p_expect_q.size()
           ));
    end
    if (p2d_expect_q.size() != 0) begin
      fail($sformatf("%0d partner beats never delivered on the FDI", p2d_expect_q.size()));
    end
    if (!retry_empty) fail("retry_empty low after the drain");
    if (!rx_all_acked) fail("rx_all_acked low after the drain");
    if (o_flit_tx != x_flit_tx) begin
      fail($sformatf("evt_flit_tx %0d, flits transmitted %0d", o_flit_tx, x_flit_tx));
    end
    if (o_flit_rx != x_flit_rx) begin
      fail($sformatf("evt_flit_rx %0d, good flits received %0d", o_flit_rx, x_flit_rx));
    end
    if (o_crc_error != x_crc_error) begin
      fail($sformatf("evt_crc_error %0d, flit errors received %0d", o_crc_error, x_crc_error));
    end
    if (o_frame_error != x_frame_error) begin
      fail($sformatf("evt_frame_error %0d, framing errors %0d", o_frame_error, x_frame_error));
    end
    if (o_rsvd != x_rsvd_type) begin
      fail($sformatf("evt_unsupported_flit_type %0d, reserved flit types %0d", o_rsvd, x_rsvd_type
           ));
    end
    if (o_seq_error != x_seq_error) begin
      fail($sformatf("evt_seq_error %0d, gaps while NORMAL %0d", o_seq_error, x_seq_error));
    end
    // ERR_CRC, ERR_HDR_RSVD and ERR_SEQ_GAP are the lowest codes and come from the receiver,
    // which decides at most one flit per cycle, so none of them can hide another
    if (o_err_code[dnb_reg_pkg::ERR_CRC] != x_crc_error - x_rsvd_type) begin
      fail($sformatf(
           "ERR_CRC reported %0d times, CRC and framing errors %0d",
           o_err_code[dnb_reg_pkg::ERR_CRC],
           x_crc_error - x_rsvd_type
           ));
    end
    if (o_err_code[dnb_reg_pkg::ERR_HDR_RSVD] != x_rsvd) begin
      fail($sformatf(
           "ERR_HDR_RSVD reported %0d times, reserved headers %0d",
           o_err_code[dnb_reg_pkg::ERR_HDR_RSVD],
           x_rsvd
           ));
    end
    if (o_err_code[dnb_reg_pkg::ERR_SEQ_GAP] != x_seq_error) begin
      fail($sformatf(
           "ERR_SEQ_GAP reported %0d times, gaps while NORMAL %0d",
           o_err_code[dnb_reg_pkg::ERR_SEQ_GAP],
           x_seq_error
           ));
    end
    if (o_err_code[dnb_reg_pkg::ERR_ACK_INVALID] != 0) fail("ERR_ACK_INVALID for valid acks");
    if (o_err_code[dnb_reg_pkg::ERR_REPLAY_TIMEOUT] > n_timer_replay ||
        (n_timer_replay > 0 && o_err_code[dnb_reg_pkg::ERR_REPLAY_TIMEOUT] == 0)) begin
      fail($sformatf(
           "ERR_REPLAY_TIMEOUT reported %0d times, timer replays %0d",
           o_err_code[dnb_reg_pkg::ERR_REPLAY_TIMEOUT],
           n_timer_replay
           ));
    end
    // an escalation by the replay timer coincides with ERR_REPLAY_TIMEOUT, which has the lower
    // code and wins
    if (o_err_code[dnb_reg_pkg::ERR_ESCALATION] > o_escalation) begin
      fail($sformatf(
           "ERR_ESCALATION reported %0d times, escalations %0d",
           o_err_code[dnb_reg_pkg::ERR_ESCALATION],
           o_escalation
           ));
    end
    if (o_escalation != o_esc_retrain + o_esc_linkerror) begin
      fail($sformatf(
           "evt_escalation %0d, escalation requests %0d",
           o_escalation,
           o_esc_retrain + o_esc_linkerror
           ));
    end
  endfunction

  function string summary();
    return $sformatf(
        {
          "payload tx %0d nop tx %0d delivered %0d partner-accepted %0d max-out %0d ",
          "full-stall %0d replays %0d (nak %0d timer %0d) nak-in-replay %0d ",
          "backward %0d restarts %0d esc retrain %0d linkerror %0d rx-cause %0d ",
          "crc-err %0d frame %0d rsvd %0d gap %0d naks due and sent %0d"
        },
        n_tx_payload,
        n_tx_nop,
        n_delivered,
        n_accepted_by_partner,
        n_max_out,
        n_full_stall,
        o_replay,
        n_nak_replay,
        n_timer_replay,
        n_nak_in_replay,
        n_nak_back,
        n_restart_ok,
        o_esc_retrain,
        o_esc_linkerror,
        n_rx_cause_esc,
        x_crc_error,
        x_frame_error,
        x_rsvd,
        x_seq_error,
        n_nak_due_ok
    );
  endfunction

endclass
