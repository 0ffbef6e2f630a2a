// dnb_retry_tx_frame: transmit flit framing of the retry engine.
//
// Function: per transmit slot picks the flit to send (chapter "Die-to-die adapter", TF7): a flit
//   held in the skid register, else a replayed flit read from the retry buffer, else a new FDI
//   beat, else a NOP flit when an ack or nak is due (TF5). It builds the header with the current
//   ack field (F256 TF3: ACK of rx_last_good, or NAK while a nak is pending; F68 TF4: explicit
//   sequence number, nak, changed ack, else sequence number), zeroes the check bytes and passes
//   the flit through the CRC generator (dnb_crc_gen), then inserts the CRC. A NOP carries next_seq
//   (F256: sequence field; F68: command SEQ, sent at once after a nak with nothing to replay,
//   nak_answer). Raw beats pass unchanged. The skid register catches the one flit that arrives
//   while the pipeline stalls, so pl_trdy and the buffer read are decided from registers only.
//   Also packs buffer entries. fec (F256 with FEC, static while the link is up): payload unit 30
//   is sent zero and the CRC covers bytes 0..243 and sits in bytes 244..247; the FEC parity is
//   added after this framer.
// Latency: two cycles from a taken FDI beat (or a buffer read result) to tx_flit_valid when the
//   gearbox does not stall; a stall holds the whole pipeline.
// Handshakes: tx_flit_valid/tx_flit_ready (valid and data hold until the transfer, except that
//   link_active low drops F256 and F68 flits from the pipeline; they are replayed); the buffer read
//   result is consumed or moved to the skid register in the cycle after the read.
module dnb_retry_tx_frame #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int FDI_W = CFG.fdi_bytes * 8,
    localparam int ENTRY_W = dnb_retry_pkg::ENTRY_HDR_W + dnb_retry_pkg::stored_payload_w(
        CFG.formats
    )
) (
    // Clock and reset
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Link control
    input  dnb_pkg::flit_fmt_e                             fmt,
    input  logic                                           fec,
    input  logic                                           link_active,
    input  logic                                           tx_hold,
    input  logic                                           link_reset,
    // New flit from the FDI, taken this cycle
    input  logic                                           fdi_take,
    input  logic               [       dnb_pkg::SEQ_W-1:0] take_seq,
    input  logic               [                FDI_W-1:0] lp_data,
    input  logic               [                      1:0] lp_proto_id,
    input  logic                                           lp_stack_id,
    output logic               [              ENTRY_W-1:0] wr_entry,
    // Replay read: issued this cycle, result the next cycle
    input  logic                                           rd_issue,
    input  logic                                           rd_first,
    input  logic               [              ENTRY_W-1:0] rd_entry,
    // Queue control with the transmit controller
    input  logic                                           flush_queue,
    input  logic                                           seq_break,
    input  logic                                           nak_answer,
    output logic                                           read_slot_ok,
    output logic                                           queue_busy_d,
    // Ack state of the receiver
    input  logic               [       dnb_pkg::SEQ_W-1:0] rx_last_good,
    input  logic                                           nak_pending,
    input  logic                                           ack_resend,
    output logic                                           nak_sent,
    output logic                                           ack_pending,
    output logic                                           answer_pending,
    // Timer
    input  logic               [ dnb_reg_pkg::TIMER_W-1:0] ack_interval,
    // Transmit flit stream toward the gearbox
    output logic                                           tx_flit_valid,
    input  logic                                           tx_flit_ready,
    output logic               [dnb_retry_pkg::FLIT_W-1:0] tx_flit,
    output logic                                           tx_flit_replay_start,
    // Events
    output logic                                           evt_flit_tx,
    output logic                                           evt_nak_tx
);

  import dnb_pkg::*;
  import dnb_retry_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != 0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != 0;
  localparam int STORE_W = stored_payload_w(CFG.formats);
  localparam int CAND_W = cand_payload_w(CFG.formats, CFG.fdi_bytes);
  localparam int RUN_W = 4;
  localparam logic [RUN_W-1:0] IMPLICIT_MAX = RUN_W'(CFG.seq_explicit_max - 1);

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_retry_tx_frame: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (CFG.seq_explicit_max < 1 || CFG.seq_explicit_max > (1 << RUN_W)) begin : g_bad_explicit
    $error("dnb_retry_tx_frame: seq_explicit_max must be 1..%0d", 1 << RUN_W);
  end
  if (HAS_F256 && FDI_W < F256_PAYLOAD_W) begin : g_bad_fdi
    $error("dnb_retry_tx_frame: F256 needs a 256-byte FDI");
  end

  // Retry buffer entry and transmit candidate
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic               stack_id;
    logic [1:0]         proto_id;
    logic [STORE_W-1:0] payload;
  } entry_t;

  typedef struct packed {
    logic              replay_first;
    logic [SEQ_W-1:0]  seq;
    logic              stack_id;
    logic [1:0]        proto_id;
    logic [CAND_W-1:0] payload;
  } cand_t;

  logic                                   is_f256;
  logic                                   is_f68;
  logic                                   is_seq;
  entry_t                                 rd_fields;
  cand_t                                  cand_fdi;
  cand_t                                  cand_rd;
  cand_t                                  cand;
  cand_t                                  skid_q;
  logic                                   skid_valid_q;
  logic                                   skid_valid_d;
  logic                                   skid_load;
  logic                                   rd_pending_q;
  logic                                   rd_pending_d;
  logic                                   rd_first_q;
  logic                                   have_payload;
  logic                                   nop_due;
  logic                                   send_nop;
  logic                                   gen_valid;
  logic                                   advance;
  logic                                   enter;

  // Header state
  logic      [                 SEQ_W-1:0] ack_sent_q;
  logic                                   ack_resend_q;
  logic      [  dnb_reg_pkg::TIMER_W-1:0] ack_timer_q;
  logic                                   ack_due_q;  // the pending ack waited ack_interval cycles
  logic      [                 RUN_W-1:0] implicit_run_q;
  logic                                   force_explicit_q;
  logic                                   evt_flit_tx_q;
  logic                                   evt_nak_tx_q;
  logic      [                 SEQ_W-1:0] ack_sent_d;
  logic                                   ack_resend_d;
  logic      [  dnb_reg_pkg::TIMER_W-1:0] ack_timer_d;
  logic      [                 RUN_W-1:0] implicit_run_d;
  logic                                   force_explicit_d;
  logic                                   force_explicit;  // the register or a break this cycle
  logic                                   answer_q;  // a NOP with next_seq is due (nak_answer)
  logic                                   answer_d;

  // Built flit
  f68_hdr_t                               hdr68;
  logic                                   carries_nak;
  logic                                   carries_ack;
  logic                                   carries_seq;  // F256 any flit; F68 command SEQ
  logic                                   granule_start;  // start at a granule (F68 gearbox)
  logic      [                CAND_W-1:0] payload;
  logic      [                FLIT_W-1:0] gen_flit;

  // CRC generator output
  logic                                   out_valid;
  flit_fmt_e                              out_fmt;
  logic                                   out_fec;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 31:16 are unused in a configuration without F256.
  logic      [dnb_crc_pkg::CRC_MAX_W-1:0] out_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [                FLIT_W-1:0] out_flit;
  logic                                   out_replay_start;

  assign is_f256 = HAS_F256 && (fmt == FMT_F256);
  assign is_f68  = HAS_F68 && (fmt == FMT_F68);
  assign is_seq  = is_f256 || is_f68;

  // -------------------------------------------------------------------------------------------
  // Buffer entry of a new flit, candidates and the slot choice
  // -------------------------------------------------------------------------------------------

  always_comb begin
    wr_entry = entry_t'{
        seq: take_seq,
        stack_id: lp_stack_id,
        proto_id: lp_proto_id,
        payload: lp_data[STORE_W-1:0]
    };
  end

  assign rd_fields = entry_t'(rd_entry);

  always_comb begin
    cand_fdi                     = '0;
    cand_fdi.seq                 = take_seq;
    cand_fdi.stack_id            = lp_stack_id;
    cand_fdi.proto_id            = lp_proto_id;
    cand_fdi.payload[FDI_W-1:0]  = lp_data;
    cand_rd                      = '0;
    cand_rd.replay_first         = rd_first_q;
    cand_rd.seq                  = rd_fields.seq;
    cand_rd.stack_id             = rd_fields.stack_id;
    cand_rd.proto_id             = rd_fields.proto_id;
    cand_rd.payload[STORE_W-1:0] = rd_fields.payload;
  end

  // Order: the skid register holds the oldest flit, then the read result, then the FDI beat; the
  // transmit controller never offers two of them unless the older one is in the skid register.
  always_comb begin
    if (skid_valid_q) begin
      cand = skid_q;
    end else if (rd_pending_q) begin
      cand = cand_rd;
    end else begin
      cand = cand_fdi;
    end
  end

  assign have_payload = (skid_valid_q || rd_pending_q || fdi_take) && !flush_queue;
  assign nop_due = is_seq && link_active &&
      (nak_pending || answer_q || (ack_pending && (tx_hold || ack_due_q)));
  assign send_nop = !have_payload && !flush_queue && nop_due;
  assign gen_valid = have_payload || send_nop;
  assign advance = !out_valid || tx_flit_ready;
  assign enter = gen_valid && advance;

  // Skid register and read result. A read is issued only when the read result can be taken or
  // moved into the skid register in the next cycle.
  assign skid_load = !skid_valid_q && (rd_pending_q || fdi_take) && !advance && !flush_queue;

  always_comb begin
    if (flush_queue) begin
      skid_valid_d = 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_d = !advance;
    end else begin
      skid_valid_d = skid_load;
    end
  end

  // A read issued in a flush cycle belongs to the new order and survives the flush.
  always_comb begin
    if (rd_issue) begin
      rd_pending_d = 1'b1;
    end else if (flush_queue) begin
      rd_pending_d = 1'b0;
    end else if (!skid_valid_q) begin
      rd_pending_d = 1'b0;
    end else begin
      rd_pending_d = rd_pending_q;
    end
  end

  assign read_slot_ok = flush_queue || !(rd_pending_q && skid_valid_q);
  assign queue_busy_d = skid_valid_d || rd_pending_d;

  // -------------------------------------------------------------------------------------------
  // Header build (TF3, TF4, TF5)
  // -------------------------------------------------------------------------------------------

  assign ack_pending = (rx_last_good != ack_sent_q) || ack_resend_q;

  // A break in the transmitted order (link up, return to ACTIVE, read pointer jump) applies to the
  // payload flit of the same cycle already.
  assign force_explicit = force_explicit_q || seq_break;

  always_comb begin
    hdr68           = '0;
    hdr68.flit_type = send_nop ? FLIT_NOP : FLIT_PAYLOAD;
    if (send_nop) begin
      // A NOP carries one field: its own nak first, then the answer to the partner's nak, else
      // the ack. The answer then follows in the next free slot.
      if (nak_pending) begin
        hdr68.cmd   = ACK_CMD_NAK;
        hdr68.field = rx_last_good;
      end else if (answer_q) begin
        hdr68.cmd   = ack_cmd_e'(F68_CMD_SEQ);
        hdr68.field = take_seq;
      end else begin
        hdr68.cmd   = ACK_CMD_ACK;
        hdr68.field = rx_last_good;
      end
    end else begin
      hdr68.stack_id = cand.stack_id;
      hdr68.proto_id = cand.proto_id;
      if (force_explicit || answer_q || cand.replay_first || (implicit_run_q >= IMPLICIT_MAX)) begin
        hdr68.cmd   = ack_cmd_e'(F68_CMD_SEQ);
        hdr68.field = cand.seq;
      end else if (nak_pending) begin
        hdr68.cmd   = ACK_CMD_NAK;
        hdr68.field = rx_last_good;
      end else if (ack_pending) begin
        hdr68.cmd   = ACK_CMD_ACK;
        hdr68.field = rx_last_good;
      end else begin
        hdr68.cmd   = ack_cmd_e'(F68_CMD_SEQ);
        hdr68.field = cand.seq;
      end
    end
  end

  assign carries_nak = is_f256 ? nak_pending : (hdr68.cmd == ACK_CMD_NAK);
  assign carries_ack = is_f256 || (hdr68.cmd == ACK_CMD_ACK) || (hdr68.cmd == ACK_CMD_NAK);
  assign carries_seq = is_f256 || (hdr68.cmd == ack_cmd_e'(F68_CMD_SEQ));

  // NOP payload is zero; the check bytes are zero until the CRC is inserted.
  assign payload = send_nop ? '0 : cand.payload;

  // Flit of each format with zero check bytes; only the configured formats are built.
  logic [FLIT_W-1:0] flit256;
  logic [FLIT_W-1:0] flit68;
  logic [FLIT_W-1:0] flit_raw;

  if (HAS_F256) begin : g_flit256
    f256_hdr_t hdr256;

    always_comb begin
      hdr256           = '0;
      hdr256.ack_seq   = rx_last_good;
      hdr256.ack_cmd   = nak_pending ? ACK_CMD_NAK : ACK_CMD_ACK;
      hdr256.flit_type = send_nop ? FLIT_NOP : FLIT_PAYLOAD;
      // A NOP's sequence field is next_seq: no FDI beat is taken in a NOP's slot.
      hdr256.seq       = send_nop ? take_seq : cand.seq;
      if (!send_nop) begin
        hdr256.stack_id = cand.stack_id;
        hdr256.proto_id = cand.proto_id;
      end
    end

    always_comb begin
      flit256 = '0;
      flit256[F256_HDR_W-1:0] = hdr256;
      flit256[F256_PAYLOAD_LSB+:F256_PAYLOAD_W] = payload[F256_PAYLOAD_W-1:0];
      // FEC layout: unit 30 is zero, the check bytes follow unit 29.
      if (fec) begin
        flit256[F256_FEC_CRC_LSB+:F256_PAYLOAD_W-F256_FEC_PAYLOAD_W] = '0;
      end
    end
  end else begin : g_no_flit256
    assign flit256 = '0;
  end

  if (HAS_F68) begin : g_flit68
    always_comb begin
      flit68 = '0;
      flit68[F68_HDR_W-1:0] = hdr68;
      flit68[F68_PAYLOAD_LSB+:F68_PAYLOAD_W] = payload[F68_PAYLOAD_W-1:0];
    end
  end else begin : g_no_flit68
    assign flit68 = '0;
  end

  if (HAS_RAW) begin : g_flit_raw
    always_comb begin
      flit_raw = '0;
      flit_raw[FDI_W-1:0] = payload[FDI_W-1:0];
    end
  end else begin : g_no_flit_raw
    assign flit_raw = '0;
  end

  always_comb begin
    if (is_f256) begin
      gen_flit = flit256;
    end else if (is_f68) begin
      gen_flit = flit68;
    end else begin
      gen_flit = flit_raw;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Ack and explicit-sequence state, updated when a flit enters the pipeline
  // -------------------------------------------------------------------------------------------

  assign nak_sent = enter && is_seq && carries_nak;

  always_comb begin
    ack_sent_d   = ack_sent_q;
    ack_resend_d = ack_resend_q || ack_resend;
    if (link_reset) begin
      ack_sent_d   = '1;
      ack_resend_d = 1'b0;
    end else if (enter && is_seq && carries_ack) begin
      ack_sent_d   = rx_last_good;
      ack_resend_d = ack_resend;
    end
  end

  always_comb begin
    ack_timer_d = ack_timer_q;
    if (link_reset || !ack_pending || (enter && is_seq && carries_ack)) begin
      ack_timer_d = '0;
    end else if (link_active && (ack_timer_q != '1)) begin
      ack_timer_d = ack_timer_q + 1'b1;
    end
  end

  // The answer to a nak with nothing to replay: due until a flit that carries the number enters
  // (F256: any flit; F68: a NOP or payload flit with command SEQ); dropped when the link stops
  // (the return to ACTIVE ends NAK_SENT). In F68 the partner's implicit numbering is unknown after
  // its flit error, so the next payload flit is explicit too.
  always_comb begin
    answer_d = answer_q;
    if (enter && is_seq && carries_seq) begin
      answer_d = 1'b0;
    end
    if (nak_answer) begin
      answer_d = 1'b1;
    end
    if (link_reset || !link_active || !is_seq) begin
      answer_d = 1'b0;
    end
  end

  assign answer_pending = answer_q;

  always_comb begin
    implicit_run_d   = implicit_run_q;
    force_explicit_d = force_explicit || (nak_answer && is_f68);
    if (enter && is_f68 && !send_nop) begin
      if (hdr68.cmd == ack_cmd_e'(F68_CMD_SEQ)) begin
        implicit_run_d   = '0;
        force_explicit_d = 1'b0;
      end else begin
        implicit_run_d = implicit_run_q + 1'b1;
      end
    end
    if (link_reset) begin
      implicit_run_d = '0;
    end
  end

  // The F68 gearbox starts a flit with this flag at a multiple of the granule (TG2): the first
  // flit of a replay, and the NOP that answers a nak. Both go to a receiver that had a flit error
  // and tests candidates only at those positions (TG4).
  assign granule_start = send_nop ? (is_f68 && answer_q && !nak_pending) : cand.replay_first;

  // -------------------------------------------------------------------------------------------
  // CRC pipeline and output
  // -------------------------------------------------------------------------------------------

  dnb_crc_gen #(
      .CFG  (CFG),
      .TAG_W(1)
  ) u_crc_gen (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    ((!link_active && is_seq) || link_reset),
      .advance  (advance),
      .in_valid (gen_valid),
      .in_fmt   (fmt),
      .in_fec   (is_f256 && fec),
      .in_flit  (gen_flit),
      .in_tag   (granule_start),
      .out_valid(out_valid),
      .out_fmt  (out_fmt),
      .out_fec  (out_fec),
      .out_crc  (out_crc),
      .out_flit (out_flit),
      .out_tag  (out_replay_start)
  );

  always_comb begin
    tx_flit = out_flit;
    if (HAS_F256 && (out_fmt == FMT_F256) && out_fec) begin
      tx_flit[F256_FEC_CRC_LSB+:CRC32_W] = {
        out_crc[7:0], out_crc[15:8], out_crc[23:16], out_crc[31:24]
      };
    end else if (HAS_F256 && (out_fmt == FMT_F256)) begin
      tx_flit[F256_CRC_LSB+:CRC32_W] = {
        out_crc[7:0], out_crc[15:8], out_crc[23:16], out_crc[31:24]
      };
    end else if (HAS_F68 && (out_fmt == FMT_F68)) begin
      tx_flit[F68_CRC_LSB+:CRC16_W] = {out_crc[7:0], out_crc[15:8]};
    end
  end

  assign tx_flit_valid        = out_valid;
  // Qualified, so that the flag is known from reset on (the tag register has no reset).
  assign tx_flit_replay_start = out_valid && out_replay_start;

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q     <= 1'b0;
      rd_pending_q     <= 1'b0;
      ack_sent_q       <= '1;
      ack_resend_q     <= 1'b0;
      ack_timer_q      <= '0;
      ack_due_q        <= 1'b0;
      implicit_run_q   <= '0;
      force_explicit_q <= 1'b1;
      answer_q         <= 1'b0;
      evt_flit_tx_q    <= 1'b0;
      evt_nak_tx_q     <= 1'b0;
    end else begin
      skid_valid_q     <= skid_valid_d;
      rd_pending_q     <= rd_pending_d;
      ack_sent_q       <= ack_sent_d;
      ack_resend_q     <= ack_resend_d;
      ack_timer_q      <= ack_timer_d;
      ack_due_q        <= (ack_timer_d >= ack_interval);
      implicit_run_q   <= implicit_run_d;
      force_explicit_q <= force_explicit_d;
      answer_q         <= answer_d;
      evt_flit_tx_q    <= tx_flit_valid && tx_flit_ready;
      evt_nak_tx_q     <= nak_sent;
    end
  end

  // Datapath: the skid register and the replay flag of the pending read result.
  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_q <= cand;
    end
    if (rd_issue) begin
      rd_first_q <= rd_first;
    end
  end

  assign evt_flit_tx = evt_flit_tx_q;
  assign evt_nak_tx  = evt_nak_tx_q;

endmodule
