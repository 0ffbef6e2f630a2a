// dnb_retry_rx: receive side of the retry engine.
// Function: checks the CRC of every received F256 flit (dnb_crc_chk; F68 flits come checked by the
//   receive gearbox, whose result is rx_flit_crc_bad) and, in the second check stage,
//   decodes its header and applies the rules of the chapter "Die-to-die adapter" (RF1..RF3,
//   TR8..TR10): a flit error (bad CRC, framing error, reserved flit type or F68 command) or a
//   sequence gap while NORMAL makes a nak of rx_last_good pending and enters NAK_SENT; a good flit
//   passes its ack or nak to the transmitter; a good payload flit numbered rx_expected is
//   delivered on the FDI and leaves NAK_SENT; duplicates are dropped and make the current ack due
//   again. In F68 implicit numbers follow the last good payload flit; after link up, a retrain or
//   a flit error they are unknown until the next explicit number. A good numbered NOP (F256: every
//   NOP; F68: command SEQ) carries the partner's next sequence number: equal to rx_expected it
//   ends NAK_SENT (nothing is missing), else it changes nothing. The nak timer repeats the nak
//   while NAK_SENT; a return to ACTIVE ends NAK_SENT (the partner's resumption replay covers any
//   flit still missing). Raw beats are delivered unchanged with protocol ID 0 and the local stack
//   ID. Nothing is processed while link_active is low.
// fec (F256 with FEC): CRC of bytes 0..243 read from bytes 244..247, unit 30 delivered zero; an
//   uncorrectable flit (adapter's FEC decoder) arrives with rx_flit_crc_bad, a CRC error.
// Latency: rx_flit_valid to pl_valid two cycles (CRC stages; the decision is combinational from
//   the second stage registers). Ack events, status and reports one cycle later.
// Handshakes: none; one flit per cycle, no backpressure.
module dnb_retry_rx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int FDI_W = CFG.fdi_bytes * 8
) (
    // Clock and reset
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Link control
    input  dnb_pkg::flit_fmt_e                                   fmt,
    input  logic                                                 fec,
    input  logic                                                 link_active,
    input  logic                                                 link_reset,
    input  logic                                                 local_stack_id,
    // Received flit stream from the gearbox
    input  logic                                                 rx_flit_valid,
    input  logic                     [dnb_retry_pkg::FLIT_W-1:0] rx_flit,
    input  logic                                                 rx_flit_err,
    input  logic                                                 rx_flit_crc_bad,
    // Receive FDI
    output logic                                                 pl_valid,
    output logic                     [                FDI_W-1:0] pl_data,
    output logic                     [                      1:0] pl_proto_id,
    output logic                                                 pl_stack_id,
    // Acks and naks received, toward the transmitter (one cycle after the flit's decision)
    output logic                                                 ack_valid,
    output logic                                                 ack_nak,
    output logic                     [       dnb_pkg::SEQ_W-1:0] ack_seq,
    // Ack state toward the transmit framer
    output logic                     [       dnb_pkg::SEQ_W-1:0] rx_last_good,
    output logic                                                 nak_pending,
    output logic                                                 ack_resend,
    input  logic                                                 nak_sent,
    output logic                                                 rx_normal,
    // Timer
    input  logic                     [ dnb_reg_pkg::TIMER_W-1:0] nak_timeout,
    // Escalation inputs
    output logic                                                 nak_expired,
    output logic                                                 rx_progress,
    // Events and error report
    output logic                                                 evt_flit_rx,
    output logic                                                 evt_crc_error,
    output logic                                                 evt_frame_error,
    output logic                                                 evt_unsupported_flit_type,
    output logic                                                 evt_seq_error,
    output dnb_reg_pkg::err_report_t                             err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_retry_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != 0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != 0;
  // The receive gearbox checks the CRC of every F68 flit it cuts (it needs the result to find
  // the flit boundaries); this checker computes only the F256 CRC.
  localparam logic [FMT_MASK_W-1:0] CHECK_FORMATS = CFG.formats & ~FMT_MASK_F68;

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_retry_rx: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end

  // Checked flit
  logic                      r_valid;
  flit_fmt_e                 r_fmt;
  logic                      r_ok;
  // The check bytes and, in a narrow configuration, the bits above the widest flit are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ FLIT_W-1:0] r_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      r_err;
  logic                      r_crc_bad;
  logic                      r_fec;

  // Decode of the flit in the second check stage
  logic                      go;
  logic                      is_f256;
  logic                      is_f68;
  logic                      is_seq;
  logic                      is_raw;
  // Reserved header bits are ignored; F256 fields shared with F68 are read from hdr68.
  /* verilator lint_off UNUSEDSIGNAL */
  f256_hdr_t                 hdr256;
  f68_hdr_t                  hdr68;
  /* verilator lint_on UNUSEDSIGNAL */
  flit_type_e                flit_type;
  ack_cmd_e                  cmd;
  logic                      crc_fail;
  logic                      hdr_rsvd;
  logic                      ack_cmd_rsvd;
  logic                      flit_error;
  logic                      good;
  logic                      is_payload;
  logic                      explicit_seq;
  logic        [  SEQ_W-1:0] seq_num;
  logic                      seq_known;
  logic        [  SEQ_W-1:0] seq_ahead;
  logic                      accept;
  logic                      gap;
  logic                      duplicate;
  logic                      nop_numbered;  // a good NOP that carries the partner's next number
  logic                      in_sync;  // NAK_SENT, and such a NOP shows that nothing is missing
  logic                      new_nak;
  logic                      nak_expire;
  logic                      resume;
  logic                      nak_state;  // NAK_SENT, after the return to ACTIVE
  logic                      link_seq_fmt;  // the link runs a sequenced format

  // State
  logic        [  SEQ_W-1:0] rx_expected_q;
  logic        [  SEQ_W-1:0] rx_last_good_q;  // rx_expected - 1, kept as a register
  logic                      nak_state_q;  // NAK_SENT
  logic                      nak_pending_q;
  logic        [TIMER_W-1:0] nak_timer_q;
  logic        [  SEQ_W-1:0] last_seq_q;  // F68: number of the last good payload flit
  logic                      last_seq_known_q;
  logic                      link_active_q;
  logic        [  SEQ_W-1:0] rx_expected_d;
  logic                      nak_state_d;
  logic                      nak_pending_d;
  logic        [TIMER_W-1:0] nak_timer_d;
  logic        [  SEQ_W-1:0] last_seq_d;
  logic                      last_seq_known_d;

  // Registered outputs
  logic                      ack_valid_q;
  logic                      ack_nak_q;
  logic        [  SEQ_W-1:0] ack_seq_q;
  logic                      ack_resend_q;
  logic                      nak_expired_q;
  logic                      rx_progress_q;
  logic                      evt_flit_rx_q;
  logic                      evt_crc_error_q;
  logic                      evt_frame_error_q;
  logic                      evt_unsupported_q;
  logic                      evt_seq_error_q;
  err_report_t               err_q;
  err_report_t               err_d;

  dnb_crc_chk #(
      .CFG          (CFG),
      .TAG_W        (3),
      .CHECK_FORMATS(CHECK_FORMATS)
  ) u_crc_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_flit_valid),
      .in_fmt   (fmt),
      .in_fec   (fec),
      .in_flit  (rx_flit),
      .in_tag   ({fec, rx_flit_crc_bad, rx_flit_err}),
      .out_valid(r_valid),
      .out_fmt  (r_fmt),
      .out_ok   (r_ok),
      .out_flit (r_flit),
      .out_tag  ({r_fec, r_crc_bad, r_err})
  );

  // -------------------------------------------------------------------------------------------
  // Header decode and sequence check (RF1, RF2, TR8)
  // -------------------------------------------------------------------------------------------

  assign go           = r_valid && link_active && !link_reset;
  assign is_f256      = HAS_F256 && (r_fmt == FMT_F256);
  assign is_f68       = HAS_F68 && (r_fmt == FMT_F68);
  assign is_seq       = is_f256 || is_f68;
  assign is_raw       = HAS_RAW && (r_fmt == FMT_RAW);

  assign hdr256       = f256_hdr_t'(r_flit[F256_HDR_W-1:0]);
  assign hdr68        = f68_hdr_t'(r_flit[F68_HDR_W-1:0]);

  // Type, IDs and command sit in the same bits of both headers.
  assign flit_type    = hdr68.flit_type;
  assign cmd          = hdr68.cmd;

  assign crc_fail     = !r_ok || r_crc_bad || r_err;
  assign hdr_rsvd     = (flit_type == FLIT_RSVD) || (is_f68 && (cmd == ACK_CMD_RSVD));
  assign ack_cmd_rsvd = is_f256 && (cmd == ACK_CMD_RSVD);
  assign flit_error   = go && is_seq && (crc_fail || hdr_rsvd);
  assign good         = go && is_seq && !crc_fail && !hdr_rsvd;
  assign is_payload   = good && (flit_type == FLIT_PAYLOAD);

  // F256 numbers every flit; F68 only with command SEQ, else the last good payload number + 1.
  assign explicit_seq = is_f256 || (cmd == ack_cmd_e'(F68_CMD_SEQ));
  always_comb begin
    if (is_f256) begin
      seq_num = hdr256.seq;
    end else if (explicit_seq) begin
      seq_num = hdr68.field;
    end else begin
      seq_num = last_seq_q + 1'b1;
    end
  end
  assign seq_known = explicit_seq || last_seq_known_q;
  assign seq_ahead = seq_num - rx_expected_q;
  assign accept = is_payload && seq_known && (seq_ahead == '0);
  // Ahead by less than half the sequence space (top bit clear) is a gap, else a duplicate.
  assign gap = is_payload && seq_known && (seq_ahead != '0) && !seq_ahead[SEQ_W-1];
  assign duplicate = is_payload && seq_known && seq_ahead[SEQ_W-1];

  // At a return to ACTIVE the partner replays every flit it has outstanding (TR12), which covers
  // every flit this receiver can still be missing, so NAK_SENT ends there. Without this, a lost
  // NOP flit on an idle link (the partner has nothing to replay) would hold NAK_SENT, block
  // power-management entry and, through repeated nak timeouts, escalate to link error.
  assign resume = link_active && !link_active_q;
  assign link_seq_fmt = (HAS_F256 && (fmt == FMT_F256)) || (HAS_F68 && (fmt == FMT_F68));
  assign nak_state = nak_state_q && !resume;

  // A numbered NOP tells the partner's next sequence number (TF5). In NAK_SENT, a number equal to
  // rx_expected shows that every flit the partner sent before the NOP was accepted: the flit error
  // hit a flit without a number of its own (NOP, PDS) and NAK_SENT ends. Any other number (a gap)
  // keeps NAK_SENT and the nak timer; while NORMAL the number is not checked (a NOP can leave in a
  // gap of the partner's replay, ahead of the replayed flits, and would start a needless replay).
  // The number is not a payload number: it neither sets nor validates the F68 implicit numbering.
  assign nop_numbered = good && (flit_type == FLIT_NOP) && explicit_seq;
  assign in_sync = nak_state && nop_numbered && (seq_ahead == '0);

  // A flit error or a gap while NORMAL asks for one nak (TR9).
  assign new_nak = !nak_state && (flit_error || gap);
  assign
      nak_expire = nak_state && !accept && !in_sync && link_active && (nak_timer_q >= nak_timeout);

  // -------------------------------------------------------------------------------------------
  // Delivery (RF3); Raw beats pass unchanged (RW1)
  // -------------------------------------------------------------------------------------------

  assign pl_valid = accept || (go && is_raw);

  // Payload of each format, aligned to unit 0 of the FDI beat.
  logic [FDI_W-1:0] data256;
  logic [FDI_W-1:0] data68;
  logic [FDI_W-1:0] data_raw;

  if (HAS_F256) begin : g_data256
    always_comb begin
      data256 = '0;
      data256[F256_PAYLOAD_W-1:0] = r_flit[F256_PAYLOAD_LSB+:F256_PAYLOAD_W];
      if (r_fec) begin
        data256[F256_PAYLOAD_W-1:F256_FEC_PAYLOAD_W] = '0;
      end
    end
  end else begin : g_no_data256
    (* maybe_unused *) logic unused_fec;
    assign unused_fec = r_fec;
    assign data256    = '0;
  end

  if (HAS_F68) begin : g_data68
    always_comb begin
      data68 = '0;
      data68[F68_PAYLOAD_W-1:0] = r_flit[F68_PAYLOAD_LSB+:F68_PAYLOAD_W];
    end
  end else begin : g_no_data68
    assign data68 = '0;
  end

  if (HAS_RAW) begin : g_data_raw
    assign data_raw = r_flit[FDI_W-1:0];
  end else begin : g_no_data_raw
    assign data_raw = '0;
  end

  always_comb begin
    pl_proto_id = hdr68.proto_id;
    pl_stack_id = hdr68.stack_id;
    if (is_f256) begin
      pl_data = data256;
    end else if (is_f68) begin
      pl_data = data68;
    end else begin
      pl_data     = data_raw;
      pl_proto_id = PROTO_ID_DANUBE;
      pl_stack_id = local_stack_id;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Receiver state
  // -------------------------------------------------------------------------------------------

  always_comb begin
    rx_expected_d = rx_expected_q;
    nak_state_d   = nak_state;
    if (accept) begin
      rx_expected_d = rx_expected_q + 1'b1;
      nak_state_d   = 1'b0;
    end else if (in_sync) begin
      nak_state_d = 1'b0;
    end else if (new_nak) begin
      nak_state_d = 1'b1;
    end
    if (link_reset) begin
      rx_expected_d = '0;
      nak_state_d   = 1'b0;
    end
  end

  // The nak goes out once; the timer asks for it again. An accept, or a NOP that shows nothing
  // missing, makes a nak not yet sent stale.
  always_comb begin
    nak_pending_d = (nak_pending_q && !nak_sent && !resume) || new_nak || nak_expire;
    if (accept || in_sync || link_reset) begin
      nak_pending_d = 1'b0;
    end
  end

  // The nak timer runs in NAK_SENT while ACTIVE and restarts at the nak and at each expiry.
  always_comb begin
    nak_timer_d = nak_timer_q;
    if (link_reset || !nak_state || new_nak || nak_expire) begin
      nak_timer_d = '0;
    end else if (link_active && (nak_timer_q != '1)) begin
      nak_timer_d = nak_timer_q + 1'b1;
    end
  end

  always_comb begin
    last_seq_d       = last_seq_q;
    last_seq_known_d = last_seq_known_q;
    if (is_payload && seq_known) begin
      last_seq_d       = seq_num;
      last_seq_known_d = 1'b1;
    end
    if (link_reset || resume || (is_f68 && flit_error)) begin
      last_seq_known_d = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Error report: the lower code wins; the other errors of the cycle (a flit error, a reserved
  // ack command of a good flit, a gap, a nak timeout) count in its further errors
  // -------------------------------------------------------------------------------------------

  logic [2:0] err_count;

  always_comb begin
    err_count = 3'(flit_error) + 3'(good && ack_cmd_rsvd) + 3'(gap && !nak_state) + 3'(nak_expire);
    err_d = '0;
    if (flit_error && crc_fail) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_CRC;
      err_d.err_context = {24'h0, rx_expected_q};
    end else if (flit_error || (good && ack_cmd_rsvd)) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_HDR_RSVD;
      err_d.err_context = {16'h0, r_flit[15:0]};
    end else if (gap && !nak_state) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_SEQ_GAP;
      err_d.err_context = {16'h0, rx_expected_q, seq_num};
    end else if (nak_expire) begin
      err_d.valid       = 1'b1;
      err_d.code        = ERR_NAK_TIMEOUT;
      err_d.err_context = {24'h0, rx_last_good_q};
    end
    if (err_d.valid) begin
      err_d.more = ERR_MORE_W'(err_count - 1'b1);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_expected_q     <= '0;
      rx_last_good_q    <= '1;
      nak_state_q       <= 1'b0;
      nak_pending_q     <= 1'b0;
      nak_timer_q       <= '0;
      last_seq_q        <= '0;
      last_seq_known_q  <= 1'b0;
      link_active_q     <= 1'b0;
      ack_valid_q       <= 1'b0;
      ack_nak_q         <= 1'b0;
      ack_seq_q         <= '0;
      ack_resend_q      <= 1'b0;
      nak_expired_q     <= 1'b0;
      rx_progress_q     <= 1'b0;
      evt_flit_rx_q     <= 1'b0;
      evt_crc_error_q   <= 1'b0;
      evt_frame_error_q <= 1'b0;
      evt_unsupported_q <= 1'b0;
      evt_seq_error_q   <= 1'b0;
      err_q             <= '0;
    end else begin
      rx_expected_q <= rx_expected_d;
      rx_last_good_q <= rx_expected_d - 1'b1;
      nak_state_q <= nak_state_d;
      nak_pending_q <= nak_pending_d;
      nak_timer_q <= nak_timer_d;
      last_seq_q <= last_seq_d;
      last_seq_known_q <= last_seq_known_d;
      link_active_q <= link_active && !link_reset;
      // An F256 ack command 3 counts as none; PDS flits carry no ack.
      ack_valid_q <= good && (flit_type != FLIT_PDS) &&
          ((cmd == ACK_CMD_ACK) || (cmd == ACK_CMD_NAK));
      ack_nak_q <= (cmd == ACK_CMD_NAK);
      ack_seq_q <= is_f256 ? hdr256.ack_seq : hdr68.field;
      // Duplicates show that the partner missed an ack; the ack is sent again, as after a retrain.
      ack_resend_q <= (duplicate || (resume && link_seq_fmt)) && !link_reset;
      nak_expired_q <= nak_expire && !link_reset;
      // A return to ACTIVE and a NOP in sequence end NAK_SENT as an accept does.
      rx_progress_q <= accept || resume || in_sync;
      evt_flit_rx_q <= good || (go && is_raw);
      evt_crc_error_q <= flit_error;
      evt_frame_error_q <= go && r_err;
      evt_unsupported_q <= flit_error && !crc_fail;
      evt_seq_error_q <= gap && !nak_state;
      err_q <= err_d;
    end
  end

  assign ack_valid                 = ack_valid_q;
  assign ack_nak                   = ack_nak_q;
  assign ack_seq                   = ack_seq_q;
  assign rx_last_good              = rx_last_good_q;
  assign nak_pending               = nak_pending_q;
  assign ack_resend                = ack_resend_q;
  assign rx_normal                 = !nak_state_q;
  assign rx_progress               = rx_progress_q;
  assign nak_expired               = nak_expired_q;
  assign evt_flit_rx               = evt_flit_rx_q;
  assign evt_crc_error             = evt_crc_error_q;
  assign evt_frame_error           = evt_frame_error_q;
  assign evt_unsupported_flit_type = evt_unsupported_q;
  assign evt_seq_error             = evt_seq_error_q;
  assign err_report                = err_q;

endmodule
