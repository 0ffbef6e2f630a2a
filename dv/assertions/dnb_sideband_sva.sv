// dnb_sideband_sva: bound checker of dnb_sideband.
//
// Checks: valid and message held until ready on both directions of the TRAIN and LINKMGMT
//   interfaces (transmit: the client's side; receive: the controller's) and on the internal
//   REGREQ and REGCPL paths of the remote access; no receive queue written while full (the merge
//   writes only with room), no transmit queue popped while empty (sbclk) and no internal receive
//   queue popped while empty (lclk); the receive event record held until taken; no receiver
//   holding register overrun; reg_host: request held until req_ready, one access in flight, a
//   response only for an outstanding access; mailbox: mbox_go only while idle (the register
//   block's side), mbox_done only for an outstanding access and at most remote_timeout + 2
//   cycles after its mbox_go (no limit for a remote_timeout of 0, which never expires), so every
//   go gets exactly one done.
// Measures: in near-end loopback, the one-way latency of TRAIN and LINKMGMT messages, printed as
//   LATENCY lines at the end of the simulation.
// Attached to every dnb_sideband by the bind at the end of this file.
module dnb_sideband_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clocks and resets
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           lx_rst_n,
    input logic                                           sbclk,
    input logic                                           sb_rst_n,
    input logic                                           sbx_rst_n,
    // TRAIN and LINKMGMT interfaces
    input logic                                           train_tx_valid,
    input logic                                           train_tx_ready,
    input dnb_pkg::sb_msg_t                               train_tx_msg,
    input logic                                           train_rx_valid,
    input logic                                           train_rx_ready,
    input dnb_pkg::sb_msg_t                               train_rx_msg,
    input logic                                           lm_tx_valid,
    input logic                                           lm_tx_ready,
    input dnb_pkg::sb_msg_t                               lm_tx_msg,
    input logic                                           lm_rx_valid,
    input logic                                           lm_rx_ready,
    input dnb_pkg::sb_msg_t                               lm_rx_msg,
    // Internal REGREQ and REGCPL paths (lclk)
    input logic                                           regreq_tx_valid,
    input logic                                           regreq_tx_ready,
    input dnb_pkg::sb_msg_t                               regreq_tx_msg,
    input logic                                           regcpl_tx_valid,
    input logic                                           regcpl_tx_ready,
    input dnb_pkg::sb_msg_t                               regcpl_tx_msg,
    input logic                                           regreq_rx_valid,
    input logic                                           regreq_rx_ready,
    input dnb_pkg::sb_msg_t                               regreq_rx_msg,
    input logic                                           regcpl_rx_valid,
    input logic                                           regcpl_rx_ready,
    // Queues on the sbclk side
    input logic             [dnb_sb_pkg::NUM_CLASSES-1:0] txq_rd_valid,
    input logic             [dnb_sb_pkg::NUM_CLASSES-1:0] txq_rd_ready,
    input logic             [dnb_sb_pkg::NUM_CLASSES-1:0] rxq_wr_valid,
    input logic             [dnb_sb_pkg::NUM_CLASSES-1:0] rxq_wr_ready,
    input logic                                           ev_wr_valid,
    input logic                                           ev_wr_ready,
    input dnb_sb_pkg::ev_t                                ev_wr_data,
    input logic             [        CFG.num_modules-1:0] rx_overrun,
    // Register access bus
    input logic                                           req_valid,
    input logic                                           req_ready,
    input logic                                           req_write,
    input logic             [    dnb_pkg::REG_ADDR_W-1:0] req_addr,
    input logic             [    dnb_pkg::REG_DATA_W-1:0] req_wdata,
    input logic             [  dnb_pkg::REG_DATA_W/8-1:0] req_wstrb,
    input logic                                           rsp_valid,
    // Mailbox
    input logic                                           mbox_go,
    input logic                                           mbox_done,
    input logic             [   dnb_reg_pkg::TIMER_W-1:0] remote_timeout,
    // Near-end loopback (LINK_CTRL.LOOPBACK): the die receives its own messages
    input logic                                           loopback
);

  // ---------------------------------------------------------------------------------------------
  // Valid and message held until ready
  // ---------------------------------------------------------------------------------------------
  a_train_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) (train_tx_valid && !train_tx_ready) |=>
                   (train_tx_valid && $stable(
      train_tx_msg
  )));

  a_train_rx_held :
  assert property (@(posedge clk) disable iff (!lx_rst_n) (train_rx_valid && !train_rx_ready) |=>
                   (train_rx_valid && $stable(
      train_rx_msg
  )));

  a_lm_tx_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (lm_tx_valid && !lm_tx_ready) |=> (lm_tx_valid && $stable(
      lm_tx_msg
  )));

  a_lm_rx_held :
  assert property (@(posedge clk) disable iff (!lx_rst_n) (lm_rx_valid && !lm_rx_ready) |=>
                   (lm_rx_valid && $stable(
      lm_rx_msg
  )));

  a_regreq_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) (regreq_tx_valid && !regreq_tx_ready) |=>
                   (regreq_tx_valid && $stable(
      regreq_tx_msg
  )));

  a_regcpl_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n) (regcpl_tx_valid && !regcpl_tx_ready) |=>
                   (regcpl_tx_valid && $stable(
      regcpl_tx_msg
  )));

  a_regreq_rx_held :
  assert property (@(posedge clk) disable iff (!lx_rst_n || !rst_n) (
                   regreq_rx_valid && !regreq_rx_ready) |=> (regreq_rx_valid && $stable(
      regreq_rx_msg
  )));

  // ---------------------------------------------------------------------------------------------
  // Queues: no write while full, no pop while empty
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < dnb_sb_pkg::NUM_CLASSES; c++) begin : g_class
    a_rxq_no_overflow :
    assert property (@(posedge sbclk) disable iff (!sbx_rst_n) rxq_wr_valid[c] |-> rxq_wr_ready[c]);

    a_txq_no_underflow :
    assert property (@(posedge sbclk) disable iff (!sbx_rst_n) txq_rd_ready[c] |-> txq_rd_valid[c]);
  end

  a_regreq_rx_no_underflow :
  assert property (
      @(posedge clk) disable iff (!lx_rst_n || !rst_n) regreq_rx_ready |-> regreq_rx_valid);

  a_regcpl_rx_no_underflow :
  assert property (
      @(posedge clk) disable iff (!lx_rst_n || !rst_n) regcpl_rx_ready |-> regcpl_rx_valid);

  a_event_held :
  assert property (@(posedge sbclk) disable iff (!sbx_rst_n || !sb_rst_n) (
                   ev_wr_valid && !ev_wr_ready) |=> (ev_wr_valid && $stable(
      ev_wr_data
  )));

  a_no_rx_overrun :
  assert property (@(posedge sbclk) disable iff (!sb_rst_n) rx_overrun == '0);

  // ---------------------------------------------------------------------------------------------
  // Register access bus: one access in flight
  // ---------------------------------------------------------------------------------------------
  logic access_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open_q <= 1'b0;
    end else if (req_valid && req_ready && !rsp_valid) begin
      access_open_q <= 1'b1;
    end else if (rsp_valid) begin
      access_open_q <= 1'b0;
    end
  end

  a_req_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) (req_valid && !req_ready) |=> (req_valid && $stable(
      req_write
  ) && $stable(
      req_addr
  ) && $stable(
      req_wdata
  ) && $stable(
      req_wstrb
  )));

  a_one_access_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !access_open_q);

  a_rsp_for_open_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_valid |-> (access_open_q || (req_valid && req_ready)));

  // ---------------------------------------------------------------------------------------------
  // Mailbox: one done per go, within the timeout
  // ---------------------------------------------------------------------------------------------
  // mbox_done comes remote_timeout + 2 cycles after mbox_go at the latest (timer load, expiry).
  // A remote_timeout of 0 at mbox_go never expires (register map, "Timers"): no limit then.
  localparam logic [dnb_reg_pkg::TIMER_W:0] MBOX_SLACK = 2;

  logic                          mbox_open_q;
  logic                          mbox_unlimited_q;
  logic [dnb_reg_pkg::TIMER_W:0] mbox_age_q;
  logic [dnb_reg_pkg::TIMER_W:0] mbox_limit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mbox_open_q      <= 1'b0;
      mbox_unlimited_q <= 1'b0;
      mbox_age_q       <= '0;
      mbox_limit_q     <= '0;
    end else if (mbox_go && (!mbox_open_q || mbox_done)) begin
      mbox_open_q      <= 1'b1;
      mbox_unlimited_q <= (remote_timeout == '0);
      mbox_age_q       <= '0;
      mbox_limit_q     <= {1'b0, remote_timeout} + MBOX_SLACK;
    end else if (mbox_done) begin
      mbox_open_q <= 1'b0;
    end else if (mbox_open_q) begin
      mbox_age_q <= mbox_age_q + 1'b1;
    end
  end

  a_go_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_go |-> (!mbox_open_q || mbox_done));

  a_done_for_open_access :
  assert property (@(posedge clk) disable iff (!rst_n) mbox_done |-> mbox_open_q);

  a_done_within_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) (mbox_open_q && !mbox_unlimited_q) |->
                   (mbox_age_q < mbox_limit_q));

  // ---------------------------------------------------------------------------------------------
  // Measurement: one-way message latency in near-end loopback (the sending die is its own
  // partner, no channel: the back-to-back figure of chapter "Sideband controller"). A TRAIN or
  // LINKMGMT message taken while no message of its class is in flight and its receive queue is
  // empty is timed from that cycle to the cycle its receive valid rises, per header-only and
  // with-data messages; LATENCY lines at the end of the simulation.
  // ---------------------------------------------------------------------------------------------
  localparam int LAT_CLS = 2;  // 0 TRAIN, 1 LINKMGMT
  localparam int LAT_KINDS = 2;  // 0 header only, 1 with data

  int unsigned in_flight [  LAT_CLS];
  bit          timing    [  LAT_CLS];
  bit          timed_data[  LAT_CLS];
  longint      timed_from[  LAT_CLS];
  longint      lat_n     [LAT_KINDS];
  longint      lat_sum   [LAT_KINDS];
  longint      lat_min   [LAT_KINDS];
  longint      lat_max   [LAT_KINDS];
  longint      lat_cycle;

  task automatic lat_step(int c, logic tx_hs, logic tx_data, logic rx_valid, logic rx_hs);
    longint lat;
    int k;
    if (timing[c] && rx_valid) begin
      k   = timed_data[c] ? 1 : 0;
      lat = lat_cycle - timed_from[c];
      if (lat_n[k] == 0 || lat < lat_min[k]) lat_min[k] = lat;
      if (lat > lat_max[k]) lat_max[k] = lat;
      lat_sum[k] += lat;
      lat_n[k]++;
      timing[c] = 1'b0;
    end
    if (tx_hs && loopback && in_flight[c] == 0 && !rx_valid) begin
      timing[c]     = 1'b1;
      timed_data[c] = tx_data;
      timed_from[c] = lat_cycle;
    end
    if (tx_hs) in_flight[c]++;
    if (rx_hs && in_flight[c] > 0) in_flight[c]--;
  endtask

  always @(posedge clk) begin
    if (!rst_n || !lx_rst_n || !loopback) begin
      foreach (in_flight[c]) begin
        in_flight[c] = 0;
        timing[c]    = 1'b0;
      end
    end else begin
      lat_step(0, train_tx_valid && train_tx_ready, train_tx_msg.has_data, train_rx_valid,
               train_rx_valid && train_rx_ready);
      lat_step(1, lm_tx_valid && lm_tx_ready, lm_tx_msg.has_data, lm_rx_valid,
               lm_rx_valid && lm_rx_ready);
    end
    lat_cycle++;
  end

  final begin
    for (int k = 0; k < LAT_KINDS; k++) begin
      if (lat_n[k] > 0) begin
        string kind;
        if (k == 1) kind = "with data";
        else kind = "header only";
        $display("LATENCY sideband message one way in loopback, %s (%m): min %0d max %0d %s", kind,
                 lat_min[k], lat_max[k], $sformatf("mean %0.1f lclk cycles, %0d messages",
                                                   real'(lat_sum[k]) / real'(lat_n[k]), lat_n[k]));
      end
    end
  end

