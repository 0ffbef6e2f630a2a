// dnb_rx_bridge: protocol RX bridge (top of rtl/rx_bridge).
//
// Function: lclk: the unpacker's messages go by kind into six pool-sized ingress buffers (two
//   writes per cycle, bypass when empty), which drain into one dnb_fifo_async per kind (depth
//   CFG.xing_depth, epoch in each entry) and free their credits into credit-return messages.
//   aclk: the completer side issues the partner's AW, W (behind their AW, zero strobes to finish
//   bursts at a link loss) and AR on m_axi with the tag as ID and keeps the issue tables that
//   discard responses of ended epochs; the requester side stores B messages in the B table and
//   R beats in the read reorder buffer and returns B and R on s_axi in per-ID order (tracker of
//   the TX bridge, dnb_tracker_if), with SLVERR for local and failed requests; stream messages
//   go to m_axis. Entries of an ended epoch are dropped at every queue head. The aclk view of
//   the link returns to lclk with the aclk events (X8), and lclk drains only in an epoch that
//   aclk has seen.
// Latency (empty buffers): unpacker delivery to the crossing queue write in the same lclk cycle
//   (bypass); crossing 3 to 4 aclk cycles; 1 aclk cycle to m_axi AW/W/AR and m_axis valid; B 3
//   cycles after its queue head, R 2 cycles after the beat is in the reorder buffer.
// Handshakes: AXI4 and AXI4-Stream valid/ready, every valid output from a register;
//   dnb_msg_rx_if without backpressure; dnb_msg_if toward the packer.
// Resets: a_rst_n and l_rst_n for each domain's logic; ax_rst_n and lx_rst_n (the crossing
//   resets) for every crossing cell. The TX bridge drives link.proto_down_req.
module dnb_rx_bridge #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // aclk domain: clock, domain reset, crossing reset
    input  logic                                                           aclk,
    input  logic                                                           a_rst_n,
    input  logic                                                           ax_rst_n,
    // AXI4 manager AW channel (the partner's write requests; ID = the partner's tag)
    output logic                                                           m_axi_awvalid,
    input  logic                                                           m_axi_awready,
    output logic                     [          dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_awid,
    output logic                     [                 CFG.axi_addr_w-1:0] m_axi_awaddr,
    output logic                     [                                7:0] m_axi_awlen,
    output logic                     [                                2:0] m_axi_awsize,
    output logic                     [                                1:0] m_axi_awburst,
    output logic                                                           m_axi_awlock,
    output logic                     [                                3:0] m_axi_awcache,
    output logic                     [                                2:0] m_axi_awprot,
    output logic                     [                                3:0] m_axi_awqos,
    output logic                     [                                3:0] m_axi_awregion,
    output logic                     [                 CFG.axi_user_w-1:0] m_axi_awuser,
    // AXI4 manager W channel
    output logic                                                           m_axi_wvalid,
    input  logic                                                           m_axi_wready,
    output logic                     [                 CFG.axi_data_w-1:0] m_axi_wdata,
    output logic                     [               CFG.axi_data_w/8-1:0] m_axi_wstrb,
    output logic                                                           m_axi_wlast,
    output logic                     [                 CFG.axi_user_w-1:0] m_axi_wuser,
    // AXI4 manager AR channel (the partner's read requests; ID = the partner's tag)
    output logic                                                           m_axi_arvalid,
    input  logic                                                           m_axi_arready,
    output logic                     [          dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_arid,
    output logic                     [                 CFG.axi_addr_w-1:0] m_axi_araddr,
    output logic                     [                                7:0] m_axi_arlen,
    output logic                     [                                2:0] m_axi_arsize,
    output logic                     [                                1:0] m_axi_arburst,
    output logic                                                           m_axi_arlock,
    output logic                     [                                3:0] m_axi_arcache,
    output logic                     [                                2:0] m_axi_arprot,
    output logic                     [                                3:0] m_axi_arqos,
    output logic                     [                                3:0] m_axi_arregion,
    output logic                     [                 CFG.axi_user_w-1:0] m_axi_aruser,
    // AXI4 subordinate B channel (responses to this die's writes)
    output logic                                                           s_axi_bvalid,
    input  logic                                                           s_axi_bready,
    output logic                     [                   CFG.axi_id_w-1:0] s_axi_bid,
    output logic                     [                                1:0] s_axi_bresp,
    output logic                     [                 CFG.axi_user_w-1:0] s_axi_buser,
    // AXI4 subordinate R channel (responses to this die's reads)
    output logic                                                           s_axi_rvalid,
    input  logic                                                           s_axi_rready,
    output logic                     [                   CFG.axi_id_w-1:0] s_axi_rid,
    output logic                     [                 CFG.axi_data_w-1:0] s_axi_rdata,
    output logic                     [                                1:0] s_axi_rresp,
    output logic                                                           s_axi_rlast,
    output logic                     [                 CFG.axi_user_w-1:0] s_axi_ruser,
    // AXI4-Stream output
    output logic                                                           m_axis_tvalid,
    input  logic                                                           m_axis_tready,
    output logic                     [                 CFG.axi_data_w-1:0] m_axis_tdata,
    output logic                     [               CFG.axi_data_w/8-1:0] m_axis_tstrb,
    output logic                     [               CFG.axi_data_w/8-1:0] m_axis_tkeep,
    output logic                                                           m_axis_tlast,
    output logic                     [                  CFG.axis_id_w-1:0] m_axis_tid,
    output logic                     [                CFG.axis_dest_w-1:0] m_axis_tdest,
    output logic                     [                CFG.axis_user_w-1:0] m_axis_tuser,
    // Tracker from the TX bridge (aclk)
           dnb_tracker_if.rx                                               trk,
    // lclk domain: clock, domain reset, crossing reset
    input  logic                                                           lclk,
    input  logic                                                           l_rst_n,
    input  logic                                                           lx_rst_n,
    // Messages from the flit unpacker
           dnb_msg_rx_if.dst                                               req_rx,
           dnb_msg_rx_if.dst                                               rsp_rx,
           dnb_msg_rx_if.dst                                               strm_rx,
    // Credit-return messages toward the packer
           dnb_msg_if.src                                                  cred_msg,
    // Link status from the adapter LSM
           dnb_link_if.proto_in                                            link,
    // Control values (register block)
    input  logic                     [           dnb_reg_pkg::TIMER_W-1:0] credit_timer,
    input  logic                     [           dnb_reg_pkg::LIMIT_W-1:0] credit_threshold,
    // The partner's protocol data width from training (context of ERR_WIDTH_MISMATCH)
    input  logic                     [dnb_reg_pkg::AXI_DATA_W_FIELD_W-1:0] partner_axi_data_w,
    // Events (one-cycle pulses) and error report toward the register block (lclk)
    output logic                                                           evt_msg_error,
    output logic                                                           evt_credit_error,
    output logic                                                           evt_slverr_wr,
    output logic                                                           evt_slverr_rd,
    output dnb_reg_pkg::err_report_t                                       err_report
);

  localparam int FIFO_DEPTH = CFG.xing_depth;
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int AX_Q_W = EW + dnb_rx_pkg::AX_ENTRY_W;
  localparam int W_Q_W = EW + dnb_rx_pkg::w_entry_w(CFG.axi_data_w);
  localparam int B_Q_W = EW + dnb_rx_pkg::B_ENTRY_W;
  localparam int R_Q_W = EW + dnb_rx_pkg::r_entry_w(CFG.axi_data_w);
  localparam int S_Q_W = EW + dnb_rx_pkg::s_entry_w(CFG.axi_data_w);
  localparam int WR_TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int RD_TAG_W = dnb_pkg::clog2_min1(CFG.rd_tags);
  localparam int SLOT_DW = CFG.axi_data_w + 2 + CFG.axi_user_w;
  localparam int MORE_W = dnb_reg_pkg::ERR_MORE_W;
  localparam int MSG_CTX_W = dnb_rx_pkg::MSG_CTX_W;

  // Elaboration checks of the fields this unit relies on
  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_rx_bridge: illegal configuration record (dnb_pkg::cfg_error)");
  end
  if (CFG.wr_tags > (1 << dnb_pkg::TAG_FIELD_W) ||
      CFG.rd_tags > (1 << dnb_pkg::TAG_FIELD_W)) begin : g_bad_tags
    $error("dnb_rx_bridge: more tags than the message tag field holds");
  end
  if (CFG.rob_beats > 256) begin : g_bad_rob
    $error("dnb_rx_bridge: rob_beats above the longest AXI4 burst");
  end
  if (CFG.axi_addr_w < dnb_rx_pkg::CONV_ADDR_W) begin : g_bad_addr
    $error("dnb_rx_bridge: address narrower than the conversion's beat offset");
  end
  if (EW != dnb_tx_pkg::EPOCH_W || dnb_rx_pkg::TAG_W != dnb_tx_pkg::MGR_TAG_W) begin : g_bad_pkg
    $error("dnb_rx_bridge: epoch or manager tag width differs between the bridge packages");
  end

  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Crossing queues: write side (lclk) and read side (aclk)
  logic                                                                        aw_wr_valid;
  logic                                                                        aw_wr_ready;
  logic                   [            AX_Q_W-1:0]                             aw_wr_data;
  logic                                                                        w_wr_valid;
  logic                                                                        w_wr_ready;
  logic                   [             W_Q_W-1:0]                             w_wr_data;
  logic                                                                        ar_wr_valid;
  logic                                                                        ar_wr_ready;
  logic                   [            AX_Q_W-1:0]                             ar_wr_data;
  logic                                                                        b_wr_valid;
  logic                                                                        b_wr_ready;
  logic                   [             B_Q_W-1:0]                             b_wr_data;
  logic                                                                        r_wr_valid;
  logic                                                                        r_wr_ready;
  logic                   [             R_Q_W-1:0]                             r_wr_data;
  logic                                                                        s_wr_valid;
  logic                                                                        s_wr_ready;
  logic                   [             S_Q_W-1:0]                             s_wr_data;
  logic                                                                        aw_rd_valid;
  logic                                                                        aw_rd_ready;
  logic                   [            AX_Q_W-1:0]                             aw_rd_data;
  logic                                                                        w_rd_valid;
  logic                                                                        w_rd_ready;
  logic                   [             W_Q_W-1:0]                             w_rd_data;
  logic                                                                        ar_rd_valid;
  logic                                                                        ar_rd_ready;
  logic                   [            AX_Q_W-1:0]                             ar_rd_data;
  logic                                                                        b_rd_valid;
  logic                                                                        b_rd_ready;
  logic                   [             B_Q_W-1:0]                             b_rd_data;
  logic                                                                        r_rd_valid;
  logic                                                                        r_rd_ready;
  logic                   [             R_Q_W-1:0]                             r_rd_data;
  logic                                                                        s_rd_valid;
  logic                                                                        s_rd_ready;
  logic                   [             S_Q_W-1:0]                             s_rd_data;

  // lclk half
  logic                                                                        l_drain_ok;
  logic                   [                   2:0]                             l_msg_errors;
  logic                   [                   2:0]                             l_credit_errors;
  logic                                                                        l_report_valid;
  dnb_reg_pkg::err_code_e                                                      l_report_code;
  logic                   [         MSG_CTX_W-1:0]                             l_report_context;
  logic                   [            MORE_W-1:0]                             l_report_more;
  logic                   [dnb_pkg::NUM_POOLS-1:0][       dnb_pkg::CREDIT_W:0] l_occupancy;
  logic                   [dnb_pkg::NUM_POOLS-1:0]                             l_overflow;
  logic                   [dnb_pkg::NUM_POOLS-1:0][     dnb_pkg::CREDIT_W-1:0] l_pending;

  // aclk: manager port
  logic                   [ dnb_rx_pkg::TAG_W-1:0]                             aw_head_tag;
  logic                   [ dnb_rx_pkg::TAG_W-1:0]                             ar_head_tag;
  logic                                                                        aw_side_ready;
  logic                                                                        aw_fire;
  logic                                                                        aw_fire_old;
  logic                   [ dnb_rx_pkg::TAG_W-1:0]                             aw_fire_tag;
  logic                   [                   7:0]                             aw_fire_len;
  logic                                                                        ar_fire;
  logic                                                                        ar_fire_old;
  logic                   [ dnb_rx_pkg::TAG_W-1:0]                             ar_fire_tag;
  logic                   [                   7:0]                             ar_fire_len;
  logic                   [       CFG.wr_tags-1:0]                             wr_stale;
  logic                   [       CFG.rd_tags-1:0]                             rd_stale;

  // aclk: requester side
  logic                   [       CFG.wr_tags-1:0]                             b_arrived;
  logic                                                                        b_slverr;
  logic                                                                        b_msg_error;
  logic                   [         MSG_CTX_W-1:0]                             b_msg_context;
  logic                   [       CFG.rd_tags-1:0]                             rob_has_beat;
  logic                   [       CFG.rd_tags-1:0]                             rob_reserved;
  logic                                                                        rob_deq_valid;
  logic                   [          RD_TAG_W-1:0]                             rob_deq_tag;
  logic                   [       CFG.rd_tags-1:0]                             rob_deq_onehot;
  logic                                                                        rob_deq_load;
  logic                   [       CFG.rd_tags-1:0]                             rob_deq_load_onehot;
  logic                                                                        rob_rsv_release;
  logic                   [           SLOT_DW-1:0]                             rob_rdata;
  logic                                                                        rob_byp_valid;
  logic                   [          RD_TAG_W-1:0]                             rob_byp_tag;
  logic                   [           SLOT_DW-1:0]                             rob_byp_data;
  logic                                                                        rob_bypass;
  logic                                                                        r_msg_error;
  logic                   [         MSG_CTX_W-1:0]                             r_msg_context;
  logic                                                                        r_slverr;
  // Data-width conversion: per read tag the ratio it was accepted with; per partner read tag
  // the m_axi read issued under it
  logic                   [       CFG.rd_tags-1:0][dnb_pkg::NARROW_LOG2_W-1:0] rd_ratio_q;
  dnb_tx_pkg::conv_mgr_t  [       CFG.rd_tags-1:0]                             mgr_rd_conv_q;
  logic                   [       CFG.rd_tags-1:0]                             rd_piece_last;
  logic                   [       CFG.wr_tags-1:0]                             lost_wr;
  logic                   [       CFG.rd_tags-1:0]                             lost_rd;

  // ---------------------------------------------------------------------------------------------
  // lclk half: demux, ingress buffers, credit release
  // ---------------------------------------------------------------------------------------------
  dnb_rx_lclk #(
      .CFG(CFG)
  ) u_lclk (
      .clk               (lclk),
      .rst_n             (l_rst_n),
      .x_rst_n           (lx_rst_n),
      .req_rx            (req_rx),
      .rsp_rx            (rsp_rx),
      .strm_rx           (strm_rx),
      .cred_msg          (cred_msg),
      .link              (link),
      .credit_timer      (credit_timer),
      .credit_threshold  (credit_threshold),
      .partner_axi_data_w(partner_axi_data_w),
      .drain_ok          (l_drain_ok),
      .aw_valid          (aw_wr_valid),
      .aw_ready          (aw_wr_ready),
      .aw_data           (aw_wr_data),
      .w_valid           (w_wr_valid),
      .w_ready           (w_wr_ready),
      .w_data            (w_wr_data),
      .ar_valid          (ar_wr_valid),
      .ar_ready          (ar_wr_ready),
      .ar_data           (ar_wr_data),
      .b_valid           (b_wr_valid),
      .b_ready           (b_wr_ready),
      .b_data            (b_wr_data),
      .r_valid           (r_wr_valid),
      .r_ready           (r_wr_ready),
      .r_data            (r_wr_data),
      .s_valid           (s_wr_valid),
      .s_ready           (s_wr_ready),
      .s_data            (s_wr_data),
      .msg_errors        (l_msg_errors),
      .credit_errors     (l_credit_errors),
      .report_valid      (l_report_valid),
      .report_code       (l_report_code),
      .report_context    (l_report_context),
      .report_more       (l_report_more),
      .occupancy         (l_occupancy),
      .overflow          (l_overflow),
      .pending           (l_pending)
  );

  // ---------------------------------------------------------------------------------------------
  // Crossings lclk -> aclk: one queue per message kind (X4, X5, X6), reset by the crossing resets
  // ---------------------------------------------------------------------------------------------
  dnb_fifo_async #(
      .WIDTH(AX_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_aw_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(aw_wr_valid),
      .wr_ready(aw_wr_ready),
      .wr_data (aw_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(aw_rd_valid),
      .rd_ready(aw_rd_ready),
      .rd_data (aw_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(W_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_w_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(w_wr_valid),
      .wr_ready(w_wr_ready),
      .wr_data (w_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(w_rd_valid),
      .rd_ready(w_rd_ready),
      .rd_data (w_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(AX_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ar_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(ar_wr_valid),
      .wr_ready(ar_wr_ready),
      .wr_data (ar_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(ar_rd_valid),
      .rd_ready(ar_rd_ready),
      .rd_data (ar_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(B_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_b_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(b_wr_valid),
      .wr_ready(b_wr_ready),
      .wr_data (b_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(b_rd_valid),
      .rd_ready(b_rd_ready),
      .rd_data (b_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(R_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_r_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(r_wr_valid),
      .wr_ready(r_wr_ready),
      .wr_data (r_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(r_rd_valid),
      .rd_ready(r_rd_ready),
      .rd_data (r_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(S_Q_W),
      .DEPTH(FIFO_DEPTH)
  ) u_s_cdc (
      .wr_clk  (lclk),
      .wr_rst_n(lx_rst_n),
      .wr_valid(s_wr_valid),
      .wr_ready(s_wr_ready),
      .wr_data (s_wr_data),
      .rd_clk  (aclk),
      .rd_rst_n(ax_rst_n),
      .rd_valid(s_rd_valid),
      .rd_ready(s_rd_ready),
      .rd_data (s_rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // aclk: completer side, the manager port
  // ---------------------------------------------------------------------------------------------
  dnb_rx_ax_issue #(
      .CFG(CFG)
  ) u_aw_issue (
      .clk       (aclk),
      .rst_n     (a_rst_n),
      .usable    (trk.link_usable),
      .epoch     (trk.epoch),
      .link_lost (trk.link_lost),
      .q_valid   (aw_rd_valid),
      .q_ready   (aw_rd_ready),
      .q_data    (aw_rd_data),
      .head_tag  (aw_head_tag),
      .head_stale(wr_stale[aw_head_tag[WR_TAG_W-1:0]]),
      .side_ready(aw_side_ready),
      .ax_valid  (m_axi_awvalid),
      .ax_ready  (m_axi_awready),
      .ax_id     (m_axi_awid),
      .ax_addr   (m_axi_awaddr),
      .ax_len    (m_axi_awlen),
      .ax_size   (m_axi_awsize),
      .ax_burst  (m_axi_awburst),
      .ax_lock   (m_axi_awlock),
      .ax_cache  (m_axi_awcache),
      .ax_prot   (m_axi_awprot),
      .ax_qos    (m_axi_awqos),
      .ax_region (m_axi_awregion),
      .ax_user   (m_axi_awuser),
      .fire      (aw_fire),
      .fire_old  (aw_fire_old),
      .fire_tag  (aw_fire_tag),
      .fire_len  (aw_fire_len)
  );

  dnb_rx_w_issue #(
      .CFG(CFG)
  ) u_w_issue (
      .clk          (aclk),
      .rst_n        (a_rst_n),
      .usable       (trk.link_usable),
      .epoch        (trk.epoch),
      .link_lost    (trk.link_lost),
      .aw_fire      (aw_fire),
      .aw_fire_old  (aw_fire_old),
      .aw_fire_len  (aw_fire_len),
      .aw_fire_size (m_axi_awsize),
      .aw_fire_burst(m_axi_awburst),
      .aw_fire_addr (m_axi_awaddr[dnb_rx_pkg::CONV_ADDR_W-1:0]),
      .aw_side_ready(aw_side_ready),
      .narrow_log2  (trk.narrow_log2),
      .q_valid      (w_rd_valid),
      .q_ready      (w_rd_ready),
      .q_data       (w_rd_data),
      .w_valid      (m_axi_wvalid),
      .w_ready      (m_axi_wready),
      .w_data       (m_axi_wdata),
      .w_strb       (m_axi_wstrb),
      .w_last       (m_axi_wlast),
      .w_user       (m_axi_wuser)
  );

  dnb_rx_ax_issue #(
      .CFG(CFG)
  ) u_ar_issue (
      .clk       (aclk),
      .rst_n     (a_rst_n),
      .usable    (trk.link_usable),
      .epoch     (trk.epoch),
      .link_lost (trk.link_lost),
      .q_valid   (ar_rd_valid),
      .q_ready   (ar_rd_ready),
      .q_data    (ar_rd_data),
      .head_tag  (ar_head_tag),
      .head_stale(rd_stale[ar_head_tag[RD_TAG_W-1:0]]),
      .side_ready(1'b1),
      .ax_valid  (m_axi_arvalid),
      .ax_ready  (m_axi_arready),
      .ax_id     (m_axi_arid),
      .ax_addr   (m_axi_araddr),
      .ax_len    (m_axi_arlen),
      .ax_size   (m_axi_arsize),
      .ax_burst  (m_axi_arburst),
      .ax_lock   (m_axi_arlock),
      .ax_cache  (m_axi_arcache),
      .ax_prot   (m_axi_arprot),
      .ax_qos    (m_axi_arqos),
      .ax_region (m_axi_arregion),
      .ax_user   (m_axi_aruser),
      .fire      (ar_fire),
      .fire_old  (ar_fire_old),
      .fire_tag  (ar_fire_tag),
      .fire_len  (ar_fire_len)
  );

  // Issue tables sized by the tag counts: the lclk half drops requests with larger tags.
  dnb_rx_issue_table #(
      .TAGS(CFG.wr_tags)
  ) u_wr_table (
      .clk        (aclk),
      .rst_n      (a_rst_n),
      .link_lost  (trk.link_lost),
      .issue_valid(aw_fire),
      .issue_tag  (aw_fire_tag),
      .issue_old  (aw_fire_old),
      .done_valid (trk.mgr_b_done),
      .done_tag   (trk.mgr_b_done_tag),
      .stale      (wr_stale)
  );

  dnb_rx_issue_table #(
      .TAGS(CFG.rd_tags)
  ) u_rd_table (
      .clk        (aclk),
      .rst_n      (a_rst_n),
      .link_lost  (trk.link_lost),
      .issue_valid(ar_fire),
      .issue_tag  (ar_fire_tag),
      .issue_old  (ar_fire_old),
      .done_valid (trk.mgr_r_done),
      .done_tag   (trk.mgr_r_done_tag),
      .stale      (rd_stale)
  );

  assign trk.mgr_wr_stale = wr_stale;
  assign trk.mgr_rd_stale = rd_stale;

  // ---------------------------------------------------------------------------------------------
  // aclk: requester side, B return
  // ---------------------------------------------------------------------------------------------
  dnb_rx_b_return #(
      .CFG(CFG)
  ) u_b_return (
      .clk              (aclk),
      .rst_n            (a_rst_n),
      .usable           (trk.link_usable),
      .epoch            (trk.epoch),
      .link_lost        (trk.link_lost),
      .q_valid          (b_rd_valid),
      .q_ready          (b_rd_ready),
      .q_data           (b_rd_data),
      .wr_busy          (trk.wr_busy),
      .wr_head          (trk.wr_head),
      .wr_local         (trk.wr_local),
      .wr_failed        (trk.wr_failed),
      .wr_data_done     (trk.wr_data_done),
      .wr_id            (trk.wr_id),
      .wr_piece_last    (trk.wr_piece_last),
      .wr_release_valid (trk.wr_release_valid),
      .wr_release_tag   (trk.wr_release_tag),
      .b_valid          (s_axi_bvalid),
      .b_ready          (s_axi_bready),
      .b_id             (s_axi_bid),
      .b_resp           (s_axi_bresp),
      .b_user           (s_axi_buser),
      .arrived          (b_arrived),
      .slverr_wr        (b_slverr),
      .msg_error        (b_msg_error),
      .msg_error_context(b_msg_context)
  );

  // ---------------------------------------------------------------------------------------------
  // aclk: requester side, read reorder buffer and R return
  // ---------------------------------------------------------------------------------------------
  dnb_rx_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk              (aclk),
      .rst_n            (a_rst_n),
      .usable           (trk.link_usable),
      .epoch            (trk.epoch),
      .link_lost        (trk.link_lost),
      .q_valid          (r_rd_valid),
      .q_ready          (r_rd_ready),
      .q_data           (r_rd_data),
      .rd_busy          (trk.rd_busy),
      .rd_local         (trk.rd_local),
      .rd_failed        (trk.rd_failed),
      .rd_len           (trk.rd_len),
      .rsv_valid        (trk.rsv_valid),
      .rsv_tag          (trk.rsv_tag),
      .rsv_slots        (trk.rsv_slots),
      .rob_free         (trk.rob_free),
      .release_valid    (trk.rd_release_valid),
      .release_tag      (trk.rd_release_tag),
      .has_beat         (rob_has_beat),
      .reserved         (rob_reserved),
      .deq_valid        (rob_deq_valid),
      .deq_tag          (rob_deq_tag),
      .deq_onehot       (rob_deq_onehot),
      .deq_load         (rob_deq_load),
      .deq_load_onehot  (rob_deq_load_onehot),
      .rsv_release      (rob_rsv_release),
      .rdata            (rob_rdata),
      .byp_valid        (rob_byp_valid),
      .byp_tag          (rob_byp_tag),
      .byp_data         (rob_byp_data),
      .bypass           (rob_bypass),
      .msg_error        (r_msg_error),
      .msg_error_context(r_msg_context)
  );

  dnb_rx_r_return #(
      .CFG(CFG)
  ) u_r_return (
      .clk             (aclk),
      .rst_n           (a_rst_n),
      .rd_head         (trk.rd_head),
      .rd_local        (trk.rd_local),
      .rd_failed       (trk.rd_failed),
      .rd_id           (trk.rd_id),
      .rd_len          (trk.rd_len),
      .rd_conv         (trk.rd_conv),
      .rd_ratio        (rd_ratio_q),
      .rd_release_valid(trk.rd_release_valid),
      .rd_release_tag  (trk.rd_release_tag),
      .has_beat        (rob_has_beat),
      .reserved        (rob_reserved),
      .deq_valid       (rob_deq_valid),
      .deq_tag         (rob_deq_tag),
      .deq_onehot      (rob_deq_onehot),
      .deq_load        (rob_deq_load),
      .deq_load_onehot (rob_deq_load_onehot),
      .rsv_release     (rob_rsv_release),
      .rdata           (rob_rdata),
      .byp_valid       (rob_byp_valid),
      .byp_tag         (rob_byp_tag),
      .byp_data        (rob_byp_data),
      .bypass          (rob_bypass),
      .r_valid         (s_axi_rvalid),
      .r_ready         (s_axi_rready),
      .r_id            (s_axi_rid),
      .r_data          (s_axi_rdata),
      .r_resp          (s_axi_rresp),
      .r_last          (s_axi_rlast),
      .r_user          (s_axi_ruser),
      .slverr_rd       (r_slverr)
  );

  // ---------------------------------------------------------------------------------------------
  // aclk: stream output
  // ---------------------------------------------------------------------------------------------
  dnb_rx_strm_out #(
      .CFG(CFG)
  ) u_strm_out (
      .clk        (aclk),
      .rst_n      (a_rst_n),
      .usable     (trk.link_usable),
      .epoch      (trk.epoch),
      .link_lost  (trk.link_lost),
      .narrow_log2(trk.narrow_log2),
      .q_valid    (s_rd_valid),
      .q_ready    (s_rd_ready),
      .q_data     (s_rd_data),
      .t_valid    (m_axis_tvalid),
      .t_ready    (m_axis_tready),
      .t_data     (m_axis_tdata),
      .t_strb     (m_axis_tstrb),
      .t_keep     (m_axis_tkeep),
      .t_last     (m_axis_tlast),
      .t_id       (m_axis_tid),
      .t_dest     (m_axis_tdest),
      .t_user     (m_axis_tuser)
  );

  // ---------------------------------------------------------------------------------------------
  // Events toward lclk (X8, RX part) and the aclk view back to the lclk drain
  // ---------------------------------------------------------------------------------------------
  // Requests that fail at a link loss: outstanding, forwarded, not failed yet; a write whose B
  // has arrived still returns that B and is not counted.
  always_comb begin
    // Originals are counted: a split request by its last piece.
    lost_wr = trk.wr_busy & ~trk.wr_local & ~trk.wr_failed & ~b_arrived & trk.wr_piece_last;
    lost_rd = trk.rd_busy & ~trk.rd_local & ~trk.rd_failed & rd_piece_last;
  end

  dnb_rx_evt_cdc #(
      .CFG(CFG)
  ) u_evt_cdc (
      .aclk            (aclk),
      .a_rst_n         (a_rst_n),
      .ax_rst_n        (ax_rst_n),
      .a_usable        (trk.link_usable),
      .a_epoch         (trk.epoch),
      .a_link_lost     (trk.link_lost),
      .a_lost_wr       (lost_wr),
      .a_lost_rd       (lost_rd),
      .a_msg_error     ({1'b0, r_msg_error, b_msg_error}),
      .a_msg_context   ({MSG_CTX_W'(0), r_msg_context, b_msg_context}),
      .a_slverr_wr     (b_slverr),
      .a_slverr_rd     (r_slverr),
      .lclk            (lclk),
      .l_rst_n         (l_rst_n),
      .lx_rst_n        (lx_rst_n),
      .l_epoch         (link.epoch),
      .drain_ok        (l_drain_ok),
      .l_msg_errors    (l_msg_errors),
      .l_credit_errors (l_credit_errors),
      .l_report_valid  (l_report_valid),
      .l_report_code   (l_report_code),
      .l_report_context(l_report_context),
      .l_report_more   (l_report_more),
      .evt_msg_error   (evt_msg_error),
      .evt_credit_error(evt_credit_error),
      .evt_slverr_wr   (evt_slverr_wr),
      .evt_slverr_rd   (evt_slverr_rd),
      .err_report      (err_report)
  );

  // ---------------------------------------------------------------------------------------------
  // Tracker events not needed here: readiness is picked from the status vectors, which show
  // every allocation, promotion and data-done event. The AR handshake length is the tracker's
  // rd_len. Occupancy, overflow and pending counts are for the bound checker.
  // ---------------------------------------------------------------------------------------------
  (* maybe_unused *) logic unused_trk;
  assign unused_trk = trk.wr_alloc_valid ^ (^trk.wr_alloc_tag) ^ trk.wr_promote_valid ^
      (^trk.wr_promote_tag) ^ trk.wr_done_valid ^ (^trk.wr_done_tag) ^ trk.rd_promote_valid ^
      (^trk.rd_promote_tag) ^ (^ar_fire_len) ^ (^l_occupancy) ^ (^l_overflow) ^ (^l_pending) ^
      link.credits_load ^ (^link.partner_pools) ^ (^link.flit_fmt) ^ link.raw_mode ^
      link.partner_stack_id;

  // Head tags above the tag counts never reach the manager port (the lclk half drops them), so
  // only the tag number's low bits index the issue tables.
  (* maybe_unused *) logic unused_head_tags;
  assign unused_head_tags = (^aw_head_tag) ^ (^ar_head_tag);

  // ---------------------------------------------------------------------------------------------
  // Data-width conversion records
  // ---------------------------------------------------------------------------------------------
  // Requester side: the ratio a read tag was accepted (and split) with, captured at its
  // allocation, so that its R beats are packed by the same ratio even when they are answered
  // after a link loss that changed the aclk copy.
  always_ff @(posedge aclk) begin
    for (int t = 0; t < CFG.rd_tags; t++) begin
      if (trk.rd_alloc_valid && (int'(trk.rd_alloc_tag) == t)) begin
        rd_ratio_q[t] <= trk.narrow_log2;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < CFG.rd_tags; t++) begin
      rd_piece_last[t] = (rd_ratio_q[t] == '0) || trk.rd_conv[t].piece_last;
    end
  end

  // Completer side: the m_axi read issued under each partner tag, written at its AR handshake,
  // so that the TX bridge compacts its R beats (the tag's R beats cannot return before it).
  always_ff @(posedge aclk) begin
    for (int t = 0; t < CFG.rd_tags; t++) begin
      if (ar_fire && (int'(ar_fire_tag) == t)) begin
        mgr_rd_conv_q[t].len     <= m_axi_arlen;
        mgr_rd_conv_q[t].size    <= m_axi_arsize;
        mgr_rd_conv_q[t].burst   <= m_axi_arburst;
        mgr_rd_conv_q[t].addr_lo <= m_axi_araddr[dnb_rx_pkg::CONV_ADDR_W-1:0];
      end
    end
  end

  assign trk.mgr_rd_conv = mgr_rd_conv_q;

endmodule
