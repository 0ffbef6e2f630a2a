// dnb_retry_engine: flit framing, CRC and go-back-N retry of the die-to-die adapter.
//
// Function: transmit: takes FDI payload beats, numbers them, keeps them in the retry buffer
//   until acknowledged, frames them as F256 or F68 flits with the current ack field and the CRC,
//   adds NOP flits for due acks and naks, and replays on nak, replay timeout and return to ACTIVE
//   (dnb_retry_tx_ctrl, dnb_retry_tx_frame, dnb_retry_buffer). Receive: checks the F256 CRC (F68
//   flits arrive checked by the receive gearbox, rx_flit_crc_bad), decodes the header, delivers
//   good in-order payload flits on the FDI, drops duplicates, naks errors and gaps and passes
//   received acks to the transmitter (dnb_retry_rx); a nak with nothing to replay is answered with
//   a NOP carrying next_seq, which ends the partner's NAK_SENT. Repeated recovery without progress
//   escalates to retrain, then link error (dnb_retry_escalation). Raw beats pass both ways
//   unchanged. fec selects the F256 layout with FEC (30 payload units, CRC in bytes 244..247);
//   the FEC encoder and decoder sit outside, in the adapter. Rules: chapter "Die-to-die adapter".
// Latency: FDI transfer to tx_flit_valid 2 cycles; rx_flit_valid to FDI pl_valid 2 cycles; a nak
//   decoded in cycle t starts the replay in t+1, its first read in t+2, its first flit leaves at
//   tx_flit_valid in t+5.
// Handshakes: FDI transmit lp_valid/pl_trdy (pl_trdy from a register, gated by link_active and
//   tx_hold); tx_flit_valid/tx_flit_ready (flits dropped without transfer only when link_active
//   falls); FDI receive and rx_flit without backpressure.
module dnb_retry_engine #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // FDI: payload flits in (transmit) and out (receive)
           dnb_fdi_if.adapter                                    fdi,
    // Transmit flit stream toward the gearbox (whole flits with header and CRC)
    output logic                                                 tx_flit_valid,
    input  logic                                                 tx_flit_ready,
    output logic                     [dnb_retry_pkg::FLIT_W-1:0] tx_flit,
    output logic                                                 tx_flit_replay_start,
    // Receive flit stream from the gearbox (whole flits), no backpressure
    input  logic                                                 rx_flit_valid,
    input  logic                     [dnb_retry_pkg::FLIT_W-1:0] rx_flit,
    input  logic                                                 rx_flit_err,
    input  logic                                                 rx_flit_crc_bad,
    // Control from the adapter LSM
    input  dnb_pkg::flit_fmt_e                                   flit_fmt,
    input  logic                                                 fec,
    input  logic                                                 link_active,
    input  logic                                                 tx_hold,
    input  logic                                                 link_reset,
    input  logic                                                 local_stack_id,
    // Status to the adapter LSM
    output logic                                                 retry_empty,
    output logic                                                 rx_all_acked,
    output logic                                                 escalate_retrain,
    output logic                                                 escalate_linkerror,
    // Timers and limits (register block)
    input  logic                     [ dnb_reg_pkg::TIMER_W-1:0] ack_interval,
    input  logic                     [ dnb_reg_pkg::TIMER_W-1:0] nak_timeout,
    input  logic                     [ dnb_reg_pkg::TIMER_W-1:0] replay_timeout,
    input  logic                     [ dnb_reg_pkg::LIMIT_W-1:0] replay_limit,
    input  logic                     [ dnb_reg_pkg::TIMER_W-1:0] escalation_hold,
    // Events (one cycle each)
    output logic                                                 evt_flit_tx,
    output logic                                                 evt_flit_rx,
    output logic                                                 evt_crc_error,
    output logic                                                 evt_nak_tx,
    output logic                                                 evt_nak_rx,
    output logic                                                 evt_replay,
    output logic                                                 evt_escalation,
    output logic                                                 evt_seq_error,
    output logic                                                 evt_frame_error,
    output logic                                                 evt_unsupported_flit_type,
    // Error report (first-error capture; the lowest code of the cycle)
    output dnb_reg_pkg::err_report_t                             err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != 0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != 0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != 0;
  localparam int ADDR_W = $clog2(CFG.retry_flits);
  localparam int ENTRY_W = dnb_retry_pkg::ENTRY_HDR_W + dnb_retry_pkg::stored_payload_w(
      CFG.formats
  );

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_retry_engine: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end

  // Effective format: one the configuration does not support carries nothing.
  flit_fmt_e                 fmt;
  logic                      fmt_valid;
  logic                      seq_fmt;

  // Transmit controller and framer
  logic                      fdi_take;
  logic        [  SEQ_W-1:0] take_seq;
  logic                      buf_wr_en;
  logic        [ ADDR_W-1:0] buf_wr_addr;
  logic                      buf_rd_en;
  logic        [ ADDR_W-1:0] buf_rd_addr;
  logic                      rd_first;
  logic        [ENTRY_W-1:0] wr_entry;
  logic        [ENTRY_W-1:0] rd_entry;
  logic                      read_slot_ok;
  logic                      queue_busy_d;
  logic                      flush_queue;
  logic                      seq_break;
  logic                      nak_answer;
  logic                      answer_pending;
  logic                      tx_progress;
  logic                      replay_counted;
  logic                      nak_sent;
  logic                      ack_pending;
  err_report_t               tx_err;

  // Receiver
  logic                      ack_valid;
  logic                      ack_nak;
  logic        [  SEQ_W-1:0] ack_seq;
  logic        [  SEQ_W-1:0] rx_last_good;
  logic                      nak_pending;
  logic                      ack_resend;
  logic                      rx_normal;
  logic                      nak_expired;
  logic                      rx_progress;
  err_report_t               rx_err;
  err_report_t               esc_err;

  always_comb begin
    case (flit_fmt)
      FMT_F256: fmt = HAS_F256 ? FMT_F256 : FMT_NONE;
      FMT_F68:  fmt = HAS_F68 ? FMT_F68 : FMT_NONE;
      FMT_RAW:  fmt = HAS_RAW ? FMT_RAW : FMT_NONE;
      FMT_NONE: fmt = FMT_NONE;
      default:  fmt = FMT_NONE;
    endcase
  end

  assign fmt_valid = (fmt != FMT_NONE);
  assign seq_fmt   = (fmt == FMT_F256) || (fmt == FMT_F68);

  // -------------------------------------------------------------------------------------------
  // Transmit
  // -------------------------------------------------------------------------------------------

  dnb_retry_tx_ctrl #(
      .CFG(CFG)
  ) u_tx_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_fmt       (seq_fmt),
      .fmt_valid     (fmt_valid),
      .link_active   (link_active),
      .tx_hold       (tx_hold),
      .link_reset    (link_reset),
      .lp_valid      (fdi.lp_valid),
      .pl_trdy       (fdi.pl_trdy),
      .fdi_take      (fdi_take),
      .take_seq      (take_seq),
      .ack_valid     (ack_valid),
      .ack_nak       (ack_nak),
      .ack_seq       (ack_seq),
      .buf_wr_en     (buf_wr_en),
      .buf_wr_addr   (buf_wr_addr),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_addr   (buf_rd_addr),
      .rd_first      (rd_first),
      .read_slot_ok  (read_slot_ok),
      .queue_busy_d  (queue_busy_d),
      .flush_queue   (flush_queue),
      .seq_break     (seq_break),
      .nak_answer    (nak_answer),
      .replay_timeout(replay_timeout),
      .retry_empty   (retry_empty),
      .tx_progress   (tx_progress),
      .replay_counted(replay_counted),
      .evt_nak_rx    (evt_nak_rx),
      .evt_replay    (evt_replay),
      .err_report    (tx_err)
  );

  dnb_retry_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk     (clk),
      .wr_en   (buf_wr_en),
      .wr_addr (buf_wr_addr),
      .wr_entry(wr_entry),
      .rd_en   (buf_rd_en),
      .rd_addr (buf_rd_addr),
      .rd_entry(rd_entry)
  );

  dnb_retry_tx_frame #(
      .CFG(CFG)
  ) u_tx_frame (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fmt                 (fmt),
      .fec                 (fec),
      .link_active         (link_active),
      .tx_hold             (tx_hold),
      .link_reset          (link_reset),
      .fdi_take            (fdi_take),
      .take_seq            (take_seq),
      .lp_data             (fdi.lp_data),
      .lp_proto_id         (fdi.lp_proto_id),
      .lp_stack_id         (fdi.lp_stack_id),
      .wr_entry            (wr_entry),
      .rd_issue            (buf_rd_en),
      .rd_first            (rd_first),
      .rd_entry            (rd_entry),
      .flush_queue         (flush_queue),
      .seq_break           (seq_break),
      .nak_answer          (nak_answer),
      .read_slot_ok        (read_slot_ok),
      .queue_busy_d        (queue_busy_d),
      .rx_last_good        (rx_last_good),
      .nak_pending         (nak_pending),
      .ack_resend          (ack_resend),
      .nak_sent            (nak_sent),
      .ack_pending         (ack_pending),
      .answer_pending      (answer_pending),
      .ack_interval        (ack_interval),
      .tx_flit_valid       (tx_flit_valid),
      .tx_flit_ready       (tx_flit_ready),
      .tx_flit             (tx_flit),
      .tx_flit_replay_start(tx_flit_replay_start),
      .evt_flit_tx         (evt_flit_tx),
      .evt_nak_tx          (evt_nak_tx)
  );

  // -------------------------------------------------------------------------------------------
  // Receive
  // -------------------------------------------------------------------------------------------

  dnb_retry_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fmt                      (fmt),
      .fec                      (fec),
      .link_active              (link_active),
      .link_reset               (link_reset),
      .local_stack_id           (local_stack_id),
      .rx_flit_valid            (rx_flit_valid),
      .rx_flit                  (rx_flit),
      .rx_flit_err              (rx_flit_err),
      .rx_flit_crc_bad          (rx_flit_crc_bad),
      .pl_valid                 (fdi.pl_valid),
      .pl_data                  (fdi.pl_data),
      .pl_proto_id              (fdi.pl_proto_id),
      .pl_stack_id              (fdi.pl_stack_id),
      .ack_valid                (ack_valid),
      .ack_nak                  (ack_nak),
      .ack_seq                  (ack_seq),
      .rx_last_good             (rx_last_good),
      .nak_pending              (nak_pending),
      .ack_resend               (ack_resend),
      .nak_sent                 (nak_sent),
      .rx_normal                (rx_normal),
      .nak_timeout              (nak_timeout),
      .nak_expired              (nak_expired),
      .rx_progress              (rx_progress),
      .evt_flit_rx              (evt_flit_rx),
      .evt_crc_error            (evt_crc_error),
      .evt_frame_error          (evt_frame_error),
      .evt_unsupported_flit_type(evt_unsupported_flit_type),
      .evt_seq_error            (evt_seq_error),
      .err_report               (rx_err)
  );

  // -------------------------------------------------------------------------------------------
  // Escalation, status and error report
  // -------------------------------------------------------------------------------------------

  dnb_retry_escalation u_escalation (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_reset        (link_reset),
      .link_active       (link_active),
      .replay_limit      (replay_limit),
      .hold_timeout      (escalation_hold),
      .tx_replay         (replay_counted),
      .tx_progress       (tx_progress),
      .rx_nak_expired    (nak_expired),
      .rx_progress       (rx_progress),
      .rx_good           (evt_flit_rx),
      .escalate_retrain  (escalate_retrain),
      .escalate_linkerror(escalate_linkerror),
      .evt_escalation    (evt_escalation),
      .err_report        (esc_err)
  );

  // Every received flit acknowledged toward the partner and every nak of the partner answered
  // (TR13).
  assign rx_all_acked = rx_normal && !nak_pending && !ack_pending && !answer_pending;

  // The lowest code of the cycle; the other reports count in its further errors.
  always_comb begin
    err_report = dnb_reg_pkg::err_merge_low(dnb_reg_pkg::err_merge_low(rx_err, tx_err), esc_err);
  end

endmodule