endmodule

bind dnb_sideband dnb_sideband_sva #(
    .CFG(CFG)
) u_dnb_sideband_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .lx_rst_n       (lx_rst_n),
    .sbclk          (sbclk),
    .sb_rst_n       (sb_rst_n),
    .sbx_rst_n      (sbx_rst_n),
    .train_tx_valid (sb_train.tx_valid),
    .train_tx_ready (sb_train.tx_ready),
    .train_tx_msg   (sb_train.tx_msg),
    .train_rx_valid (sb_train.rx_valid),
    .train_rx_ready (sb_train.rx_ready),
    .train_rx_msg   (sb_train.rx_msg),
    .lm_tx_valid    (sb_linkmgmt.tx_valid),
    .lm_tx_ready    (sb_linkmgmt.tx_ready),
    .lm_tx_msg      (sb_linkmgmt.tx_msg),
    .lm_rx_valid    (sb_linkmgmt.rx_valid),
    .lm_rx_ready    (sb_linkmgmt.rx_ready),
    .lm_rx_msg      (sb_linkmgmt.rx_msg),
    .regreq_tx_valid(regreq_tx_valid),
    .regreq_tx_ready(regreq_tx_ready),
    .regreq_tx_msg  (regreq_tx_msg),
    .regcpl_tx_valid(regcpl_tx_valid),
    .regcpl_tx_ready(regcpl_tx_ready),
    .regcpl_tx_msg  (regcpl_tx_msg),
    .regreq_rx_valid(rxq_rd_valid[dnb_pkg::SB_CLS_REGREQ]),
    .regreq_rx_ready(rxq_rd_ready[dnb_pkg::SB_CLS_REGREQ]),
    .regreq_rx_msg  (rxq_rd_data[dnb_pkg::SB_CLS_REGREQ]),
    .regcpl_rx_valid(rxq_rd_valid[dnb_pkg::SB_CLS_REGCPL]),
    .regcpl_rx_ready(rxq_rd_ready[dnb_pkg::SB_CLS_REGCPL]),
    .txq_rd_valid   (txq_rd_valid),
    .txq_rd_ready   (txq_rd_ready),
    .rxq_wr_valid   (rxq_wr_valid),
    .rxq_wr_ready   (rxq_wr_ready),
    .ev_wr_valid    (ev_wr_valid),
    .ev_wr_ready    (ev_wr_ready),
    .ev_wr_data     (ev_wr_data),
    .rx_overrun     (rx_overrun_sb),
    .req_valid      (reg_host.req_valid),
    .req_ready      (reg_host.req_ready),
    .req_write      (reg_host.req_write),
    .req_addr       (reg_host.req_addr),
    .req_wdata      (reg_host.req_wdata),
    .req_wstrb      (reg_host.req_wstrb),
    .rsp_valid      (reg_host.rsp_valid),
    .mbox_go        (mbox_go),
    .mbox_done      (mbox_done),
    .remote_timeout (sb_ctrl.remote_timeout),
    .loopback       (loopback)
);
