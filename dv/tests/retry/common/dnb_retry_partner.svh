// dnb_retry_partner: model of the partner die's adapter in F256, written from the chapter
// "Die-to-die adapter" (TF1..TF7, RF1..RF3, TR1..TR14). Transmit: numbers its own payload beats,
// keeps them until acknowledged (retry_flits outstanding at most), every flit carries ACK of
// rx_last_good or a pending NAK, NOP flits (sequence field next_seq, TF5) for a nak at once, in
// answer to a nak with nothing to replay at once and for an ack pending for ack_interval cycles
// (at once under hold), go-back-N replay on nak, on its replay timer and at return to ACTIVE.
// Receive: checks the CRC itself, processes the ack field of every good flit, accepts in-order
// payload flits, drops duplicates (the ack becomes pending again), naks flit errors and gaps once
// (NORMAL / NAK_SENT), leaves NAK_SENT on a good NOP whose number is rx_expected, and repeats the
// nak on its nak timer. The received
// stream of the engine under test is checked here too: TF3 (ack command never NONE), ack values
// that are valid for this transmitter (TR3), legal flit types and reserved bits 0.
// step() runs one cycle: receive the flit the channel delivers, then choose this cycle's flit.
class dnb_retry_partner;

  localparam int FLIT_W = dnb_retry_f256::FLIT_W;
  localparam int PAYLOAD_W = dnb_retry_f256::PAYLOAD_W;

  typedef struct {
    logic [PAYLOAD_W-1:0] payload;
    logic [1:0]           proto;
    logic                 stack;
    logic [7:0]           seq;
  } beat_t;

  // Configuration and knobs
  string             name;
  int unsigned       retry_flits;
  int unsigned       ack_interval;
  int unsigned       nak_timeout;
  int unsigned       replay_timeout;
  int unsigned       rate_pct;  // probability that a new payload beat is ready in a cycle
  bit                src_enable;  // the partner's protocol layer offers beats
  bit                hold;  // power-management drain: no new beats, acks in NOPs at once
  bit                mute;  // transmit nothing at all (directed ack loss)
  bit                inject_rsvd_cmd;  // next payload flit carries the reserved ack command 3
  bit                inject_rsvd_type;  // next NOP goes out with the reserved flit type 3
  bit                injected_rsvd_cmd;  // set when the flit with ack command 3 went out

  // Transmitter
  logic        [7:0] next_seq;
  logic        [7:0] una;
  logic        [7:0] rd_ptr;
  bit                replaying;
  int unsigned       replay_timer;
  beat_t             buffer                                                                   [256];
  bit                beat_ready;
  beat_t             beat;

  // Receiver
  logic        [7:0] rx_expected;
  bit                nak_state;
  bit                nak_pending;
  bit                answer_pending;  // a nak with nothing to replay: a numbered flit is due
  int unsigned       nak_timer;
  logic        [7:0] last_ack_sent;
  bit                ack_force;
  int unsigned       ack_wait;

  // Outputs to the testbench: payload beats accepted (in order), new beats numbered
  beat_t             accepted_q                                                               [  $];
  beat_t             sent_q                                                                   [  $];

  // Statistics
  int unsigned       n_accept;
  int unsigned       n_dup;
  int unsigned       n_gap;
  int unsigned       n_flit_err;
  int unsigned       n_nak_tx;
  int unsigned       n_nak_rx;
  int unsigned       n_replay;
  int unsigned       n_nop_tx;
  int unsigned       n_payload_tx;

  function new(string name, int unsigned retry_flits);
    this.name = name;
    this.retry_flits = retry_flits;
    ack_interval = 8;
    nak_timeout = 128;
    replay_timeout = 256;
    rate_pct = 50;
    src_enable = 1'b1;
    hold = 1'b0;
    mute = 1'b0;
    inject_rsvd_cmd = 1'b0;
    inject_rsvd_type = 1'b0;
    injected_rsvd_cmd = 1'b0;
    beat_ready = 1'b0;
    link_reset();
  endfunction

  function void fail(string msg);
    dnb_retry_fail({name, ": ", msg});
  endfunction

  // TR14: link down clears every retry state; unacknowledged flits are lost.
  function void link_reset();
    next_seq = '0;
    una = '0;
    rd_ptr = '0;
    replaying = 1'b0;
    replay_timer = 0;
    rx_expected = '0;
    nak_state = 1'b0;
    nak_pending = 1'b0;
    answer_pending = 1'b0;
    nak_timer = 0;
    last_ack_sent = 8'hFF;
    ack_force = 1'b0;
    ack_wait = 0;
  endfunction

  function logic [7:0] outstanding();
    return next_seq - una;
  endfunction

  function logic [7:0] rx_last_good();
    return rx_expected - 8'd1;
  endfunction

  function bit ack_is_pending();
    return (rx_last_good() != last_ack_sent) || ack_force;
  endfunction

  // TR13 on this side: nothing outstanding, NORMAL, no nak or ack pending.
  function bit drained();
    return outstanding() == 0 && !nak_state && !nak_pending && !answer_pending && !ack_is_pending();
  endfunction

  // TR12: return to ACTIVE replays everything outstanding (not counted); the receiver makes its
  // ack pending again (the partner may have missed it).
  function void link_up();
    if (outstanding() != 0) begin
      replaying = 1'b1;
      rd_ptr = una;
    end
    ack_force = 1'b1;
  endfunction

  // TR11: transmission stops; the buffer, numbers and receiver state are kept, timers held.
  function void link_down();
    replaying = 1'b0;
    answer_pending = 1'b0;
  endfunction

  function void start_replay();
    replaying = 1'b1;
    rd_ptr = una;
    replay_timer = 0;
    n_replay++;
  endfunction

  // TR3..TR5: ack and nak processing.
  function void process_ack(logic [1:0] cmd, logic [7:0] a);
    logic [7:0] out;
    logic [7:0] new_una;
    out = outstanding();
    if ((8'(a - (una - 8'd1))) > out) begin
      fail($sformatf(
           "invalid %s %0d from the engine: una %0d next_seq %0d",
           cmd == dnb_retry_f256::CMD_NAK ? "nak" : "ack",
           a,
           una,
           next_seq
           ));
      return;
    end
    new_una = a + 8'd1;
    if (new_una != una) begin
      una = new_una;
      replay_timer = 0;
      if (replaying && 8'(rd_ptr - una) > outstanding()) rd_ptr = una;
      if (replaying && una == next_seq) replaying = 1'b0;
    end
    if (cmd == dnb_retry_f256::CMD_NAK) begin
      n_nak_rx++;
      if (outstanding() != 0) start_replay();
      else answer_pending = 1'b1;
    end
  endfunction

  function void flit_error();
    n_flit_err++;
    if (!nak_state) begin
      nak_state   = 1'b1;
      nak_pending = 1'b1;
      nak_timer   = 0;
    end
  endfunction

  function void receive(logic [FLIT_W-1:0] f, bit err);
    logic  [1:0] t;
    logic  [1:0] c;
    logic  [7:0] d;
    beat_t       b;
    t = dnb_retry_f256::ftype(f);
    if (!dnb_retry_crc::check(f) || err || t == dnb_retry_f256::TYPE_RSVD) begin
      flit_error();
      return;
    end
    c = dnb_retry_f256::cmd(f);
    if (c == dnb_retry_f256::CMD_NONE || c == dnb_retry_f256::CMD_RSVD) begin
      fail($sformatf("engine flit with ack command %0d (TF3: always ACK or NAK)", c));
    end
    if (t == dnb_retry_f256::TYPE_PDS) fail("engine sent a PDS flit in F256");
    if (dnb_retry_f256::rsvd5(f) != 1'b0 || dnb_retry_f256::rsvd_hi(f) != 8'h00) begin
      fail("engine flit with reserved header bits set");
    end
    process_ack(c, dnb_retry_f256::ack_seq(f));
    // TR9: a NOP carries the engine's next sequence number; equal to rx_expected, nothing the
    // engine sent is missing and NAK_SENT ends.
    if (t == dnb_retry_f256::TYPE_NOP && nak_state && dnb_retry_f256::seq(f) == rx_expected) begin
      nak_state   = 1'b0;
      nak_pending = 1'b0;
      nak_timer   = 0;
    end
    if (t != dnb_retry_f256::TYPE_PAYLOAD) return;
    d = dnb_retry_f256::seq(f) - rx_expected;
    if (d == 0) begin
      b.payload = dnb_retry_f256::payload(f);
      b.proto = dnb_retry_f256::proto(f);
      b.stack = dnb_retry_f256::stack(f);
      b.seq = dnb_retry_f256::seq(f);
      accepted_q.push_back(b);
      n_accept++;
      rx_expected = rx_expected + 8'd1;
      nak_state   = 1'b0;
      nak_pending = 1'b0;
      nak_timer   = 0;
    end else if (d < 8'd128) begin
      n_gap++;
      if (!nak_state) begin
        nak_state   = 1'b1;
        nak_pending = 1'b1;
        nak_timer   = 0;
      end
    end else begin
      n_dup++;
      ack_force = 1'b1;
    end
  endfunction

  function void timers();
    if (nak_state) begin
      nak_timer++;
      if (nak_timer >= nak_timeout) begin
        nak_pending = 1'b1;
        nak_timer   = 0;
      end
    end
    if (outstanding() != 0) begin
      replay_timer++;
      if (replay_timer >= replay_timeout) start_replay();
    end else begin
      replay_timer = 0;
    end
    if (ack_is_pending()) ack_wait++;
    else ack_wait = 0;
  endfunction

  // Ack field of the flit going out now (TF3); a nak leaves in exactly one flit.
  function void ack_field(output logic [1:0] cmd, output logic [7:0] a);
    a = rx_last_good();
    if (nak_pending) begin
      cmd = dnb_retry_f256::CMD_NAK;
      nak_pending = 1'b0;
      n_nak_tx++;
    end else begin
      cmd = dnb_retry_f256::CMD_ACK;
    end
    last_ack_sent = a;
    ack_force = 1'b0;
    ack_wait = 0;
    // every F256 flit carries a number: the answer to a nak has gone out
    answer_pending = 1'b0;
  endfunction

  function logic [FLIT_W-1:0] payload_flit(beat_t b);
    logic [1:0] cmd;
    logic [7:0] a;
    ack_field(cmd, a);
    if (inject_rsvd_cmd) begin
      cmd = dnb_retry_f256::CMD_RSVD;
      inject_rsvd_cmd = 1'b0;
      injected_rsvd_cmd = 1'b1;
    end
    n_payload_tx++;
    return dnb_retry_f256::make(
        dnb_retry_f256::TYPE_PAYLOAD, b.proto, b.stack, cmd, b.seq, a, b.payload
    );
  endfunction

  function logic [FLIT_W-1:0] nop_flit();
    logic [1:0] cmd;
    logic [7:0] a;
    logic [1:0] t;
    ack_field(cmd, a);
    t = dnb_retry_f256::TYPE_NOP;
    if (inject_rsvd_type) begin
      t = dnb_retry_f256::TYPE_RSVD;
      inject_rsvd_type = 1'b0;
    end
    n_nop_tx++;
    return dnb_retry_f256::make(t, 2'd0, 1'b0, cmd, next_seq, a, '0);
  endfunction

  // One cycle. active: link ACTIVE (else nothing is received or sent and the timers hold).
  function bit step(bit active, bit in_valid, logic [FLIT_W-1:0] in_flit, bit in_err,
                    output logic [FLIT_W-1:0] out_flit);
    bit new_ok;
    out_flit = '0;
    if (!active) return 1'b0;
    if (in_valid) receive(in_flit, in_err);
    timers();
    // the protocol layer's next beat (held until taken, like an FDI source)
    if (!beat_ready && src_enable && $urandom_range(99) < rate_pct) begin
      beat.payload = dnb_retry_f256::random_payload();
      beat.proto   = 2'($urandom);
      beat.stack   = 1'($urandom);
      beat_ready   = 1'b1;
    end
    if (mute) return 1'b0;
    new_ok = beat_ready && !hold && 32'(outstanding()) < retry_flits;
    // TF7 slot order
    if ((nak_pending || answer_pending) && !replaying && !new_ok) begin
      out_flit = nop_flit();
      return 1'b1;
    end
    if (replaying) begin
      out_flit = payload_flit(buffer[rd_ptr]);
      rd_ptr   = rd_ptr + 8'd1;
      if (rd_ptr == next_seq) replaying = 1'b0;
      return 1'b1;
    end
    if (new_ok) begin
      beat.seq = next_seq;
      buffer[next_seq] = beat;
      sent_q.push_back(beat);
      next_seq   = next_seq + 8'd1;
      beat_ready = 1'b0;
      out_flit   = payload_flit(beat);
      return 1'b1;
    end
    if (ack_is_pending() && (ack_wait >= ack_interval || hold)) begin
      out_flit = nop_flit();
      return 1'b1;
    end
    return 1'b0;
  endfunction

endclass
