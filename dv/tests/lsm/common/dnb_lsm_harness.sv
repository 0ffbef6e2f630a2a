// dnb_lsm_harness: the adapter link state manager (dnb_adapter_lsm, RF-control) with its sideband
// and link status interfaces, every port connected to one dnb_lsm_tb_if. No logic of its own.
module dnb_lsm_harness (
    // Testbench view of the ports
    dnb_lsm_tb_if tb
);

  localparam dnb_pkg::cfg_t CFG = dnb_pkg::CFG_RF_CONTROL;

  dnb_sb_msg_if u_sb ();
  dnb_link_if u_link ();

  assign u_sb.tx_ready = tb.sb_tx_ready;
  assign u_sb.rx_valid = tb.sb_rx_valid;
  assign u_sb.rx_msg = tb.sb_rx_msg;
  assign tb.sb_tx_valid = u_sb.tx_valid;
  assign tb.sb_tx_msg = u_sb.tx_msg;
  assign tb.sb_rx_ready = u_sb.rx_ready;

  assign u_link.proto_down_req = tb.proto_down_req;
  assign tb.link_up = u_link.link_up;
  assign tb.credits_load = u_link.credits_load;
  assign tb.partner_pools = u_link.partner_pools;
  assign tb.link_flit_fmt = u_link.flit_fmt;
  assign tb.epoch = u_link.epoch;
  assign tb.width_mismatch = u_link.width_mismatch;

  dnb_adapter_lsm #(
      .CFG(CFG)
  ) u_dut (
      .clk               (tb.clk),
      .rst_n             (tb.rst_n),
      .lp_state_req      (tb.lp_state_req),
      .pl_state_sts      (tb.pl_state_sts),
      .pl_stall_req      (tb.pl_stall_req),
      .lp_stall_ack      (tb.lp_stall_ack),
      .mb_rx_valid       (tb.mb_rx_valid),
      .mb_rx_frame_err   (tb.mb_rx_frame_err),
      .sb                (u_sb.client),
      .link              (u_link.lsm),
      .flit_fmt          (tb.flit_fmt),
      .fec               (tb.fec),
      .link_active       (tb.link_active),
      .tx_hold           (tb.tx_hold),
      .link_reset        (tb.link_reset),
      .retry_empty       (tb.retry_empty),
      .rx_all_acked      (tb.rx_all_acked),
      .escalate_retrain  (tb.escalate_retrain),
      .escalate_linkerror(tb.escalate_linkerror),
      .tx_open           (tb.tx_open),
      .tx_idle           (tb.tx_idle),
      .rx_run            (tb.rx_run),
      .gran_code         (tb.gran_code),
      .fdi_lp_valid      (tb.fdi_lp_valid),
      .link_ctrl         (tb.link_ctrl),
      .lsm_timeout       (tb.lsm_timeout),
      .fec_req           (tb.fec_req),
      .resend_timeout    (tb.resend_timeout),
      .resend_limit      (tb.resend_limit),
      .phy_partner       (tb.phy_partner),
      .phy_attempt       (tb.phy_attempt),
      .status            (tb.status),
      .evt_pm_entry      (tb.evt_pm_entry),
      .evt_pm_exit       (tb.evt_pm_exit),
      .evt_stale_msg     (tb.evt_stale_msg),
      .evt_pm_abort      (tb.evt_pm_abort),
      .evt_pm_resend     (tb.evt_pm_resend),
      .err_report        (tb.err_report)
  );

endmodule
