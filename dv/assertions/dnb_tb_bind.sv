// dnb_tb_bind: binds the protocol checkers of the two-die testbench into every DUT top
// (dnb_d2d_top, instantiated by both shipped wrappers and by the configurable top): the AXI4
// checker on the subordinate port (s_axi, the DUT is the subordinate) and on the manager port
// (m_axi, the DUT is the manager, IDs are 8-bit tags), and the FDI checker on the FDI instance
// u_fdi with the link status bundle u_link. Port names are those of the chapter "Top-level ports".

bind dnb_d2d_top dnb_axi_checker #(
    .ADDR_W(CFG.axi_addr_w),
    .DATA_W(CFG.axi_data_w),
    .ID_W(CFG.axi_id_w),
    .USER_W(CFG.axi_user_w),
    .MANAGER_IS_DUT(1'b0)
) u_s_axi_checker (
    .clk(aclk),
    .rst_n(a_rst_n),
    .awid(s_axi_awid),
    .awaddr(s_axi_awaddr),
    .awlen(s_axi_awlen),
    .awsize(s_axi_awsize),
    .awburst(s_axi_awburst),
    .awlock(s_axi_awlock),
    .awcache(s_axi_awcache),
    .awprot(s_axi_awprot),
    .awqos(s_axi_awqos),
    .awregion(s_axi_awregion),
    .awuser(s_axi_awuser),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata(s_axi_wdata),
    .wstrb(s_axi_wstrb),
    .wlast(s_axi_wlast),
    .wuser(s_axi_wuser),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .bid(s_axi_bid),
    .bresp(s_axi_bresp),
    .buser(s_axi_buser),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .arid(s_axi_arid),
    .araddr(s_axi_araddr),
    .arlen(s_axi_arlen),
    .arsize(s_axi_arsize),
    .arburst(s_axi_arburst),
    .arlock(s_axi_arlock),
    .arcache(s_axi_arcache),
    .arprot(s_axi_arprot),
    .arqos(s_axi_arqos),
    .arregion(s_axi_arregion),
    .aruser(s_axi_aruser),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid(s_axi_rid),
    .rdata(s_axi_rdata),
    .rresp(s_axi_rresp),
    .rlast(s_axi_rlast),
    .ruser(s_axi_ruser),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready)
);

bind dnb_d2d_top dnb_axi_checker #(
    .ADDR_W(CFG.axi_addr_w),
    .DATA_W(CFG.axi_data_w),
    .ID_W(dnb_pkg::TAG_FIELD_W),
    .USER_W(CFG.axi_user_w),
    .MANAGER_IS_DUT(1'b1)
) u_m_axi_checker (
    .clk(aclk),
    .rst_n(a_rst_n),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock(m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awqos(m_axi_awqos),
    .awregion(m_axi_awregion),
    .awuser(m_axi_awuser),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata(m_axi_wdata),
    .wstrb(m_axi_wstrb),
    .wlast(m_axi_wlast),
    .wuser(m_axi_wuser),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .bid(m_axi_bid),
    .bresp(m_axi_bresp),
    .buser(m_axi_buser),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .arid(m_axi_arid),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock(m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .arqos(m_axi_arqos),
    .arregion(m_axi_arregion),
    .aruser(m_axi_aruser),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast),
    .ruser(m_axi_ruser),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready)
);

bind dnb_d2d_top dnb_fdi_checker #(
    .CFG(CFG)
) u_fdi_checker (
    .clk(lclk),
    .rst_n(l_rst_n),
    .lp_valid(u_fdi.lp_valid),
    .lp_data(u_fdi.lp_data),
    .lp_proto_id(u_fdi.lp_proto_id),
    .lp_stack_id(u_fdi.lp_stack_id),
    .pl_trdy(u_fdi.pl_trdy),
    .pl_valid(u_fdi.pl_valid),
    .pl_data(u_fdi.pl_data),
    .pl_proto_id(u_fdi.pl_proto_id),
    .pl_stack_id(u_fdi.pl_stack_id),
    .link_up(u_link.link_up),
    .flit_fmt(u_link.flit_fmt),
    .partner_stack_id(u_link.partner_stack_id)
);

// Logical PHY checker: the transmit and receive units of the die and their lane-map selects.
bind dnb_d2d_top dnb_phy_sva #(
    .CFG(CFG)
) u_phy_sva (
    .clk(lclk),
    .rst_n(l_rst_sync_n),
    .tx_strobe(afe_tx_strobe),
    .tx_pattern(u_phy_ctrl.tx_pattern),
    .tx_data_en(u_phy_ctrl.tx_data_en),
    .tx_pattern_cur(u_phy_ctrl.tx_pattern_cur),
    .tx_align_wrap(u_phy_ctrl.tx_align_wrap),
    .tx_width(u_phy_ctrl.width),
    .tx_module_active(u_phy_ctrl.module_active),
    .tx_reversed(u_phy_ctrl.tx_reversed),
    .tx_half_upper(u_phy_ctrl.tx_half_upper),
    .tx_fail(u_phy_ctrl.tx_fail),
    .pl_trdy(u_rdi.pl_trdy),
    .afe_tx_data(lb_tx_data),
    .afe_tx_valid(lb_tx_valid),
    .afe_tx_track(lb_tx_track),
    .afe_tx_lane_en(afe_tx_lane_en),
    .tx_sel(u_phy_tx.map_sel),
    .tx_hsel(u_phy_tx.map_hsel),
    .rx_width(u_phy_ctrl.width),
    .rx_module_active(u_phy_ctrl.module_active),
    .rx_half_upper(u_phy_ctrl.rx_half_upper),
    .rx_fail(u_phy_ctrl.rx_fail),
    .rx_frame_en(u_phy_ctrl.rx_frame_en),
    .cmp_mode(u_phy_ctrl.cmp_mode),
    .cmp_start(u_phy_ctrl.cmp_start),
    .cmp_done(u_phy_ctrl.cmp_done),
    .cmp_lane_fail(u_phy_ctrl.cmp_lane_fail),
    .cmp_lane_skew(u_phy_ctrl.cmp_lane_skew),
    .cmp_valid_fail(u_phy_ctrl.cmp_valid_fail),
    .cmp_track_fail(u_phy_ctrl.cmp_track_fail),
    .pl_valid(u_rdi.pl_valid),
    .afe_rx_lane_en(afe_rx_lane_en),
    .rx_sel(u_phy_rx.map_sel),
    .rx_hsel(u_phy_rx.map_hsel),
    .tx_idle_prbs(margin_ctrl.tx_prbs),
    .rx_monitor_idle(u_phy_rx.monitor_idle)
);

