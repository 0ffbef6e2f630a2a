// dnb_adapter: die-to-die adapter (chapter "Die-to-die adapter"): retry engine with flit framing
//   and CRC (dnb_retry_engine), the F256 FEC encoder after it and decoder before it (dnb_fec_enc,
//   dnb_fec_dec; configurations with F256 only, used while fec is set), transmit and receive
//   gearboxes between whole flits and RDI words (dnb_gearbox_tx, dnb_gearbox_rx), and the link
//   state manager with the LINKMGMT sideband client and the link status bundle (dnb_adapter_lsm).
// Latency: F256 at Baseband-DFE (one flit per RDI word): FDI transmit accept to RDI lp_valid 2
//   cycles, RDI pl_valid to FDI pl_valid 2 cycles (the gearboxes add none). F68: transmit 3
//   cycles (granule store), receive 6 (ring, cut register, the gearbox's CRC check, whose result
//   the retry engine takes, and the retry engine's check stages).
//   Raw on a narrower RDI: the words of one beat follow each other, no added register. F256 with
//   FEC adds 2 cycles on transmit (encoder) and 5 on receive (decoder).
// Handshakes: FDI lp_valid/pl_trdy (pl_trdy from the retry engine) and pl_valid without
//   backpressure; RDI lp_valid/pl_trdy, pl_valid without backpressure, the state request held
//   until answered and the stall handshake; sideband valid/ready both ways.
// Events: adapter_events fields are one-cycle counts for the register block's counters.
module dnb_adapter #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    // FDI toward the protocol layer
           dnb_fdi_if.adapter                                                fdi,
    // RDI toward the logical PHY (data, state handshake); rate, width and modules not used
           dnb_rdi_if.adapter                                                rdi,
    // LINKMGMT sideband class
           dnb_sb_msg_if.client                                              sb_linkmgmt,
    // Link status bundle toward the protocol layer
           dnb_link_if.lsm                                                   link,
    // Control (register block): ctrl_t.link, ctrl_t.adapter, and the LTSM's resend timer and limit
    input  dnb_reg_pkg::ctrl_link_t                                          link_ctrl,
    input  dnb_reg_pkg::ctrl_adapter_t                                       adapter_ctrl,
    input  logic                          [        dnb_reg_pkg::TIMER_W-1:0] resend_timeout,
    input  logic                          [        dnb_reg_pkg::LIMIT_W-1:0] resend_limit,
    // PHY status (status_t.phy): the partner's capabilities and the training attempt
    input  dnb_reg_pkg::partner_phy_cap_t                                    phy_partner,
    input  logic                          [dnb_reg_pkg::ATTEMPT_FIELD_W-1:0] phy_attempt,
    // Status, events and error report (register block)
    output dnb_reg_pkg::status_adapter_t                                     adapter_status,
    output dnb_reg_pkg::ev_adapter_t                                         adapter_events,
    output dnb_reg_pkg::err_report_t                                         err_report
);

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_lsm_pkg::*;

  // The FEC exists only where F256 does (Baseband-DFE); elsewhere it is not built, and this
  // module names no part of dnb_fec_pkg (rtl/fec is not in the RF-control file list): the widths
  // of the decoder's flags are those of the chapter "FEC unit" (four codewords, a 0..4 count).
  localparam bit HAS_FEC = (CFG.formats & FMT_MASK_F256) != 0;
  localparam int FEC_NUM_CW = 4;
  localparam int FEC_COUNT_W = 3;

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_adapter: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end

  // LSM to retry engine and gearboxes
  flit_fmt_e                    flit_fmt;
  logic                         fec;
  logic                         link_active;
  logic                         tx_hold;
  logic                         link_reset;
  logic                         tx_open;
  logic                         tx_idle;
  logic                         rx_run;
  logic        [RDI_CODE_W-1:0] gran_code;

  // Retry engine status
  logic                         retry_empty;
  logic                         rx_all_acked;
  logic                         escalate_retrain;
  logic                         escalate_linkerror;

  // Flit streams between the retry engine and the FEC (frm_*) and between the FEC and the
  // gearboxes (tx_*, rx_*)
  logic                         frm_tx_valid;
  logic                         frm_tx_ready;
  logic        [    FLIT_W-1:0] frm_tx_flit;
  logic                         frm_tx_replay_start;
  logic                         frm_rx_valid;
  logic        [    FLIT_W-1:0] frm_rx_flit;
  logic                         frm_rx_err;
  logic                         frm_rx_crc_bad;
  logic                         tx_flit_valid;
  logic                         tx_flit_ready;
  logic        [    FLIT_W-1:0] tx_flit;
  logic                         tx_flit_replay_start;
  logic                         rx_flit_valid;
  logic        [    FLIT_W-1:0] rx_flit;
  logic                         rx_flit_err;
  logic                         rx_flit_crc_bad;

  // Events and error reports
  logic                         evt_flit_tx;
  logic                         evt_flit_rx;
  logic                         evt_crc_error;
  logic                         evt_nak_tx;
  logic                         evt_nak_rx;
  logic                         evt_replay;
  logic                         evt_escalation;
  logic                         evt_pds;
  logic                         evt_pm_entry;
  logic                         evt_pm_exit;
  logic                         evt_stale_msg;
  logic                         evt_pm_abort;
  logic                         evt_pm_resend;
  logic        [           2:0] evt_fec_corr_sym;
  logic                         evt_fec_corr_flit;
  logic                         evt_fec_uncorr;
  err_report_t                  retry_err;
  err_report_t                  lsm_err;
  // Counted elsewhere (framing errors by the logical PHY) or reported through the error
  // capture (sequence gaps, reserved types): no ev_adapter_t field of their own.
  (* maybe_unused *)logic                         unused_evt_seq_error;
  (* maybe_unused *)logic                         unused_evt_frame_error;
  (* maybe_unused *)logic                         unused_evt_unsupported;
  // Receive gearbox status: RESYNC and a word that found the F68 ring full (never: the ring holds
  // its backlog bound; the bound checker dnb_adapter_sva_ring asserts it).
  (* maybe_unused *)logic                         unused_rx_resync;
  (* maybe_unused *)logic                         unused_rx_overflow;

  // The RDI's rate, width and module mask concern the logical PHY only.
  (* maybe_unused *)logic                         unused_rdi_status;
  assign unused_rdi_status = ^{rdi.pl_rate, rdi.pl_width, rdi.pl_modules};

  // -------------------------------------------------------------------------------------------
  // Retry engine: framing, CRC, retry buffer, acks and replay
  // -------------------------------------------------------------------------------------------

  dnb_retry_engine #(
      .CFG(CFG)
  ) u_retry (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fdi                      (fdi),
      .tx_flit_valid            (frm_tx_valid),
      .tx_flit_ready            (frm_tx_ready),
      .tx_flit                  (frm_tx_flit),
      .tx_flit_replay_start     (frm_tx_replay_start),
      .rx_flit_valid            (frm_rx_valid),
      .rx_flit                  (frm_rx_flit),
      .rx_flit_err              (frm_rx_err),
      .rx_flit_crc_bad          (frm_rx_crc_bad),
      .flit_fmt                 (flit_fmt),
      .fec                      (fec),
      .link_active              (link_active),
      .tx_hold                  (tx_hold),
      .link_reset               (link_reset),
      .local_stack_id           (link_ctrl.local_stack_id),
      .retry_empty              (retry_empty),
      .rx_all_acked             (rx_all_acked),
      .escalate_retrain         (escalate_retrain),
      .escalate_linkerror       (escalate_linkerror),
      .ack_interval             (adapter_ctrl.ack_interval),
      .nak_timeout              (adapter_ctrl.nak_timer),
      .replay_timeout           (adapter_ctrl.replay_timer),
      .replay_limit             (adapter_ctrl.escalation_limit),
      .escalation_hold          (adapter_ctrl.lsm_timeout),
      .evt_flit_tx              (evt_flit_tx),
      .evt_flit_rx              (evt_flit_rx),
      .evt_crc_error            (evt_crc_error),
      .evt_nak_tx               (evt_nak_tx),
      .evt_nak_rx               (evt_nak_rx),
      .evt_replay               (evt_replay),
      .evt_escalation           (evt_escalation),
      .evt_seq_error            (unused_evt_seq_error),
      .evt_frame_error          (unused_evt_frame_error),
      .evt_unsupported_flit_type(unused_evt_unsupported),
      .err_report               (retry_err)
  );

  // -------------------------------------------------------------------------------------------
  // FEC of the F256 flit (chapter "Die-to-die adapter", section "FEC"): the encoder follows the
  // CRC generator and adds the parity to the framed flit; the decoder corrects the received flit
  // before the CRC check, and an uncorrectable flit reaches the retry engine as a CRC error.
  // Both are bypassed while fec is low (no added cycle).
  // -------------------------------------------------------------------------------------------

  if (HAS_FEC) begin : g_fec
    localparam int DEC_LAT = 5;
    logic                   fec_tx;
    logic                   enc_advance;
    logic                   enc_valid;
    logic [     FLIT_W-1:0] enc_flit;
    logic                   fec_rx;
    logic                   dec_valid;
    logic [     FLIT_W-1:0] dec_flit;
    logic                   dec_uncorrectable;
    logic [ FEC_NUM_CW-1:0] dec_corrected;
    logic [ FEC_NUM_CW-1:0] dec_uncorr_cw;
    logic [FEC_COUNT_W-1:0] dec_corr_count;
    logic [    DEC_LAT-1:0] flag_err_q;
    logic [    DEC_LAT-1:0] flag_crc_q;
    logic [    DEC_LAT-1:0] flag_vld_q;
    logic [            2:0] corr_sym_q;
    logic                   corr_flit_q;
    logic                   uncorr_q;

    assign fec_tx = fec && (flit_fmt == FMT_F256);
    assign fec_rx = fec_tx;

    // Transmit: the encoder stalls with the gearbox and drops its flits when the link stops,
    // like the CRC pipeline in front of it (the retry engine replays them).
    assign enc_advance = !enc_valid || tx_flit_ready;

    dnb_fec_enc u_enc (
        .clk      (clk),
        .rst_n    (rst_n),
        .advance  (enc_advance),
        .flush    (!link_active || link_reset || !fec_tx),
        .in_valid (frm_tx_valid && fec_tx),
        .in_flit  (frm_tx_flit),
        .out_valid(enc_valid),
        .out_flit (enc_flit)
    );

    assign tx_flit_valid        = fec_tx ? enc_valid : frm_tx_valid;
    assign tx_flit              = fec_tx ? enc_flit : frm_tx_flit;
    // The replay flag concerns the F68 gearbox only.
    assign tx_flit_replay_start = fec_tx ? 1'b0 : frm_tx_replay_start;
    assign frm_tx_ready         = fec_tx ? enc_advance : tx_flit_ready;

    // Receive: the decoder and the gearbox flags delayed beside it.
    dnb_fec_dec u_dec (
        .clk              (clk),
        .rst_n            (rst_n),
        .in_valid         (rx_flit_valid && fec_rx),
        .in_flit          (rx_flit),
        .out_valid        (dec_valid),
        .out_flit         (dec_flit),
        .out_corrected    (dec_corrected),
        .out_uncorr_cw    (dec_uncorr_cw),
        .out_uncorrectable(dec_uncorrectable),
        .out_corr_count   (dec_corr_count)
    );

    // The gearbox flags travel with the flit (control: reset, qualified by their valid bits).
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flag_vld_q <= '0;
        flag_err_q <= '0;
        flag_crc_q <= '0;
      end else begin
        flag_vld_q <= {flag_vld_q[DEC_LAT-2:0], rx_flit_valid && fec_rx};
        flag_err_q <= {flag_err_q[DEC_LAT-2:0], rx_flit_err && rx_flit_valid};
        flag_crc_q <= {flag_crc_q[DEC_LAT-2:0], rx_flit_crc_bad && rx_flit_valid};
      end
    end

    assign frm_rx_valid = fec_rx ? dec_valid : rx_flit_valid;
    assign frm_rx_flit = fec_rx ? dec_flit : rx_flit;
    assign frm_rx_err = fec_rx ? (flag_vld_q[DEC_LAT-1] && flag_err_q[DEC_LAT-1]) : rx_flit_err;
    assign frm_rx_crc_bad = fec_rx ?
        ((flag_vld_q[DEC_LAT-1] && flag_crc_q[DEC_LAT-1]) || dec_uncorrectable) : rx_flit_crc_bad;

    // Counter events of the decoded flits (registered, one cycle).
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        corr_sym_q  <= '0;
        corr_flit_q <= 1'b0;
        uncorr_q    <= 1'b0;
      end else begin
        corr_sym_q  <= (dec_valid && fec_rx && link_active) ? dec_corr_count : '0;
        corr_flit_q <= dec_valid && fec_rx && link_active && (dec_corrected != '0);
        uncorr_q    <= dec_valid && fec_rx && link_active && dec_uncorrectable;
      end
    end

    assign evt_fec_corr_sym  = corr_sym_q;
    assign evt_fec_corr_flit = corr_flit_q;
    assign evt_fec_uncorr    = uncorr_q;

    // Per-codeword flags are for the checkers and a future per-codeword counter.
    (* maybe_unused *) logic unused_uncorr_cw;
    assign unused_uncorr_cw = ^dec_uncorr_cw;
  end else begin : g_no_fec
    assign tx_flit_valid        = frm_tx_valid;
    assign tx_flit              = frm_tx_flit;
    assign tx_flit_replay_start = frm_tx_replay_start;
    assign frm_tx_ready         = tx_flit_ready;
    assign frm_rx_valid         = rx_flit_valid;
    assign frm_rx_flit          = rx_flit;
    assign frm_rx_err           = rx_flit_err;
    assign frm_rx_crc_bad       = rx_flit_crc_bad;
    assign evt_fec_corr_sym     = '0;
    assign evt_fec_corr_flit    = 1'b0;
    assign evt_fec_uncorr       = 1'b0;
  end

  // -------------------------------------------------------------------------------------------
  // Gearboxes
  // -------------------------------------------------------------------------------------------

  dnb_gearbox_tx #(
      .CFG(CFG)
  ) u_gearbox_tx (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fmt                 (flit_fmt),
      .restart             (!link_active),
      .open                (tx_open),
      .gran_code           (gran_code),
      .idle                (tx_idle),
      .tx_flit_valid       (tx_flit_valid),
      .tx_flit_ready       (tx_flit_ready),
      .tx_flit             (tx_flit),
      .tx_flit_replay_start(tx_flit_replay_start),
      .lp_valid            (rdi.lp_valid),
      .lp_data             (rdi.lp_data),
      .pl_trdy             (rdi.pl_trdy),
      .evt_pds             (evt_pds)
  );

  dnb_gearbox_rx #(
      .CFG(CFG)
  ) u_gearbox_rx (
      .clk            (clk),
      .rst_n          (rst_n),
      .fmt            (flit_fmt),
      .run            (rx_run),
      .gran_code      (gran_code),
      .pl_valid       (rdi.pl_valid),
      .pl_data        (rdi.pl_data),
      .pl_frame_err   (rdi.pl_frame_err),
      .rx_flit_valid  (rx_flit_valid),
      .rx_flit        (rx_flit),
      .rx_flit_err    (rx_flit_err),
      .rx_flit_crc_bad(rx_flit_crc_bad),
      .resync         (unused_rx_resync),
      .evt_overflow   (unused_rx_overflow)
  );

  // -------------------------------------------------------------------------------------------
  // Link state manager
  // -------------------------------------------------------------------------------------------

  dnb_adapter_lsm #(
      .CFG(CFG)
  ) u_lsm (
      .clk               (clk),
      .rst_n             (rst_n),
      .lp_state_req      (rdi.lp_state_req),
      .pl_state_sts      (rdi.pl_state_sts),
      .pl_stall_req      (rdi.pl_stall_req),
      .lp_stall_ack      (rdi.lp_stall_ack),
      .mb_rx_valid       (rdi.pl_valid),
      .mb_rx_frame_err   (rdi.pl_frame_err),
      .sb                (sb_linkmgmt),
      .link              (link),
      .flit_fmt          (flit_fmt),
      .fec               (fec),
      .link_active       (link_active),
      .tx_hold           (tx_hold),
      .link_reset        (link_reset),
      .retry_empty       (retry_empty),
      .rx_all_acked      (rx_all_acked),
      .escalate_retrain  (escalate_retrain),
      .escalate_linkerror(escalate_linkerror),
      .tx_open           (tx_open),
      .tx_idle           (tx_idle),
      .rx_run            (rx_run),
      .gran_code         (gran_code),
      .fdi_lp_valid      (fdi.lp_valid),
      .link_ctrl         (link_ctrl),
      .lsm_timeout       (adapter_ctrl.lsm_timeout),
      .fec_req           (adapter_ctrl.fec_req),
      .resend_timeout    (resend_timeout),
      .resend_limit      (resend_limit),
      .phy_partner       (phy_partner),
      .phy_attempt       (phy_attempt),
      .status            (adapter_status),
      .evt_pm_entry      (evt_pm_entry),
      .evt_pm_exit       (evt_pm_exit),
      .evt_stale_msg     (evt_stale_msg),
      .evt_pm_abort      (evt_pm_abort),
      .evt_pm_resend     (evt_pm_resend),
      .err_report        (lsm_err)
  );

  // -------------------------------------------------------------------------------------------
  // Events and error report (the lower code wins, as inside the retry engine)
  // -------------------------------------------------------------------------------------------

  always_comb begin
    adapter_events               = '0;
    adapter_events.flit_tx       = EV_MULTI_W'(evt_flit_tx) + EV_MULTI_W'(evt_pds);
    adapter_events.flit_rx       = EV_MULTI_W'(evt_flit_rx);
    adapter_events.crc_error     = EV_MULTI_W'(evt_crc_error);
    adapter_events.nak_tx        = evt_nak_tx;
    adapter_events.nak_rx        = evt_nak_rx;
    adapter_events.replay        = evt_replay;
    adapter_events.escalation    = evt_escalation;
    adapter_events.pm_entry      = evt_pm_entry;
    adapter_events.pm_exit       = evt_pm_exit;
    adapter_events.stale_msg     = evt_stale_msg;
    adapter_events.pm_abort      = evt_pm_abort;
    adapter_events.pm_resend     = evt_pm_resend;
    adapter_events.fec_corr_sym  = evt_fec_corr_sym;
    adapter_events.fec_corr_flit = evt_fec_corr_flit;
    adapter_events.fec_uncorr    = evt_fec_uncorr;
  end

  // The other report of the cycle counts in the further errors of the one reported.
  always_comb begin
    err_report = dnb_reg_pkg::err_merge_low(retry_err, lsm_err);
  end

endmodule
