// dnb_sideband: sideband controller (top of rtl/sideband).
//
// Function: sbclk: the packet engine of every module (dnb_sb_engine: alignment, framing, CRC,
//   receive checks, SBINIT alignment and tail). Crossings: per class a transmit queue (lclk to
//   sbclk, X13, depth SB_TXQ_DEPTH) and a receive queue (sbclk to lclk, X14, depth SB_RXQ_DEPTH),
//   one receive event queue (X14: drops with their report context), dnb_cdc_sync per status and
//   control bit (X15, among them the reset notice request, from the lclk reset until the first
//   SBINIT) and dnb_cdc_pulse for the partner restart. lclk: the TRAIN and LINKMGMT clients on
//   dnb_sb_msg_if (a received message passes a register slice after its queue and waits there
//   until the client pops it), the remote register access (dnb_sb_requester for the mailbox,
//   dnb_sb_responder for the partner's requests on reg_host), the choice of the transmit module
//   (SBINIT_DONE_* on the module named in sb_module, everything else on the message module: the
//   lowest up module), and the events and error report (dnb_sb_err_merge).
// Latency (lclk cycles at 500 MHz lclk, 100 MHz sbclk, near-end loopback): header-only message
//   89 to 94 from tx_valid to rx_valid (12 bytes on the wire), with data 129 to 134 (20 bytes).
// Handshakes: dnb_sb_msg_if valid/ready both ways; dnb_reg_if host; mbox_go / mbox_done pulses.
// Resets: sb_rst_n for the engine, rst_n for lclk logic, sbx_rst_n / lx_rst_n (both domains'
//   reset inputs ANDed and synchronized into sbclk / lclk) for every crossing cell.
module dnb_sideband #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // sbclk domain: clock, domain reset, crossing reset
    input  logic                                                         sbclk,
    input  logic                                                         sb_rst_n,
    input  logic                                                         sbx_rst_n,
    // Front end: sideband serializer and deserializer words, module m in [8m+7:8m] (sbclk)
    output logic                     [CFG.num_modules*CFG.sb_word_w-1:0] afe_sb_tx_data,
    input  logic                     [CFG.num_modules*CFG.sb_word_w-1:0] afe_sb_rx_data,
    // lclk domain: clock, domain reset, crossing reset
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         lx_rst_n,
    // Message clients: LTSM (TRAIN) and adapter LSM (LINKMGMT)
           dnb_sb_msg_if.ctrl                                            sb_train,
           dnb_sb_msg_if.ctrl                                            sb_linkmgmt,
    // LTSM: sideband initialization control (levels)
    input  logic                                                         sbinit_active,
    input  logic                     [              CFG.num_modules-1:0] sb_module_up,
    input  logic                                                         sb_up,
    // LTSM: sideband status
    output logic                     [              CFG.num_modules-1:0] sb_rx_locked,
    output logic                     [              CFG.num_modules-1:0] sb_tx_align_done,
    output logic                     [              CFG.num_modules-1:0] sb_rx_pkt_seen,
    output logic                     [        dnb_sb_pkg::MOD_IDX_W-1:0] sb_msg_module,
    output logic                                                         sb_partner_restart,
    // Register block: control
    input  logic                                                         loopback,
    input  dnb_reg_pkg::ctrl_sb_t                                        sb_ctrl,
    // Register access bus: the partner's accesses into the local register file
           dnb_reg_if.host                                               reg_host,
    // Local mailbox
    input  logic                                                         mbox_go,
    input  dnb_reg_pkg::mbox_req_t                                       mbox_req,
    output logic                                                         mbox_done,
    output dnb_reg_pkg::mbox_rsp_t                                       mbox_rsp,
    // Events (one-cycle pulses) and error report (lclk)
    output dnb_reg_pkg::ev_sb_t                                          sb_events,
    output dnb_reg_pkg::err_report_t                                     err_report
);

  import dnb_sb_pkg::*;

  localparam int NM = CFG.num_modules;
  localparam int MAXM = dnb_phy_pkg::PHY_MAX_MODULES;
  localparam int CLS_TRAIN = int'(dnb_pkg::SB_CLS_TRAIN);
  localparam int CLS_LINKMGMT = int'(dnb_pkg::SB_CLS_LINKMGMT);
  localparam int CLS_REGREQ = int'(dnb_pkg::SB_CLS_REGREQ);
  localparam int CLS_REGCPL = int'(dnb_pkg::SB_CLS_REGCPL);

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks of the fields this unit relies on
  // ---------------------------------------------------------------------------------------------
  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_sideband: illegal configuration record (dnb_pkg::cfg_error)");
  end
  if (dnb_phy_pkg::phy_cfg_error(CFG) != 0) begin : g_bad_phy_cfg
    $error("dnb_sideband: configuration not supported by the PHY (dnb_phy_pkg::phy_cfg_error)");
  end
  if (CFG.sb_word_w != 8) begin : g_bad_sb_word
    $error("dnb_sideband: sb_word_w must be 8 (one byte per sbclk per module)");
  end
  if ((NM < 1) || (NM > MAXM)) begin : g_bad_modules
    $error("dnb_sideband: num_modules must be 1 to PHY_MAX_MODULES");
  end

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // lclk control registers (sources of the lclk-to-sbclk synchronizers)
  logic                                                    sbinit_q;
  logic                   [                        NM-1:0] module_up_q;
  logic                                                    loopback_q;
  // sbclk copies
  logic                                                    sbinit_sb;
  logic                   [                        NM-1:0] module_up_sb;
  logic                                                    loopback_sb;
  // Reset notice request: from the lclk reset until the first SBINIT, so that a reset of the
  // lclk logic (alone or with sb_rst_n) is announced to the partner and sb_rst_n alone is not.
  logic                                                    notice_q;
  logic                                                    notice_sb;
  // sbclk status and its lclk copies
  logic                   [                        NM-1:0] rx_locked_sb;
  logic                   [                        NM-1:0] tx_align_done_sb;
  logic                   [                        NM-1:0] rx_pkt_seen_sb;
  logic                                                    sbinit_seen_sb;
  logic                                                    restart_sb;
  logic                   [                        NM-1:0] rx_overrun_sb;
  logic                   [                        NM-1:0] rx_locked_l;
  logic                   [                        NM-1:0] tx_align_done_l;
  logic                   [                        NM-1:0] rx_pkt_seen_l;
  logic                                                    sbinit_ack_l;
  logic                                                    sbinit_ack_q;
  logic                                                    restart_l;
  logic                                                    restart_q;
  logic                                                    sbinit_rise_l;
  logic                                                    status_hold_q;
  logic                                                    status_wait_low_q;
  logic                                                    status_ok;
  logic                   [                      MAXM-1:0] up_all;
  logic                   [                 MOD_IDX_W-1:0] msg_module;
  // Transmit queues
  logic                   [               NUM_CLASSES-1:0] txq_wr_valid;
  logic                   [               NUM_CLASSES-1:0] txq_wr_ready;
  tx_entry_t              [               NUM_CLASSES-1:0] txq_wr_data;
  logic                   [               NUM_CLASSES-1:0] txq_rd_valid;
  logic                   [               NUM_CLASSES-1:0] txq_rd_ready;
  tx_entry_t              [               NUM_CLASSES-1:0] txq_rd_data;
  logic                   [                HDR_CODE_W-1:0] train_tx_code;
  logic                   [                 MOD_IDX_W-1:0] train_tx_module;
  (* maybe_unused *)logic                                                    unused_rx_overrun;
  // Receive queues
  logic                   [               NUM_CLASSES-1:0] rxq_wr_valid;
  logic                   [               NUM_CLASSES-1:0] rxq_wr_ready;
  dnb_pkg::sb_msg_t                                        rxq_wr_data;
  logic                   [               NUM_CLASSES-1:0] rxq_rd_valid;
  logic                   [               NUM_CLASSES-1:0] rxq_rd_ready;
  dnb_pkg::sb_msg_t       [               NUM_CLASSES-1:0] rxq_rd_data;
  // Receive events
  logic                                                    ev_wr_valid;
  logic                                                    ev_wr_ready;
  ev_t                                                     ev_wr_data;
  logic                                                    ev_rd_valid;
  logic                                                    ev_rd_ready;
  ev_t                                                     ev_rd_data;
  // Remote register access
  logic                                                    regreq_tx_valid;
  logic                                                    regreq_tx_ready;
  dnb_pkg::sb_msg_t                                        regreq_tx_msg;
  logic                                                    regcpl_tx_valid;
  logic                                                    regcpl_tx_ready;
  dnb_pkg::sb_msg_t                                        regcpl_tx_msg;
  logic                                                    req_err_valid;
  dnb_reg_pkg::err_code_e                                  req_err_code;
  logic                   [dnb_reg_pkg::ERR_CONTEXT_W-1:0] req_err_context;
  logic                                                    rsp_err_valid;
  dnb_reg_pkg::err_code_e                                  rsp_err_code;
  logic                   [dnb_reg_pkg::ERR_CONTEXT_W-1:0] rsp_err_context;

  // ---------------------------------------------------------------------------------------------
  // lclk control registers and their crossing into sbclk (X15)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbinit_q    <= 1'b0;
      module_up_q <= '0;
      loopback_q  <= 1'b0;
      notice_q    <= 1'b1;
    end else begin
      sbinit_q    <= sbinit_active;
      module_up_q <= sb_module_up;
      loopback_q  <= loopback;
      if (sbinit_active) notice_q <= 1'b0;
    end
  end

  dnb_cdc_sync #(
      .WIDTH(NM + 3)
  ) u_ctrl_sync (
      .clk  (sbclk),
      .rst_n(sbx_rst_n),
      .d    ({notice_q, loopback_q, sbinit_q, module_up_q}),
      .q    ({notice_sb, loopback_sb, sbinit_sb, module_up_sb})
  );

  // ---------------------------------------------------------------------------------------------
  // Packet engine (sbclk)
  // ---------------------------------------------------------------------------------------------
  dnb_sb_engine #(
      .NM(NM)
  ) u_engine (
      .clk            (sbclk),
      .rst_n          (sb_rst_n),
      .afe_sb_tx_data (afe_sb_tx_data),
      .afe_sb_rx_data (afe_sb_rx_data),
      .sbinit         (sbinit_sb),
      .module_up      (module_up_sb),
      .loopback       (loopback_sb),
      .reset_notice   (notice_sb),
      .txq_valid      (txq_rd_valid),
      .txq_head       (txq_rd_data),
      .txq_pop        (txq_rd_ready),
      .rxq_valid      (rxq_wr_valid),
      .rxq_ready      (rxq_wr_ready),
      .rxq_msg        (rxq_wr_data),
      .ev_valid       (ev_wr_valid),
      .ev_ready       (ev_wr_ready),
      .ev_data        (ev_wr_data),
      .rx_locked      (rx_locked_sb),
      .tx_align_done  (tx_align_done_sb),
      .rx_pkt_seen    (rx_pkt_seen_sb),
      .sbinit_seen    (sbinit_seen_sb),
      .partner_restart(restart_sb),
      .rx_overrun     (rx_overrun_sb)
  );

  // ---------------------------------------------------------------------------------------------
  // Status crossing into lclk (X15) and the partner restart pulse
  // ---------------------------------------------------------------------------------------------
  dnb_cdc_sync #(
      .WIDTH(3 * NM + 1)
  ) u_status_sync (
      .clk  (clk),
      .rst_n(lx_rst_n),
      .d    ({sbinit_seen_sb, rx_pkt_seen_sb, tx_align_done_sb, rx_locked_sb}),
      .q    ({sbinit_ack_l, rx_pkt_seen_l, tx_align_done_l, rx_locked_l})
  );

  dnb_cdc_pulse u_restart_pulse (
      .src_clk  (sbclk),
      .src_rst_n(sbx_rst_n),
      .src_pulse(restart_sb),
      .dst_clk  (clk),
      .dst_rst_n(lx_rst_n),
      .dst_pulse(restart_l)
  );

  // After an SBINIT entry the status bits still show the previous SBINIT until the engine has
  // seen the entry. The engine clears them in the same sbclk cycle as it raises sbinit_seen; the
  // separately synchronized bits can arrive one lclk cycle apart, so the status is released one
  // cycle after the acknowledgement (sbinit_ack_q). If the acknowledgement of the previous SBINIT
  // is still high at the entry, its fall is awaited first.
  assign sbinit_rise_l = sbinit_active && !sbinit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbinit_ack_q      <= 1'b0;
      status_hold_q     <= 1'b0;
      status_wait_low_q <= 1'b0;
      restart_q         <= 1'b0;
    end else begin
      sbinit_ack_q <= sbinit_ack_l;
      if (sbinit_rise_l) begin
        status_hold_q     <= 1'b1;
        status_wait_low_q <= sbinit_ack_q;
      end else if (status_hold_q) begin
        if (status_wait_low_q) begin
          status_wait_low_q <= sbinit_ack_q;
        end else if (sbinit_ack_q) begin
          status_hold_q <= 1'b0;
        end
      end
      restart_q <= restart_l && !sbinit_active && (module_up_q != '0);
    end
  end

  assign status_ok          = !status_hold_q && !sbinit_rise_l;
  assign sb_rx_locked       = rx_locked_l & {NM{status_ok}};
  assign sb_tx_align_done   = tx_align_done_l & {NM{status_ok}};
  assign sb_rx_pkt_seen     = rx_pkt_seen_l & {NM{status_ok}};
  assign sb_partner_restart = restart_q;

  // The receivers' holding-register overrun is observed by the bound checker only.
  assign unused_rx_overrun  = ^rx_overrun_sb;

  // Message module: the lowest module that is up
  always_comb begin
    up_all         = '0;
    up_all[NM-1:0] = module_up_q;
    msg_module     = lowest_module(up_all);
  end

  assign sb_msg_module   = msg_module;

  // ---------------------------------------------------------------------------------------------
  // Transmit queues (X13): entry {module, has_data, hdr, data}
  // ---------------------------------------------------------------------------------------------
  assign train_tx_code   = sb_train.tx_msg.hdr[HDR_CODE_LSB+:HDR_CODE_W];
  assign train_tx_module = sb_train.tx_msg.hdr[HDR_MODULE_LSB+:MOD_IDX_W];

  always_comb begin
    txq_wr_valid[CLS_TRAIN] = sb_train.tx_valid;
    txq_wr_data[CLS_TRAIN].tx_module = is_sbinit_done(dnb_pkg::SB_CLS_TRAIN, train_tx_code) ?
        train_tx_module : msg_module;
    txq_wr_data[CLS_TRAIN].has_data = sb_train.tx_msg.has_data;
    txq_wr_data[CLS_TRAIN].hdr = sb_train.tx_msg.hdr;
    txq_wr_data[CLS_TRAIN].data = sb_train.tx_msg.data;

    txq_wr_valid[CLS_LINKMGMT] = sb_linkmgmt.tx_valid;
    txq_wr_data[CLS_LINKMGMT].tx_module = msg_module;
    txq_wr_data[CLS_LINKMGMT].has_data = sb_linkmgmt.tx_msg.has_data;
    txq_wr_data[CLS_LINKMGMT].hdr = sb_linkmgmt.tx_msg.hdr;
    txq_wr_data[CLS_LINKMGMT].data = sb_linkmgmt.tx_msg.data;

    txq_wr_valid[CLS_REGREQ] = regreq_tx_valid;
    txq_wr_data[CLS_REGREQ].tx_module = msg_module;
    txq_wr_data[CLS_REGREQ].has_data = regreq_tx_msg.has_data;
    txq_wr_data[CLS_REGREQ].hdr = regreq_tx_msg.hdr;
    txq_wr_data[CLS_REGREQ].data = regreq_tx_msg.data;

    txq_wr_valid[CLS_REGCPL] = regcpl_tx_valid;
    txq_wr_data[CLS_REGCPL].tx_module = msg_module;
    txq_wr_data[CLS_REGCPL].has_data = regcpl_tx_msg.has_data;
    txq_wr_data[CLS_REGCPL].hdr = regcpl_tx_msg.hdr;
    txq_wr_data[CLS_REGCPL].data = regcpl_tx_msg.data;
  end

  assign sb_train.tx_ready    = txq_wr_ready[CLS_TRAIN];
  assign sb_linkmgmt.tx_ready = txq_wr_ready[CLS_LINKMGMT];
  assign regreq_tx_ready      = txq_wr_ready[CLS_REGREQ];
  assign regcpl_tx_ready      = txq_wr_ready[CLS_REGCPL];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_txq
    dnb_fifo_async #(
        .WIDTH(TX_ENTRY_W),
        .DEPTH(dnb_phy_pkg::SB_TXQ_DEPTH)
    ) u_txq (
        .wr_clk  (clk),
        .wr_rst_n(lx_rst_n),
        .wr_valid(txq_wr_valid[c]),
        .wr_ready(txq_wr_ready[c]),
        .wr_data (txq_wr_data[c]),
        .rd_clk  (sbclk),
        .rd_rst_n(sbx_rst_n),
        .rd_valid(txq_rd_valid[c]),
        .rd_ready(txq_rd_ready[c]),
        .rd_data (txq_rd_data[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Receive queues (X14): entry sb_msg_t; the queue head is what the client sees
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_rxq
    dnb_fifo_async #(
        .WIDTH(MSG_W),
        .DEPTH(dnb_phy_pkg::SB_RXQ_DEPTH)
    ) u_rxq (
        .wr_clk  (sbclk),
        .wr_rst_n(sbx_rst_n),
        .wr_valid(rxq_wr_valid[c]),
        .wr_ready(rxq_wr_ready[c]),
        .wr_data (rxq_wr_data),
        .rd_clk  (clk),
        .rd_rst_n(lx_rst_n),
        .rd_valid(rxq_rd_valid[c]),
        .rd_ready(rxq_rd_ready[c]),
        .rd_data (rxq_rd_data[c])
    );
  end

  // TRAIN and LINKMGMT heads reach their clients through a register slice: the queue's read
  // select after its read pointer, and the clients' combinational ready (the LTSM's and the
  // LSM's message match) back into the read pointer, would otherwise make one path across the
  // units in each direction. The slice adds one lclk cycle to the received message; it is reset
  // with the queue's read side, so a crossing reset empties both.
  dnb_skid_buffer #(
      .WIDTH(MSG_W)
  ) u_train_rx_slice (
      .clk      (clk),
      .rst_n    (lx_rst_n),
      .in_valid (rxq_rd_valid[CLS_TRAIN]),
      .in_ready (rxq_rd_ready[CLS_TRAIN]),
      .in_data  (rxq_rd_data[CLS_TRAIN]),
      .out_valid(sb_train.rx_valid),
      .out_ready(sb_train.rx_ready),
      .out_data (sb_train.rx_msg)
  );

  dnb_skid_buffer #(
      .WIDTH(MSG_W)
  ) u_linkmgmt_rx_slice (
      .clk      (clk),
      .rst_n    (lx_rst_n),
      .in_valid (rxq_rd_valid[CLS_LINKMGMT]),
      .in_ready (rxq_rd_ready[CLS_LINKMGMT]),
      .in_data  (rxq_rd_data[CLS_LINKMGMT]),
      .out_valid(sb_linkmgmt.rx_valid),
      .out_ready(sb_linkmgmt.rx_ready),
      .out_data (sb_linkmgmt.rx_msg)
  );

  // Receive events (X14): drops with their report context
  dnb_fifo_async #(
      .WIDTH(EV_W),
      .DEPTH(EV_DEPTH)
  ) u_evq (
      .wr_clk  (sbclk),
      .wr_rst_n(sbx_rst_n),
      .wr_valid(ev_wr_valid),
      .wr_ready(ev_wr_ready),
      .wr_data (ev_wr_data),
      .rd_clk  (clk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(ev_rd_valid),
      .rd_ready(ev_rd_ready),
      .rd_data (ev_rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Remote register access (lclk)
  // ---------------------------------------------------------------------------------------------
  dnb_sb_requester u_requester (
      .clk           (clk),
      .rst_n         (rst_n),
      .mbox_go       (mbox_go),
      .mbox_req      (mbox_req),
      .mbox_done     (mbox_done),
      .mbox_rsp      (mbox_rsp),
      .sb_up         (sb_up),
      .remote_timeout(sb_ctrl.remote_timeout),
      .req_tx_valid  (regreq_tx_valid),
      .req_tx_ready  (regreq_tx_ready),
      .req_tx_msg    (regreq_tx_msg),
      .cpl_rx_valid  (rxq_rd_valid[CLS_REGCPL]),
      .cpl_rx_msg    (rxq_rd_data[CLS_REGCPL]),
      .cpl_rx_ready  (rxq_rd_ready[CLS_REGCPL]),
      .err_valid     (req_err_valid),
      .err_code      (req_err_code),
      .err_context   (req_err_context)
  );

  dnb_sb_responder u_responder (
      .clk         (clk),
      .rst_n       (rst_n),
      .sb_up       (sb_up),
      .req_rx_valid(rxq_rd_valid[CLS_REGREQ]),
      .req_rx_msg  (rxq_rd_data[CLS_REGREQ]),
      .req_rx_ready(rxq_rd_ready[CLS_REGREQ]),
      .cpl_tx_valid(regcpl_tx_valid),
      .cpl_tx_ready(regcpl_tx_ready),
      .cpl_tx_msg  (regcpl_tx_msg),
      .reg_host    (reg_host),
      .err_valid   (rsp_err_valid),
      .err_code    (rsp_err_code),
      .err_context (rsp_err_context)
  );

  // ---------------------------------------------------------------------------------------------
  // Events and error report (lclk)
  // ---------------------------------------------------------------------------------------------
  dnb_sb_err_merge u_err_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_err_valid  (req_err_valid),
      .req_err_code   (req_err_code),
      .req_err_context(req_err_context),
      .rsp_err_valid  (rsp_err_valid),
      .rsp_err_code   (rsp_err_code),
      .rsp_err_context(rsp_err_context),
      .ev_valid       (ev_rd_valid),
      .ev_ready       (ev_rd_ready),
      .ev_data        (ev_rd_data),
      .sb_events      (sb_events),
      .err_report     (err_report)
  );

endmodule
