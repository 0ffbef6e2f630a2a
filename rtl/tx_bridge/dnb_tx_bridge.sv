// dnb_tx_bridge: protocol TX bridge (top of rtl/tx_bridge).
//
// Function: aclk: s_axi AW/AR acceptance with tag allocation and AXI rule checks, W intake through
//   the write-data buffer, m_axi B/R intake (responses to the partner's requests) and s_axis
//   intake; each builds its messages (AW 2 units, W 1+D(+S), AR 2, B 1, R 1+D, stream 1+D(+S)(+S))
//   and writes them with the aclk epoch into one dnb_fifo_async per kind (depth CFG.xing_depth).
//   lclk: drops heads of an ended epoch, checks and consumes credits (six dnb_credit_counter),
//   merges AW, W and AR into REQ (W only behind its AW) and B and R into RSP, and offers one
//   message per class per cycle to the packer. The tracker (dnb_tracker_if) gives the RX bridge
//   per-tag status and per-ID order; the link status crosses to aclk by handshake (X7), the aclk
//   events back to lclk (X8). Toward a narrower partner (data-width conversion, chapter "Protocol
//   layer") AW and AR pass a converter (dnb_tx_wconv_ax) that splits wide requests into pieces of
//   the partner's width, W beats and m_axi R beats are compacted to the partner's width, and
//   W, R and stream messages have the narrow length; at ratio 1 every converter is bypassed by a
//   multiplexer, with no added cycle.
// Latency (empty buffers, ratio 1): s_axis or W handshake to queue write 1 aclk edge (W: 2
//   through the buffer bypass, AR: 2 through the register slice); crossing 3 to 4 lclk cycles to
//   the head; 1 lclk cycle to the packer input. Converted AW and AR: one aclk edge more.
// Handshakes: AXI4 and AXI4-Stream valid/ready; every ready output is a function of registers
//   (AR passes a register slice first, so the reorder reservation and the rule check of a read
//   act on a registered request); dnb_msg_if toward the packer.
// Resets: a_rst_n and l_rst_n for each domain's logic; ax_rst_n and lx_rst_n, the crossing resets
//   (both domains' reset inputs ANDed and synchronized into aclk and lclk), for every crossing.
//   link_down.proto_down_req asks the LSM to take the link down while the crossing reset is on.
module dnb_tx_bridge #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // aclk domain: clock, domain reset, crossing reset
    input  logic                                                 aclk,
    input  logic                                                 a_rst_n,
    input  logic                                                 ax_rst_n,
    // AXI4 subordinate AW channel (outbound write requests)
    input  logic                                                 s_axi_awvalid,
    output logic                                                 s_axi_awready,
    input  logic                     [         CFG.axi_id_w-1:0] s_axi_awid,
    input  logic                     [       CFG.axi_addr_w-1:0] s_axi_awaddr,
    input  logic                     [                      7:0] s_axi_awlen,
    input  logic                     [                      2:0] s_axi_awsize,
    input  logic                     [                      1:0] s_axi_awburst,
    input  logic                                                 s_axi_awlock,
    input  logic                     [                      3:0] s_axi_awcache,
    input  logic                     [                      2:0] s_axi_awprot,
    input  logic                     [                      3:0] s_axi_awqos,
    input  logic                     [                      3:0] s_axi_awregion,
    input  logic                     [       CFG.axi_user_w-1:0] s_axi_awuser,
    // AXI4 subordinate W channel
    input  logic                                                 s_axi_wvalid,
    output logic                                                 s_axi_wready,
    input  logic                     [       CFG.axi_data_w-1:0] s_axi_wdata,
    input  logic                     [     CFG.axi_data_w/8-1:0] s_axi_wstrb,
    input  logic                                                 s_axi_wlast,
    input  logic                     [       CFG.axi_user_w-1:0] s_axi_wuser,
    // AXI4 subordinate AR channel (outbound read requests)
    input  logic                                                 s_axi_arvalid,
    output logic                                                 s_axi_arready,
    input  logic                     [         CFG.axi_id_w-1:0] s_axi_arid,
    input  logic                     [       CFG.axi_addr_w-1:0] s_axi_araddr,
    input  logic                     [                      7:0] s_axi_arlen,
    input  logic                     [                      2:0] s_axi_arsize,
    input  logic                     [                      1:0] s_axi_arburst,
    input  logic                                                 s_axi_arlock,
    input  logic                     [                      3:0] s_axi_arcache,
    input  logic                     [                      2:0] s_axi_arprot,
    input  logic                     [                      3:0] s_axi_arqos,
    input  logic                     [                      3:0] s_axi_arregion,
    input  logic                     [       CFG.axi_user_w-1:0] s_axi_aruser,
    // AXI4-Stream input
    input  logic                                                 s_axis_tvalid,
    output logic                                                 s_axis_tready,
    input  logic                     [       CFG.axi_data_w-1:0] s_axis_tdata,
    input  logic                     [     CFG.axi_data_w/8-1:0] s_axis_tstrb,
    input  logic                     [     CFG.axi_data_w/8-1:0] s_axis_tkeep,
    input  logic                                                 s_axis_tlast,
    input  logic                     [        CFG.axis_id_w-1:0] s_axis_tid,
    input  logic                     [      CFG.axis_dest_w-1:0] s_axis_tdest,
    input  logic                     [      CFG.axis_user_w-1:0] s_axis_tuser,
    // AXI4 manager B channel (responses to the partner's writes; ID = the partner's tag)
    input  logic                                                 m_axi_bvalid,
    output logic                                                 m_axi_bready,
    input  logic                     [dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_bid,
    input  logic                     [                      1:0] m_axi_bresp,
    input  logic                     [       CFG.axi_user_w-1:0] m_axi_buser,
    // AXI4 manager R channel (responses to the partner's reads; ID = the partner's tag)
    input  logic                                                 m_axi_rvalid,
    output logic                                                 m_axi_rready,
    input  logic                     [dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_rid,
    input  logic                     [       CFG.axi_data_w-1:0] m_axi_rdata,
    input  logic                     [                      1:0] m_axi_rresp,
    input  logic                                                 m_axi_rlast,
    input  logic                     [       CFG.axi_user_w-1:0] m_axi_ruser,
    // Tracker toward the RX bridge (aclk)
           dnb_tracker_if.tx                                     trk,
    // lclk domain: clock, domain reset, crossing reset
    input  logic                                                 lclk,
    input  logic                                                 l_rst_n,
    input  logic                                                 lx_rst_n,
    // Class message streams toward the flit packer
           dnb_msg_if.src                                        req_msg,
           dnb_msg_if.src                                        rsp_msg,
           dnb_msg_if.src                                        strm_msg,
    // Credit returns from the flit unpacker
           dnb_credit_if.dst                                     credit_rx,
    // Link status from the adapter LSM, and the link-down request toward it
           dnb_link_if.proto_in                                  link,
           dnb_link_if.proto_down                                link_down,
    // Events (one-cycle pulses) and error report toward the register block (lclk)
    output logic                                                 evt_credit_error,
    output logic                                                 evt_axi_rule_error,
    output logic                                                 evt_stream_drop,
    output dnb_reg_pkg::err_report_t                             err_report
);

  localparam int WR_TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int RD_TAG_W = dnb_pkg::clog2_min1(CFG.rd_tags);
  localparam int FIFO_DEPTH = CFG.xing_depth;
  localparam int AX_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::AX_UNITS);
  localparam int W_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::w_units(CFG.axi_data_w));
  localparam int B_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::B_UNITS);
  localparam int R_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::r_units(CFG.axi_data_w));
  localparam int S_E_W = dnb_tx_pkg::entry_w(dnb_tx_pkg::s_units(CFG.axi_data_w));
  localparam int MORE_W = dnb_reg_pkg::ERR_MORE_W;

  // Elaboration checks of the fields this unit relies on
  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_tx_bridge: illegal configuration record (dnb_pkg::cfg_error)");
  end
  if (CFG.wr_tags > (1 << dnb_pkg::TAG_FIELD_W) ||
      CFG.rd_tags > (1 << dnb_pkg::TAG_FIELD_W)) begin : g_bad_tags
    $error("dnb_tx_bridge: more tags than the message tag field holds");
  end
  if (CFG.axi_id_w > 8 || CFG.axi_user_w > dnb_pkg::MSG_USER_W) begin : g_bad_axi_widths
    $error("dnb_tx_bridge: AXI ID or user wider than the message fields");
  end
  // A wider partner limits its tags toward this die to this pool (chapter "Protocol layer", DW15)
  if (CFG.pool_rsp_hdr > CFG.wr_tags || CFG.pool_rsp_hdr > CFG.rd_tags) begin : g_bad_rsp_pool
    $error("dnb_tx_bridge: pool_rsp_hdr must not exceed wr_tags or rd_tags");
  end

  // ---------------------------------------------------------------------------------------------
  // aclk signals
  // ---------------------------------------------------------------------------------------------
  logic                                                                a_run_q;
  logic                                                                a_usable;
  logic                 [   dnb_tx_pkg::EPOCH_W-1:0]                   a_epoch;
  logic                                                                a_link_lost;
  logic                                                                a_send_ok;
  // aclk copy of the ratio toward a narrower partner (also read by the stream intake)
  logic                 [dnb_pkg::NARROW_LOG2_W-1:0]                   a_narrow_log2;
  logic                 [     dnb_pkg::CREDIT_W-1:0]                   a_partner_tags;

  // AW and AR pieces from the width converters
  logic                                                                aw_p_valid;
  logic                                                                aw_p_ready;
  logic                 [          CFG.axi_id_w-1:0]                   aw_p_id;
  logic                 [        CFG.axi_addr_w-1:0]                   aw_p_addr;
  logic                 [                       7:0]                   aw_p_len;
  logic                 [                       2:0]                   aw_p_size;
  logic                 [                       1:0]                   aw_p_burst;
  logic                                                                aw_p_lock;
  logic                 [                       3:0]                   aw_p_cache;
  logic                 [                       2:0]                   aw_p_prot;
  logic                 [                       3:0]                   aw_p_qos;
  logic                 [                       3:0]                   aw_p_region;
  logic                 [        CFG.axi_user_w-1:0]                   aw_p_user;
  logic                                                                aw_p_last;
  logic                                                                aw_p_stale;
  dnb_tx_pkg::conv_w_t                                                 aw_p_wdesc;
  // The AW converter's read record is not used.
  dnb_tx_pkg::conv_rd_t                                                unused_aw_rd_conv;
  logic                                                                ar_p_valid;
  logic                                                                ar_p_ready;
  logic                 [          CFG.axi_id_w-1:0]                   ar_p_id;
  logic                 [        CFG.axi_addr_w-1:0]                   ar_p_addr;
  logic                 [                       7:0]                   ar_p_len;
  logic                 [                       2:0]                   ar_p_size;
  logic                 [                       1:0]                   ar_p_burst;
  logic                                                                ar_p_lock;
  logic                 [                       3:0]                   ar_p_cache;
  logic                 [                       2:0]                   ar_p_prot;
  logic                 [                       3:0]                   ar_p_qos;
  logic                 [                       3:0]                   ar_p_region;
  logic                 [        CFG.axi_user_w-1:0]                   ar_p_user;
  logic                                                                ar_p_stale;
  dnb_tx_pkg::conv_rd_t                                                ar_p_rd_conv;
  // The AR converter's W descriptor and piece-last flag (in its read record) are not used.
  dnb_tx_pkg::conv_w_t                                                 unused_ar_wdesc;
  logic                                                                unused_ar_last;

  logic                                                                wr_alloc_ready;
  logic                 [              WR_TAG_W-1:0]                   wr_alloc_tag;
  logic                                                                wr_alloc_valid;
  logic                                                                wr_alloc_local;
  logic                                                                wr_alloc_failed;
  logic                                                                rd_alloc_ready;
  logic                 [              RD_TAG_W-1:0]                   rd_alloc_tag;
  logic                                                                rd_alloc_valid;
  logic                                                                rd_alloc_local;
  logic                                                                rd_alloc_failed;
  logic                                                                rob_space_ok;
  logic                 [           CFG.wr_tags-1:0]                   wr_local;
  logic                 [           CFG.wr_tags-1:0]                   wr_failed;
  logic                 [           CFG.wr_tags-1:0][CFG.axi_id_w-1:0] wr_id;
  logic                                                                wiq_ready;
  logic                                                                wiq_valid;
  logic                                                                data_done_valid;
  logic                 [              WR_TAG_W-1:0]                   data_done_tag;
  logic                 [           CFG.wr_tags-1:0]                   mgr_wr_stale;
  logic                 [           CFG.rd_tags-1:0]                   mgr_rd_stale;
  logic                                                                mgr_b_done;
  logic                 [ dnb_tx_pkg::MGR_TAG_W-1:0]                   mgr_b_done_tag;
  logic                                                                mgr_r_done;
  logic                 [ dnb_tx_pkg::MGR_TAG_W-1:0]                   mgr_r_done_tag;

  logic                                                                aw_rule_valid;
  logic                 [dnb_tx_pkg::RULE_CTX_W-1:0]                   aw_rule_context;
  logic                                                                ar_rule_valid;
  logic                 [dnb_tx_pkg::RULE_CTX_W-1:0]                   ar_rule_context;
  logic                                                                w_rule_valid;
  logic                 [dnb_tx_pkg::RULE_CTX_W-1:0]                   w_rule_context;
  logic                                                                a_stream_drop;

  // AR register slice: the AR intake sees registered requests only
  typedef struct packed {
    logic [CFG.axi_id_w-1:0]   id;
    logic [CFG.axi_addr_w-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
    logic [3:0]                region;
    logic [CFG.axi_user_w-1:0] user;
  } ar_req_t;

  ar_req_t                              ar_in;
  ar_req_t                              ar_q;
  logic                                 ar_slice_in_valid;
  logic                                 ar_slice_in_ready;
  logic                                 ar_q_valid;
  logic                                 ar_q_ready;

  // Crossing queues: write side (aclk) and read side (lclk)
  logic                                 aw_wr_valid;
  logic                                 aw_wr_ready;
  logic    [                AX_E_W-1:0] aw_wr_data;
  logic                                 w_wr_valid;
  logic                                 w_wr_ready;
  logic    [                 W_E_W-1:0] w_wr_data;
  logic                                 ar_wr_valid;
  logic                                 ar_wr_ready;
  logic    [                AX_E_W-1:0] ar_wr_data;
  logic                                 b_wr_valid;
  logic                                 b_wr_ready;
  logic    [                 B_E_W-1:0] b_wr_data;
  logic                                 r_wr_valid;
  logic                                 r_wr_ready;
  logic    [                 R_E_W-1:0] r_wr_data;
  logic                                 s_wr_valid;
  logic                                 s_wr_ready;
  logic    [                 S_E_W-1:0] s_wr_data;
  logic                                 aw_rd_valid;
  logic                                 aw_rd_ready;
  logic    [                AX_E_W-1:0] aw_rd_data;
  logic                                 w_rd_valid;
  logic                                 w_rd_ready;
  logic    [                 W_E_W-1:0] w_rd_data;
  logic                                 ar_rd_valid;
  logic                                 ar_rd_ready;
  logic    [                AX_E_W-1:0] ar_rd_data;
  logic                                 b_rd_valid;
  logic                                 b_rd_ready;
  logic    [                 B_E_W-1:0] b_rd_data;
  logic                                 r_rd_valid;
  logic                                 r_rd_ready;
  logic    [                 R_E_W-1:0] r_rd_data;
  logic                                 s_rd_valid;
  logic                                 s_rd_ready;
  logic    [                 S_E_W-1:0] s_rd_data;

  // lclk signals
  logic                                 l_rule_report_valid;
  logic    [dnb_tx_pkg::RULE_CTX_W-1:0] l_rule_report_context;
  logic    [                MORE_W-1:0] l_rule_report_more;
  logic    [                       1:0] l_stream_drops;
  logic                                 proto_down_q;

  // ---------------------------------------------------------------------------------------------
  // aclk: ready outputs stay low while the domain is in reset
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      a_run_q <= 1'b0;
    end else begin
      a_run_q <= 1'b1;
    end
  end

  dnb_tx_link_view u_link_view (
      .lclk            (lclk),
      .lx_rst_n        (lx_rst_n),
      .l_link_up       (link.link_up),
      .l_width_mismatch(link.width_mismatch),
      .l_epoch         (link.epoch),
      .l_narrow_log2   (link.narrow_log2),
      .l_partner_tags  (link.partner_pools.rsp_hdr),
      .aclk            (aclk),
      .a_rst_n         (a_rst_n),
      .ax_rst_n        (ax_rst_n),
      .usable          (a_usable),
      .epoch           (a_epoch),
      .link_lost       (a_link_lost),
      .send_ok         (a_send_ok),
      .narrow_log2     (a_narrow_log2),
      .partner_tags    (a_partner_tags)
  );

  dnb_tx_tracker #(
      .CFG(CFG)
  ) u_tracker (
      .clk                (aclk),
      .rst_n              (a_rst_n),
      .usable             (a_usable),
      .epoch              (a_epoch),
      .link_lost          (a_link_lost),
      .narrow_log2        (a_narrow_log2),
      .partner_tags       (a_partner_tags),
      .wr_alloc_ready     (wr_alloc_ready),
      .wr_alloc_tag       (wr_alloc_tag),
      .wr_alloc_valid     (wr_alloc_valid),
      .wr_alloc_id        (aw_p_id),
      .wr_alloc_local     (wr_alloc_local),
      .wr_alloc_failed    (wr_alloc_failed),
      .wr_alloc_piece_last(aw_p_last),
      .wr_data_done_valid (data_done_valid),
      .wr_data_done_tag   (data_done_tag),
      .rd_alloc_ready     (rd_alloc_ready),
      .rd_alloc_tag       (rd_alloc_tag),
      .rd_alloc_valid     (rd_alloc_valid),
      .rd_alloc_id        (ar_p_id),
      .rd_alloc_len       (ar_p_len),
      .rd_alloc_local     (rd_alloc_local),
      .rd_alloc_failed    (rd_alloc_failed),
      .rd_alloc_conv      (ar_p_rd_conv),
      .rd_forward         (ar_wr_valid),
      .rob_space_ok       (rob_space_ok),
      .wr_local           (wr_local),
      .wr_failed          (wr_failed),
      .wr_id              (wr_id),
      .mgr_wr_stale       (mgr_wr_stale),
      .mgr_rd_stale       (mgr_rd_stale),
      .mgr_b_done         (mgr_b_done),
      .mgr_b_done_tag     (mgr_b_done_tag),
      .mgr_r_done         (mgr_r_done),
      .mgr_r_done_tag     (mgr_r_done_tag),
      .trk                (trk)
  );

  // AW width converter: bypass at ratio 1 (s_axi AW straight to the intake)
  dnb_tx_wconv_ax #(
      .CFG(CFG)
  ) u_aw_conv (
      .clk           (aclk),
      .rst_n         (a_rst_n),
      .run           (a_run_q),
      .narrow_log2   (a_narrow_log2),
      .epoch         (a_epoch),
      .in_valid      (s_axi_awvalid),
      .in_ready      (s_axi_awready),
      .in_id         (s_axi_awid),
      .in_addr       (s_axi_awaddr),
      .in_len        (s_axi_awlen),
      .in_size       (s_axi_awsize),
      .in_burst      (s_axi_awburst),
      .in_lock       (s_axi_awlock),
      .in_cache      (s_axi_awcache),
      .in_prot       (s_axi_awprot),
      .in_qos        (s_axi_awqos),
      .in_region     (s_axi_awregion),
      .in_user       (s_axi_awuser),
      .out_valid     (aw_p_valid),
      .out_ready     (aw_p_ready),
      .out_id        (aw_p_id),
      .out_addr      (aw_p_addr),
      .out_len       (aw_p_len),
      .out_size      (aw_p_size),
      .out_burst     (aw_p_burst),
      .out_lock      (aw_p_lock),
      .out_cache     (aw_p_cache),
      .out_prot      (aw_p_prot),
      .out_qos       (aw_p_qos),
      .out_region    (aw_p_region),
      .out_user      (aw_p_user),
      .out_piece_last(aw_p_last),
      .out_stale     (aw_p_stale),
      .out_wdesc     (aw_p_wdesc),
      .out_rd_conv   (unused_aw_rd_conv)
  );

  dnb_tx_ax_intake #(
      .CFG    (CFG),
      .IS_READ(1'b0)
  ) u_aw_intake (
      .run         (a_run_q),
      .send_ok     (a_send_ok),
      .epoch       (a_epoch),
      .ax_valid    (aw_p_valid),
      .ax_stale    (aw_p_stale),
      .ax_ready    (aw_p_ready),
      .ax_id       (aw_p_id),
      .ax_addr     (aw_p_addr),
      .ax_len      (aw_p_len),
      .ax_size     (aw_p_size),
      .ax_burst    (aw_p_burst),
      .ax_lock     (aw_p_lock),
      .ax_cache    (aw_p_cache),
      .ax_prot     (aw_p_prot),
      .ax_qos      (aw_p_qos),
      .ax_region   (aw_p_region),
      .ax_user     (aw_p_user),
      .tag_ready   (wr_alloc_ready),
      .tag         (dnb_pkg::TAG_FIELD_W'(wr_alloc_tag)),
      .alloc_valid (wr_alloc_valid),
      .alloc_local (wr_alloc_local),
      .alloc_failed(wr_alloc_failed),
      .side_ready  (wiq_ready),
      .rob_space_ok(1'b1),
      .fifo_ready  (aw_wr_ready),
      .fifo_valid  (aw_wr_valid),
      .fifo_data   (aw_wr_data),
      .rule_valid  (aw_rule_valid),
      .rule_context(aw_rule_context)
  );

  assign wiq_valid = wr_alloc_valid;

  // ARREADY from registers only: the reservation of reorder space depends on ARLEN and the rule
  // check on the address, length, size and burst, so the AR intake decides on the request held in
  // this two-entry slice (one aclk cycle of latency, one request per cycle).
  always_comb begin
    ar_in.id          = s_axi_arid;
    ar_in.addr        = s_axi_araddr;
    ar_in.len         = s_axi_arlen;
    ar_in.size        = s_axi_arsize;
    ar_in.burst       = s_axi_arburst;
    ar_in.lock        = s_axi_arlock;
    ar_in.cache       = s_axi_arcache;
    ar_in.prot        = s_axi_arprot;
    ar_in.qos         = s_axi_arqos;
    ar_in.region      = s_axi_arregion;
    ar_in.user        = s_axi_aruser;
    s_axi_arready     = a_run_q && ar_slice_in_ready;
    ar_slice_in_valid = s_axi_arvalid && s_axi_arready;
  end

  dnb_skid_buffer #(
      .WIDTH($bits(ar_req_t))
  ) u_ar_slice (
      .clk      (aclk),
      .rst_n    (a_rst_n),
      .in_valid (ar_slice_in_valid),
      .in_ready (ar_slice_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_q_valid),
      .out_ready(ar_q_ready),
      .out_data (ar_q)
  );

  // AR width converter: bypass at ratio 1 (the slice head straight to the intake)
  dnb_tx_wconv_ax #(
      .CFG(CFG)
  ) u_ar_conv (
      .clk           (aclk),
      .rst_n         (a_rst_n),
      .run           (a_run_q),
      .narrow_log2   (a_narrow_log2),
      .epoch         (a_epoch),
      .in_valid      (ar_q_valid),
      .in_ready      (ar_q_ready),
      .in_id         (ar_q.id),
      .in_addr       (ar_q.addr),
      .in_len        (ar_q.len),
      .in_size       (ar_q.size),
      .in_burst      (ar_q.burst),
      .in_lock       (ar_q.lock),
      .in_cache      (ar_q.cache),
      .in_prot       (ar_q.prot),
      .in_qos        (ar_q.qos),
      .in_region     (ar_q.region),
      .in_user       (ar_q.user),
      .out_valid     (ar_p_valid),
      .out_ready     (ar_p_ready),
      .out_id        (ar_p_id),
      .out_addr      (ar_p_addr),
      .out_len       (ar_p_len),
      .out_size      (ar_p_size),
      .out_burst     (ar_p_burst),
      .out_lock      (ar_p_lock),
      .out_cache     (ar_p_cache),
      .out_prot      (ar_p_prot),
      .out_qos       (ar_p_qos),
      .out_region    (ar_p_region),
      .out_user      (ar_p_user),
      .out_piece_last(unused_ar_last),
      .out_stale     (ar_p_stale),
      .out_wdesc     (unused_ar_wdesc),
      .out_rd_conv   (ar_p_rd_conv)
  );

  dnb_tx_ax_intake #(
      .CFG    (CFG),
      .IS_READ(1'b1)
  ) u_ar_intake (
      .run         (a_run_q),
      .send_ok     (a_send_ok),
      .epoch       (a_epoch),
      .ax_valid    (ar_p_valid),
      .ax_stale    (ar_p_stale),
      .ax_ready    (ar_p_ready),
      .ax_id       (ar_p_id),
      .ax_addr     (ar_p_addr),
      .ax_len      (ar_p_len),
      .ax_size     (ar_p_size),
      .ax_burst    (ar_p_burst),
      .ax_lock     (ar_p_lock),
      .ax_cache    (ar_p_cache),
      .ax_prot     (ar_p_prot),
      .ax_qos      (ar_p_qos),
      .ax_region   (ar_p_region),
      .ax_user     (ar_p_user),
      .tag_ready   (rd_alloc_ready),
      .tag         (dnb_pkg::TAG_FIELD_W'(rd_alloc_tag)),
      .alloc_valid (rd_alloc_valid),
      .alloc_local (rd_alloc_local),
      .alloc_failed(rd_alloc_failed),
      .side_ready  (1'b1),
      .rob_space_ok(rob_space_ok),
      .fifo_ready  (ar_wr_ready),
      .fifo_valid  (ar_wr_valid),
      .fifo_data   (ar_wr_data),
      .rule_valid  (ar_rule_valid),
      .rule_context(ar_rule_context)
  );

  dnb_tx_w_path #(
      .CFG(CFG)
  ) u_w_path (
      .clk            (aclk),
      .rst_n          (a_rst_n),
      .run            (a_run_q),
      .send_ok        (a_send_ok),
      .epoch          (a_epoch),
      .wiq_ready      (wiq_ready),
      .wiq_valid      (wiq_valid),
      .wiq_tag        (wr_alloc_tag),
      .wiq_desc       (aw_p_wdesc),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wuser    (s_axi_wuser),
      .tag_local      (wr_local),
      .tag_failed     (wr_failed),
      .tag_id         (wr_id),
      .data_done_valid(data_done_valid),
      .data_done_tag  (data_done_tag),
      .fifo_ready     (w_wr_ready),
      .fifo_valid     (w_wr_valid),
      .fifo_data      (w_wr_data),
      .rule_valid     (w_rule_valid),
      .rule_context   (w_rule_context)
  );

  dnb_tx_rsp_intake #(
      .CFG(CFG)
  ) u_rsp_intake (
      .clk           (aclk),
      .rst_n         (a_rst_n),
      .run           (a_run_q),
      .send_ok       (a_send_ok),
      .epoch         (a_epoch),
      .narrow_log2   (a_narrow_log2),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_buser   (m_axi_buser),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_ruser   (m_axi_ruser),
      .mgr_wr_stale  (mgr_wr_stale),
      .mgr_rd_stale  (mgr_rd_stale),
      .mgr_rd_conv   (trk.mgr_rd_conv),
      .mgr_b_done    (mgr_b_done),
      .mgr_b_done_tag(mgr_b_done_tag),
      .mgr_r_done    (mgr_r_done),
      .mgr_r_done_tag(mgr_r_done_tag),
      .b_fifo_ready  (b_wr_ready),
      .b_fifo_valid  (b_wr_valid),
      .b_fifo_data   (b_wr_data),
      .r_fifo_ready  (r_wr_ready),
      .r_fifo_valid  (r_wr_valid),
      .r_fifo_data   (r_wr_data)
  );

  dnb_tx_strm_intake #(
      .CFG(CFG)
  ) u_strm_intake (
      .clk          (aclk),
      .rst_n        (a_rst_n),
      .run          (a_run_q),
      .send_ok      (a_send_ok),
      .epoch        (a_epoch),
      .narrow_log2  (a_narrow_log2),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tstrb (s_axis_tstrb),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tid   (s_axis_tid),
      .s_axis_tdest (s_axis_tdest),
      .s_axis_tuser (s_axis_tuser),
      .fifo_ready   (s_wr_ready),
      .fifo_valid   (s_wr_valid),
      .fifo_data    (s_wr_data),
      .drop         (a_stream_drop)
  );

  // ---------------------------------------------------------------------------------------------
  // Crossings aclk -> lclk: one queue per message kind (X1, X2, X3), reset by the crossing resets
  // ---------------------------------------------------------------------------------------------
  dnb_fifo_async #(
      .WIDTH(AX_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_aw_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(aw_wr_valid),
      .wr_ready(aw_wr_ready),
      .wr_data (aw_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(aw_rd_valid),
      .rd_ready(aw_rd_ready),
      .rd_data (aw_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(W_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_w_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(w_wr_valid),
      .wr_ready(w_wr_ready),
      .wr_data (w_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(w_rd_valid),
      .rd_ready(w_rd_ready),
      .rd_data (w_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(AX_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ar_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(ar_wr_valid),
      .wr_ready(ar_wr_ready),
      .wr_data (ar_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(ar_rd_valid),
      .rd_ready(ar_rd_ready),
      .rd_data (ar_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(B_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_b_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(b_wr_valid),
      .wr_ready(b_wr_ready),
      .wr_data (b_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(b_rd_valid),
      .rd_ready(b_rd_ready),
      .rd_data (b_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(R_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_r_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(r_wr_valid),
      .wr_ready(r_wr_ready),
      .wr_data (r_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(r_rd_valid),
      .rd_ready(r_rd_ready),
      .rd_data (r_rd_data)
  );

  dnb_fifo_async #(
      .WIDTH(S_E_W),
      .DEPTH(FIFO_DEPTH)
  ) u_s_cdc (
      .wr_clk  (aclk),
      .wr_rst_n(ax_rst_n),
      .wr_valid(s_wr_valid),
      .wr_ready(s_wr_ready),
      .wr_data (s_wr_data),
      .rd_clk  (lclk),
      .rd_rst_n(lx_rst_n),
      .rd_valid(s_rd_valid),
      .rd_ready(s_rd_ready),
      .rd_data (s_rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // aclk events toward lclk (X8, TX part)
  // ---------------------------------------------------------------------------------------------
  dnb_tx_evt_cdc u_evt_cdc (
      .aclk               (aclk),
      .a_rst_n            (a_rst_n),
      .ax_rst_n           (ax_rst_n),
      .aw_rule_valid      (aw_rule_valid),
      .aw_rule_context    (aw_rule_context),
      .ar_rule_valid      (ar_rule_valid),
      .ar_rule_context    (ar_rule_context),
      .w_rule_valid       (w_rule_valid),
      .w_rule_context     (w_rule_context),
      .a_stream_drop      (a_stream_drop),
      .lclk               (lclk),
      .l_rst_n            (l_rst_n),
      .lx_rst_n           (lx_rst_n),
      .l_stream_drops     (l_stream_drops),
      .evt_axi_rule_error (evt_axi_rule_error),
      .evt_stream_drop    (evt_stream_drop),
      .rule_report_valid  (l_rule_report_valid),
      .rule_report_context(l_rule_report_context),
      .rule_report_more   (l_rule_report_more)
  );

  // ---------------------------------------------------------------------------------------------
  // lclk half
  // ---------------------------------------------------------------------------------------------
  dnb_tx_lclk #(
      .CFG(CFG)
  ) u_lclk (
      .clk                (lclk),
      .rst_n              (l_rst_n),
      .x_rst_n            (lx_rst_n),
      .aw_valid           (aw_rd_valid),
      .aw_ready           (aw_rd_ready),
      .aw_data            (aw_rd_data),
      .w_valid            (w_rd_valid),
      .w_ready            (w_rd_ready),
      .w_data             (w_rd_data),
      .ar_valid           (ar_rd_valid),
      .ar_ready           (ar_rd_ready),
      .ar_data            (ar_rd_data),
      .b_valid            (b_rd_valid),
      .b_ready            (b_rd_ready),
      .b_data             (b_rd_data),
      .r_valid            (r_rd_valid),
      .r_ready            (r_rd_ready),
      .r_data             (r_rd_data),
      .s_valid            (s_rd_valid),
      .s_ready            (s_rd_ready),
      .s_data             (s_rd_data),
      .req_msg            (req_msg),
      .rsp_msg            (rsp_msg),
      .strm_msg           (strm_msg),
      .credit_rx          (credit_rx),
      .link               (link),
      .rule_report_valid  (l_rule_report_valid),
      .rule_report_context(l_rule_report_context),
      .rule_report_more   (l_rule_report_more),
      .evt_credit_error   (evt_credit_error),
      .stream_drops       (l_stream_drops),
      .err_report         (err_report)
  );

  // The crossing reset seen in lclk while lclk itself runs means the aclk side is in reset: the
  // link must go down, or the partner's responses to forgotten tags could match new requests.
  always_ff @(posedge lclk) begin
    if (!l_rst_n) begin
      proto_down_q <= 1'b0;
    end else begin
      proto_down_q <= !lx_rst_n;
    end
  end

  assign link_down.proto_down_req = proto_down_q;

endmodule
