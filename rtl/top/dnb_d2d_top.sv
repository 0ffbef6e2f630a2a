// dnb_d2d_top: the Danube-D2D die-to-die link controller, configurable through CFG.
//
// Function: wires the units of the block (chapter "Architecture"): protocol TX and RX bridges
//   (aclk + lclk), flit packer and unpacker, die-to-die adapter (CRC, retry, framing, LSM),
//   logical PHY transmit and receive, link training state machine, sideband controller (lclk +
//   sbclk) and register block (lclk + pclk). Every unit boundary is a SystemVerilog interface;
//   the ports of this module are flat and grouped as in chapter "Top-level ports".
// Resets: each reset input passes one dnb_rst_sync in its own clock; every pair of domains that
//   a crossing joins gets a crossing reset (the AND of both reset inputs) synchronized into each
//   of the two clocks (chapter "Clocks, resets and crossings").
// Latency: the sum of the units' (chapter "Latency and throughput budget"); this module adds no
//   register on any path.
// Handshakes: AXI4, AXI4-Stream and APB4 as the port chapter states.
module dnb_d2d_top #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int NP = CFG.lanes + CFG.spares,
    localparam int WW = CFG.word_w,
    localparam int DW = CFG.axi_data_w,
    localparam int SW = CFG.axi_data_w / 8,
    localparam int AW = CFG.axi_addr_w,
    localparam int IW = CFG.axi_id_w,
    localparam int UW = CFG.axi_user_w,
    localparam int MIW = dnb_pkg::TAG_FIELD_W,
    localparam int TIW = CFG.axis_id_w,
    localparam int TDW = CFG.axis_dest_w,
    localparam int TUW = CFG.axis_user_w,
    localparam int SBW = CFG.sb_word_w
) (
    // Clocks and reset inputs (asynchronous, active low) of the four domains
    input  logic                lclk,
    input  logic                l_rst_n,
    input  logic                aclk,
    input  logic                a_rst_n,
    input  logic                pclk,
    input  logic                p_rst_n,
    input  logic                sbclk,
    input  logic                sb_rst_n,
    // AXI4 subordinate, write address channel (aclk)
    input  logic [      IW-1:0] s_axi_awid,
    input  logic [      AW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic [         3:0] s_axi_awqos,
    input  logic [         3:0] s_axi_awregion,
    input  logic [      UW-1:0] s_axi_awuser,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    // AXI4 subordinate, write data channel
    input  logic [      DW-1:0] s_axi_wdata,
    input  logic [      SW-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic [      UW-1:0] s_axi_wuser,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    // AXI4 subordinate, write response channel
    output logic [      IW-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic [      UW-1:0] s_axi_buser,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    // AXI4 subordinate, read address channel
    input  logic [      IW-1:0] s_axi_arid,
    input  logic [      AW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic [         3:0] s_axi_arqos,
    input  logic [         3:0] s_axi_arregion,
    input  logic [      UW-1:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    // AXI4 subordinate, read data channel
    output logic [      IW-1:0] s_axi_rid,
    output logic [      DW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic [      UW-1:0] s_axi_ruser,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    // AXI4 manager, write address channel (aclk; ID = the partner's tag)
    output logic [     MIW-1:0] m_axi_awid,
    output logic [      AW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic [         3:0] m_axi_awqos,
    output logic [         3:0] m_axi_awregion,
    output logic [      UW-1:0] m_axi_awuser,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    // AXI4 manager, write data channel
    output logic [      DW-1:0] m_axi_wdata,
    output logic [      SW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic [      UW-1:0] m_axi_wuser,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    // AXI4 manager, write response channel
    input  logic [     MIW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic [      UW-1:0] m_axi_buser,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    // AXI4 manager, read address channel
    output logic [     MIW-1:0] m_axi_arid,
    output logic [      AW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [         3:0] m_axi_arqos,
    output logic [         3:0] m_axi_arregion,
    output logic [      UW-1:0] m_axi_aruser,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    // AXI4 manager, read data channel
    input  logic [     MIW-1:0] m_axi_rid,
    input  logic [      DW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic [      UW-1:0] m_axi_ruser,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    // AXI4-Stream input (aclk)
    input  logic                s_axis_tvalid,
    output logic                s_axis_tready,
    input  logic [      DW-1:0] s_axis_tdata,
    input  logic [      SW-1:0] s_axis_tstrb,
    input  logic [      SW-1:0] s_axis_tkeep,
    input  logic                s_axis_tlast,
    input  logic [     TIW-1:0] s_axis_tid,
    input  logic [     TDW-1:0] s_axis_tdest,
    input  logic [     TUW-1:0] s_axis_tuser,
    // AXI4-Stream output (aclk)
    output logic                m_axis_tvalid,
    input  logic                m_axis_tready,
    output logic [      DW-1:0] m_axis_tdata,
    output logic [      SW-1:0] m_axis_tstrb,
    output logic [      SW-1:0] m_axis_tkeep,
    output logic                m_axis_tlast,
    output logic [     TIW-1:0] m_axis_tid,
    output logic [     TDW-1:0] m_axis_tdest,
    output logic [     TUW-1:0] m_axis_tuser,
    // APB4 register port (pclk)
    input  logic                apb_psel,
    input  logic                apb_penable,
    input  logic                apb_pwrite,
    input  logic [        15:0] apb_paddr,
    input  logic [        31:0] apb_pwdata,
    input  logic [         3:0] apb_pstrb,
    input  logic [         2:0] apb_pprot,
    output logic                apb_pready,
    output logic [        31:0] apb_prdata,
    output logic                apb_pslverr,
    // Interrupt (pclk)
    output logic                irq,
    // AFE mainband transmit (lclk): lane words of module m, lane p in [(m*NP+p)*WW +: WW]
    output logic [NM*NP*WW-1:0] afe_tx_data,
    output logic [   NM*WW-1:0] afe_tx_valid,
    output logic [   NM*WW-1:0] afe_tx_track,
    input  logic                afe_tx_strobe,
    output logic [   NM*NP-1:0] afe_tx_lane_en,
    // AFE mainband receive (lclk)
    input  logic [NM*NP*WW-1:0] afe_rx_data,
    input  logic [   NM*WW-1:0] afe_rx_valid,
    input  logic [   NM*WW-1:0] afe_rx_track,
    input  logic [      NM-1:0] afe_rx_strobe,
    output logic [   NM*NP-1:0] afe_rx_lane_en,
    input  logic [      NM-1:0] afe_rx_clk_lock,
    // AFE sideband serializer and deserializer words (sbclk)
    output logic [  NM*SBW-1:0] afe_sb_tx_data,
    input  logic [  NM*SBW-1:0] afe_sb_rx_data,
    // AFE rate, PLL, equalization and power controls (lclk; lock inputs asynchronous)
    output logic [         1:0] afe_rate,
    output logic                afe_pll_relock_req,
    input  logic                afe_pll_lock,
    output logic [    NM*4-1:0] afe_tx_eq_preset,
    output logic [    NM*4-1:0] afe_rx_eq_preset,
    output logic [    NM*2-1:0] afe_mb_power,
    // AFE receiver margin offsets (lclk): lane p of module m in [(m*NP+p)*5 +: 5], signed steps
    output logic [ NM*NP*5-1:0] afe_rx_phase_ofs,
    output logic [ NM*NP*5-1:0] afe_rx_vref_ofs
);

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    localparam int RULE = dnb_pkg::cfg_error(CFG);
    localparam string RULE_TEXT = dnb_pkg::cfg_error_text(RULE);
    $error("dnb_d2d_top: illegal configuration record, cfg_error rule %0d: %s", RULE, RULE_TEXT);
  end
  if (dnb_phy_pkg::phy_cfg_error(CFG) != 0) begin : g_bad_phy_cfg
    $error("dnb_d2d_top: configuration not supported by the PHY (dnb_phy_pkg::phy_cfg_error)");
  end


  // ---------------------------------------------------------------------------------------------
  // Resets: one synchronizer per domain, and crossing resets per pair of domains
  // ---------------------------------------------------------------------------------------------
  logic l_rst_sync_n;  // lclk domain
  logic a_rst_sync_n;  // aclk domain
  logic p_rst_sync_n;  // pclk domain
  logic sb_rst_sync_n;  // sbclk domain
  logic al_rst_async_n;  // aclk and lclk inputs, ANDed before the synchronizers
  logic pl_rst_async_n;  // pclk and lclk inputs
  logic sl_rst_async_n;  // sbclk and lclk inputs
  logic ax_rst_n;  // bridge crossings, aclk side
  logic lax_rst_n;  // bridge crossings, lclk side
  logic px_rst_n;  // register crossings, pclk side
  logic lpx_rst_n;  // register crossings, lclk side
  logic sbx_rst_n;  // sideband crossings, sbclk side
  logic lsbx_rst_n;  // sideband crossings, lclk side

  assign al_rst_async_n = a_rst_n & l_rst_n;
  assign pl_rst_async_n = p_rst_n & l_rst_n;
  assign sl_rst_async_n = sb_rst_n & l_rst_n;

  dnb_rst_sync u_rst_l (
      .clk        (lclk),
      .rst_async_n(l_rst_n),
      .rst_n      (l_rst_sync_n)
  );
  dnb_rst_sync u_rst_a (
      .clk        (aclk),
      .rst_async_n(a_rst_n),
      .rst_n      (a_rst_sync_n)
  );
  dnb_rst_sync u_rst_p (
      .clk        (pclk),
      .rst_async_n(p_rst_n),
      .rst_n      (p_rst_sync_n)
  );
  dnb_rst_sync u_rst_sb (
      .clk        (sbclk),
      .rst_async_n(sb_rst_n),
      .rst_n      (sb_rst_sync_n)
  );
  dnb_rst_sync u_rst_ax (
      .clk        (aclk),
      .rst_async_n(al_rst_async_n),
      .rst_n      (ax_rst_n)
  );
  dnb_rst_sync u_rst_lax (
      .clk        (lclk),
      .rst_async_n(al_rst_async_n),
      .rst_n      (lax_rst_n)
  );
  dnb_rst_sync u_rst_px (
      .clk        (pclk),
      .rst_async_n(pl_rst_async_n),
      .rst_n      (px_rst_n)
  );
  dnb_rst_sync u_rst_lpx (
      .clk        (lclk),
      .rst_async_n(pl_rst_async_n),
      .rst_n      (lpx_rst_n)
  );
  dnb_rst_sync u_rst_sbx (
      .clk        (sbclk),
      .rst_async_n(sl_rst_async_n),
      .rst_n      (sbx_rst_n)
  );
  dnb_rst_sync u_rst_lsbx (
      .clk        (lclk),
      .rst_async_n(sl_rst_async_n),
      .rst_n      (lsbx_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------------------------
  dnb_fdi_if #(.CFG(CFG)) u_fdi ();
  dnb_rdi_if #(.CFG(CFG)) u_rdi ();
  dnb_msg_if #(.CFG(CFG)) u_req_msg ();
  dnb_msg_if #(.CFG(CFG)) u_rsp_msg ();
  dnb_msg_if #(.CFG(CFG)) u_strm_msg ();
  dnb_msg_if #(.CFG(CFG)) u_cred_msg ();
  dnb_msg_rx_if #(.CFG(CFG)) u_req_rx ();
  dnb_msg_rx_if #(.CFG(CFG)) u_rsp_rx ();
  dnb_msg_rx_if #(.CFG(CFG)) u_strm_rx ();
  dnb_credit_if u_credit_rx ();
  dnb_link_if u_link ();
  dnb_tracker_if #(.CFG(CFG)) u_trk ();
  dnb_sb_msg_if u_sb_train ();
  dnb_sb_msg_if u_sb_linkmgmt ();
  dnb_reg_if u_reg_remote ();
  dnb_phy_ctrl_if #(.CFG(CFG)) u_phy_ctrl ();

  // ---------------------------------------------------------------------------------------------
  // Register block values, status, events and error reports
  // ---------------------------------------------------------------------------------------------
  dnb_reg_pkg::ctrl_t                                         ctrl;
  dnb_reg_pkg::status_t                                       status;
  dnb_reg_pkg::events_t                                       events;
  dnb_reg_pkg::err_reports_t                                  err_reports;
  dnb_reg_pkg::err_src_mask_t                                 err_coincident;
  dnb_reg_pkg::status_phy_t                                   ltsm_status;
  dnb_reg_pkg::status_adapter_t                               adapter_status;
  dnb_reg_pkg::ev_adapter_t                                   adapter_events;
  dnb_reg_pkg::ev_phy_t                                       ltsm_events;
  dnb_reg_pkg::ev_sb_t                                        sb_events;
  dnb_reg_pkg::err_report_t                                   adapter_err;
  dnb_reg_pkg::err_report_t                                   ltsm_err;
  dnb_reg_pkg::err_report_t                                   phy_rx_err;
  dnb_reg_pkg::err_report_t                                   sb_err;
  dnb_reg_pkg::err_report_t                                   txb_err;
  dnb_reg_pkg::err_report_t                                   rxb_err;
  logic                                                       mbox_go;
  dnb_reg_pkg::mbox_req_t                                     mbox_req;
  logic                                                       mbox_done;
  dnb_reg_pkg::mbox_rsp_t                                     mbox_rsp;
  logic                         [dnb_reg_pkg::LANE_ERR_W-1:0] lane_err_count;
  logic                         [   dnb_reg_pkg::TIMER_W-1:0] partial_timeout;

  // Unit events
  logic                                                       txb_credit_error;
  logic                                                       txb_axi_rule_error;
  logic                                                       txb_stream_drop;
  logic                                                       rxb_msg_error;
  logic                                                       rxb_credit_error;
  logic                                                       rxb_slverr_wr;
  logic                                                       rxb_slverr_rd;
  logic                                                       unpack_id_drop;
  logic                                                       unpack_msg_error;
  logic                                                       phy_rx_framing_error;
  logic                                                       framing_error;
  logic                                                       msg_error;
  logic                                                       credit_error;
  // Flit counts of the packer: the adapter counts the flits on the RDI (CNT_FLIT_TX), so these
  // two feed no counter.
  logic                                                       unused_pack_flit_sent;
  logic                                                       unused_pack_partial_flit;

  // LTSM and sideband controller
  logic                                                       sbinit_active;
  logic                         [                     NM-1:0] sb_module_up;
  logic                                                       sb_up;
  logic                         [                     NM-1:0] sb_rx_locked;
  logic                         [                     NM-1:0] sb_tx_align_done;
  logic                         [                     NM-1:0] unused_sb_rx_pkt_seen;
  logic                         [  dnb_sb_pkg::MOD_IDX_W-1:0] sb_msg_module;
  logic                                                       sb_partner_restart;
  dnb_pkg::rate_e                                             ltsm_rate;

  // Loopback: the transmit lanes toward the receive unit
  logic                         [               NM*NP*WW-1:0] lb_tx_data;
  logic                         [                  NM*WW-1:0] lb_tx_valid;
  logic                         [                  NM*WW-1:0] lb_tx_track;

  // ---------------------------------------------------------------------------------------------
  // Protocol TX bridge
  // ---------------------------------------------------------------------------------------------
  dnb_tx_bridge #(
      .CFG(CFG)
  ) u_tx_bridge (
      .aclk              (aclk),
      .a_rst_n           (a_rst_sync_n),
      .ax_rst_n          (ax_rst_n),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awlock      (s_axi_awlock),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_awqos       (s_axi_awqos),
      .s_axi_awregion    (s_axi_awregion),
      .s_axi_awuser      (s_axi_awuser),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_wuser       (s_axi_wuser),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arlock      (s_axi_arlock),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_arqos       (s_axi_arqos),
      .s_axi_arregion    (s_axi_arregion),
      .s_axi_aruser      (s_axi_aruser),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tstrb      (s_axis_tstrb),
      .s_axis_tkeep      (s_axis_tkeep),
      .s_axis_tlast      (s_axis_tlast),
      .s_axis_tid        (s_axis_tid),
      .s_axis_tdest      (s_axis_tdest),
      .s_axis_tuser      (s_axis_tuser),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_buser       (m_axi_buser),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_ruser       (m_axi_ruser),
      .trk               (u_trk),
      .lclk              (lclk),
      .l_rst_n           (l_rst_sync_n),
      .lx_rst_n          (lax_rst_n),
      .req_msg           (u_req_msg),
      .rsp_msg           (u_rsp_msg),
      .strm_msg          (u_strm_msg),
      .credit_rx         (u_credit_rx),
      .link              (u_link),
      .link_down         (u_link),
      .evt_credit_error  (txb_credit_error),
      .evt_axi_rule_error(txb_axi_rule_error),
      .evt_stream_drop   (txb_stream_drop),
      .err_report        (txb_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Protocol RX bridge
  // ---------------------------------------------------------------------------------------------
  dnb_rx_bridge #(
      .CFG(CFG)
  ) u_rx_bridge (
      .aclk              (aclk),
      .a_rst_n           (a_rst_sync_n),
      .ax_rst_n          (ax_rst_n),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awlock      (m_axi_awlock),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_awqos       (m_axi_awqos),
      .m_axi_awregion    (m_axi_awregion),
      .m_axi_awuser      (m_axi_awuser),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wuser       (m_axi_wuser),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arlock      (m_axi_arlock),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arqos       (m_axi_arqos),
      .m_axi_arregion    (m_axi_arregion),
      .m_axi_aruser      (m_axi_aruser),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_buser       (s_axi_buser),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .s_axi_ruser       (s_axi_ruser),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tstrb      (m_axis_tstrb),
      .m_axis_tkeep      (m_axis_tkeep),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tid        (m_axis_tid),
      .m_axis_tdest      (m_axis_tdest),
      .m_axis_tuser      (m_axis_tuser),
      .trk               (u_trk),
      .lclk              (lclk),
      .l_rst_n           (l_rst_sync_n),
      .lx_rst_n          (lax_rst_n),
      .req_rx            (u_req_rx),
      .rsp_rx            (u_rsp_rx),
      .strm_rx           (u_strm_rx),
      .cred_msg          (u_cred_msg),
      .link              (u_link),
      .credit_timer      (ctrl.proto.credit_return_timer),
      .credit_threshold  (ctrl.proto.credit_return_threshold),
      .partner_axi_data_w(ltsm_status.partner.axi_data_w),
      .evt_msg_error     (rxb_msg_error),
      .evt_credit_error  (rxb_credit_error),
      .evt_slverr_wr     (rxb_slverr_wr),
      .evt_slverr_rd     (rxb_slverr_rd),
      .err_report        (rxb_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Flit packer and unpacker
  // ---------------------------------------------------------------------------------------------
  // The packer takes the whole timer register.
  assign partial_timeout = ctrl.proto.partial_flit_timeout;

  dnb_flit_packer #(
      .CFG(CFG)
  ) u_packer (
      .clk             (lclk),
      .rst_n           (l_rst_sync_n),
      .req_msg         (u_req_msg),
      .rsp_msg         (u_rsp_msg),
      .strm_msg        (u_strm_msg),
      .cred_msg        (u_cred_msg),
      .fdi             (u_fdi),
      .flit_fmt        (u_link.flit_fmt),
      .fec             (u_link.fec),
      .link_up         (u_link.link_up),
      .stack_id        (u_link.partner_stack_id),
      .class_weight    (ctrl.proto.weight),
      .partial_timeout (partial_timeout),
      .evt_flit_sent   (unused_pack_flit_sent),
      .evt_partial_flit(unused_pack_partial_flit)
  );

  dnb_flit_unpacker #(
      .CFG(CFG)
  ) u_unpacker (
      .clk               (lclk),
      .rst_n             (l_rst_sync_n),
      .fdi               (u_fdi),
      .flit_fmt          (u_link.flit_fmt),
      .fec               (u_link.fec),
      .link_up           (u_link.link_up),
      .stack_id          (ctrl.link.local_stack_id),
      .narrow_log2       (u_link.narrow_log2),
      .req_rx            (u_req_rx),
      .rsp_rx            (u_rsp_rx),
      .strm_rx           (u_strm_rx),
      .credit_rx         (u_credit_rx),
      .evt_unsupported_id(unpack_id_drop),
      .evt_msg_type_error(unpack_msg_error)
  );

  // ---------------------------------------------------------------------------------------------
  // Die-to-die adapter
  // ---------------------------------------------------------------------------------------------
  dnb_adapter #(
      .CFG(CFG)
  ) u_adapter (
      .clk           (lclk),
      .rst_n         (l_rst_sync_n),
      .fdi           (u_fdi),
      .rdi           (u_rdi),
      .sb_linkmgmt   (u_sb_linkmgmt),
      .link          (u_link),
      .link_ctrl     (ctrl.link),
      .adapter_ctrl  (ctrl.adapter),
      .resend_timeout(ctrl.ltsm.resend_timeout),
      .resend_limit  (ctrl.ltsm.resend_limit),
      .phy_partner   (ltsm_status.partner),
      .phy_attempt   (ltsm_status.attempt),
      .adapter_status(adapter_status),
      .adapter_events(adapter_events),
      .err_report    (adapter_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Logical PHY
  // ---------------------------------------------------------------------------------------------

  // Margin sweeps and link health: register block to the logical PHY and back
  dnb_margin_pkg::margin_ctrl_t   margin_ctrl;
  dnb_margin_pkg::margin_status_t margin_status;
  dnb_margin_pkg::margin_events_t margin_events;

  dnb_phy_tx #(
      .CFG(CFG)
  ) u_phy_tx (
      .clk           (lclk),
      .rst_n         (l_rst_sync_n),
      .rdi           (u_rdi),
      .ctrl          (u_phy_ctrl),
      .afe_tx_data   (lb_tx_data),
      .afe_tx_valid  (lb_tx_valid),
      .afe_tx_track  (lb_tx_track),
      .afe_tx_strobe (afe_tx_strobe),
      .afe_tx_lane_en(afe_tx_lane_en),
      .idle_prbs     (margin_ctrl.tx_prbs)
  );

  assign afe_tx_data  = lb_tx_data;
  assign afe_tx_valid = lb_tx_valid;
  assign afe_tx_track = lb_tx_track;

  dnb_phy_rx #(
      .CFG(CFG)
  ) u_phy_rx (
      .clk              (lclk),
      .rst_n            (l_rst_sync_n),
      .rdi              (u_rdi),
      .ctrl             (u_phy_ctrl),
      .afe_rx_data      (afe_rx_data),
      .afe_rx_valid     (afe_rx_valid),
      .afe_rx_track     (afe_rx_track),
      .afe_rx_strobe    (afe_rx_strobe),
      .afe_rx_clk_lock  (afe_rx_clk_lock),
      .afe_rx_lane_en   (afe_rx_lane_en),
      .loopback         (ctrl.link.loopback),
      .lb_tx_data       (lb_tx_data),
      .lb_tx_valid      (lb_tx_valid),
      .lb_tx_track      (lb_tx_track),
      .lb_tx_strobe     (afe_tx_strobe),
      .lane_ctrl        (ctrl.lane),
      .lane_err_count   (lane_err_count),
      .evt_framing_error(phy_rx_framing_error),
      .err_report       (phy_rx_err),
      .margin_ctrl      (margin_ctrl),
      .margin_status    (margin_status),
      .margin_events    (margin_events),
      .afe_rx_phase_ofs (afe_rx_phase_ofs),
      .afe_rx_vref_ofs  (afe_rx_vref_ofs)
  );

  // ---------------------------------------------------------------------------------------------
  // Link training state machine
  // ---------------------------------------------------------------------------------------------
  dnb_ltsm #(
      .CFG(CFG)
  ) u_ltsm (
      .clk               (lclk),
      .rst_n             (l_rst_sync_n),
      .phy               (u_phy_ctrl),
      .rdi               (u_rdi),
      .sb_train          (u_sb_train),
      .sb_rx_locked      (sb_rx_locked),
      .sb_tx_align_done  (sb_tx_align_done),
      .sb_msg_module     (sb_msg_module),
      .sb_partner_restart(sb_partner_restart),
      .sbinit_active     (sbinit_active),
      .sb_module_up      (sb_module_up),
      .sb_up             (sb_up),
      .afe_rate          (ltsm_rate),
      .afe_pll_relock_req(afe_pll_relock_req),
      .afe_pll_lock      (afe_pll_lock),
      .afe_tx_eq_preset  (afe_tx_eq_preset),
      .afe_rx_eq_preset  (afe_rx_eq_preset),
      .afe_mb_power      (afe_mb_power),
      .link_ctrl         (ctrl.link),
      .ltsm_ctrl         (ctrl.ltsm),
      .eq_ctrl           (ctrl.eq),
      .phy_status        (ltsm_status),
      .phy_events        (ltsm_events),
      .err_report        (ltsm_err)
  );

  assign afe_rate = ltsm_rate;

  // ---------------------------------------------------------------------------------------------
  // Sideband controller
  // ---------------------------------------------------------------------------------------------
  dnb_sideband #(
      .CFG(CFG)
  ) u_sideband (
      .sbclk             (sbclk),
      .sb_rst_n          (sb_rst_sync_n),
      .sbx_rst_n         (sbx_rst_n),
      .afe_sb_tx_data    (afe_sb_tx_data),
      .afe_sb_rx_data    (afe_sb_rx_data),
      .clk               (lclk),
      .rst_n             (l_rst_sync_n),
      .lx_rst_n          (lsbx_rst_n),
      .sb_train          (u_sb_train),
      .sb_linkmgmt       (u_sb_linkmgmt),
      .sbinit_active     (sbinit_active),
      .sb_module_up      (sb_module_up),
      .sb_up             (sb_up),
      .sb_rx_locked      (sb_rx_locked),
      .sb_tx_align_done  (sb_tx_align_done),
      .sb_rx_pkt_seen    (unused_sb_rx_pkt_seen),
      .sb_msg_module     (sb_msg_module),
      .sb_partner_restart(sb_partner_restart),
      .loopback          (ctrl.link.loopback),
      .sb_ctrl           (ctrl.sb),
      .reg_host          (u_reg_remote),
      .mbox_go           (mbox_go),
      .mbox_req          (mbox_req),
      .mbox_done         (mbox_done),
      .mbox_rsp          (mbox_rsp),
      .sb_events         (sb_events),
      .err_report        (sb_err)
  );

  // ---------------------------------------------------------------------------------------------
  // Register block: status, events and error reports of the units
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_status
    status.phy = ltsm_status;
    status.phy.lane_err_count = lane_err_count;
    status.adapter = adapter_status;
  end

  // Events that two units raise for one counter are merged without losing coincident pulses.
  dnb_event_merge u_merge_framing (
      .clk    (lclk),
      .rst_n  (l_rst_sync_n),
      .evt_in ({ltsm_events.framing_error, phy_rx_framing_error}),
      .evt_out(framing_error)
  );

  dnb_event_merge u_merge_msg_error (
      .clk    (lclk),
      .rst_n  (l_rst_sync_n),
      .evt_in ({unpack_msg_error, rxb_msg_error}),
      .evt_out(msg_error)
  );

  dnb_event_merge u_merge_credit_error (
      .clk    (lclk),
      .rst_n  (l_rst_sync_n),
      .evt_in ({txb_credit_error, rxb_credit_error}),
      .evt_out(credit_error)
  );

  always_comb begin : p_events
    events.adapter = adapter_events;
    events.phy = ltsm_events;
    events.phy.framing_error = framing_error;
    events.sb = sb_events;
    events.proto.id_drop = unpack_id_drop;
    events.proto.msg_error = msg_error;
    events.proto.credit_error = credit_error;
    events.proto.slverr_wr = rxb_slverr_wr;
    events.proto.slverr_rd = rxb_slverr_rd;
    events.proto.axi_rule_error = txb_axi_rule_error;
    events.proto.stream_drop = txb_stream_drop;
  end

  // Two units share the PHY and the protocol error sources. When both units of a source report
  // in the same cycle, the LTSM's (or the TX bridge's) report is the one the register block can
  // capture, and err_coincident tells it of the other, which then counts as a further error; the
  // further errors that both reports carry (more, 0 when not valid) are added.
  always_comb begin : p_err_reports
    err_reports[dnb_reg_pkg::ERR_SRC_ADAPTER] = adapter_err;
    err_reports[dnb_reg_pkg::ERR_SRC_PHY] = ltsm_err.valid ? ltsm_err : phy_rx_err;
    err_reports[dnb_reg_pkg::ERR_SRC_PHY].more =
        dnb_reg_pkg::err_more_add(ltsm_err.more, phy_rx_err.more, 1'b0);
    err_reports[dnb_reg_pkg::ERR_SRC_SIDEBAND] = sb_err;
    err_reports[dnb_reg_pkg::ERR_SRC_PROTOCOL] = txb_err.valid ? txb_err : rxb_err;
    err_reports[dnb_reg_pkg::ERR_SRC_PROTOCOL].more =
        dnb_reg_pkg::err_more_add(txb_err.more, rxb_err.more, 1'b0);
    err_coincident = '0;
    err_coincident[dnb_reg_pkg::ERR_SRC_PHY] = ltsm_err.valid && phy_rx_err.valid;
    err_coincident[dnb_reg_pkg::ERR_SRC_PROTOCOL] = txb_err.valid && rxb_err.valid;
  end

  dnb_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk          (pclk),
      .p_rst_n       (p_rst_sync_n),
      .px_rst_n      (px_rst_n),
      .apb_psel      (apb_psel),
      .apb_penable   (apb_penable),
      .apb_pwrite    (apb_pwrite),
      .apb_paddr     (apb_paddr),
      .apb_pwdata    (apb_pwdata),
      .apb_pstrb     (apb_pstrb),
      .apb_pprot     (apb_pprot),
      .apb_pready    (apb_pready),
      .apb_prdata    (apb_prdata),
      .apb_pslverr   (apb_pslverr),
      .irq           (irq),
      .clk           (lclk),
      .rst_n         (l_rst_sync_n),
      .lx_rst_n      (lpx_rst_n),
      .remote        (u_reg_remote),
      .ctrl          (ctrl),
      .status        (status),
      .events        (events),
      .err_reports   (err_reports),
      .err_coincident(err_coincident),
      .mbox_go       (mbox_go),
      .mbox_req      (mbox_req),
      .mbox_done     (mbox_done),
      .mbox_rsp      (mbox_rsp),
      .margin_ctrl   (margin_ctrl),
      .margin_status (margin_status),
      .margin_events (margin_events)
  );

endmodule