// The adapter checker on every dnb_adapter: order across the link, retry buffer occupancy,
// power-management entry and LINKMGMT acceptance (dv/assertions/dnb_adapter_sva.sv).
bind dnb_adapter dnb_adapter_sva #(
    .CFG(CFG)
) u_adapter_sva (
    .clk(clk),
    .rst_n(rst_n),
    .flit_fmt(flit_fmt),
    .link_reset(link_reset),
    .lsm_state(adapter_status.lsm_state),
    .phase(u_lsm.u_phase.phase_q),
    .lp_valid(fdi.lp_valid),
    .pl_trdy(fdi.pl_trdy),
    .lp_data(fdi.lp_data),
    .lp_proto_id(fdi.lp_proto_id),
    .lp_stack_id(fdi.lp_stack_id),
    .pl_valid(fdi.pl_valid),
    .pl_data(fdi.pl_data),
    .pl_proto_id(fdi.pl_proto_id),
    .pl_stack_id(fdi.pl_stack_id),
    .retry_empty(retry_empty),
    .rx_all_acked(rx_all_acked),
    .una(u_retry.u_tx_ctrl.una_q),
    .sb_rx_valid(sb_linkmgmt.rx_valid),
    .sb_rx_ready(sb_linkmgmt.rx_ready),
    .sb_rx_hdr(sb_linkmgmt.rx_msg.hdr),
    .evt_stale_msg(evt_stale_msg)
);

// LTSM checker (dnb_ltsm_sva): states, transitions, message acceptance, the TRAIN transmit
// handshake, rate and relock, the stall handshake, equalization presets and training coverage.
bind dnb_d2d_top dnb_ltsm_sva #(
    .CFG(CFG)
) u_ltsm_sva (
    .clk(lclk),
    .rst_n(l_rst_sync_n),
    .state(u_ltsm.state),
    .attempt(u_ltsm.attempt),
    .act(u_ltsm.act),
    .notify(u_ltsm.notify),
    .rx_hdr(u_sb_train.rx_msg.hdr),
    .tx_valid(u_sb_train.tx_valid),
    .tx_ready(u_sb_train.tx_ready),
    .tx_msg(u_sb_train.tx_msg),
    .afe_rate(afe_rate),
    .afe_pll_relock_req(afe_pll_relock_req),
    .pll_relock(ctrl.ltsm.pll_relock),
    .afe_tx_eq_preset(afe_tx_eq_preset),
    .afe_rx_eq_preset(afe_rx_eq_preset),
    .eq_ctrl(ctrl.eq),
    .module_active(u_ltsm.module_active),
    .sb_partner_restart(sb_partner_restart),
    .pl_stall_req(u_rdi.pl_stall_req),
    .lp_stall_ack(u_rdi.lp_stall_ack),
    .width(u_ltsm.width),
    .base_width(u_ltsm.base_width),
    .rate_target(u_ltsm.rate_target),
    .reversed(u_ltsm.reversed_local),
    .repaired(u_ltsm.repaired),
    .flit_fmt(u_link.flit_fmt),
    .failover_event(u_ltsm.fo_event),
    .fo_failed(u_ltsm.fo_failed),
    .fo_reason(u_ltsm.fo_reason)
);

// The packer checker at every DUT top, so that it reads the link's data-width ratio
// (u_link.narrow_log2) beside the packer's signals. lp_valid is the packer's own valid register
// (what the packer offers); the FDI net itself can carry beats a test puts there
// (dnb_adapter_sva_inject), which the FDI checker covers.
bind dnb_d2d_top dnb_flit_packer_sva #(
    .CFG(CFG)
) u_dnb_flit_packer_sva (
    .clk        (u_packer.clk),
    .rst_n      (u_packer.rst_n),
    .run        (u_packer.run),
    .is_f256    (u_packer.is_f256),
    .is_fec     (u_packer.is_fec),
    .is_f68     (u_packer.is_f68),
    .narrow_log2(u_link.narrow_log2),
    .msg_valid  (u_packer.msg_valid),
    .msg_ready  (u_packer.msg_ready),
    .msg_len    (u_packer.msg_len),
    .msg_data   (u_packer.in_units),
    .take       (u_packer.take),
    .dual       (u_packer.dual),
    .sel0       (u_packer.sel0),
    .sel1       (u_packer.sel1),
    .head_fa    (u_packer.head_fa),
    .tail_fa    (u_packer.tail_fa),
    .tail_off   (u_packer.u_place.off_q),
    .cut        (u_packer.u_buffer.cut),
    .close_now  (u_packer.close_now),
    .lp_valid   (u_packer.u_buffer.lp_valid_q),
    .lp_data    (u_packer.lp_data),
    .lp_proto_id(u_fdi.lp_proto_id),
    .lp_stack_id(u_fdi.lp_stack_id),
    .pl_trdy    (u_fdi.pl_trdy)
);
