// dnb_tx_rsp_intake: m_axi B and R intake (responses to the partner's requests) and their messages.
//
// Function: BREADY and RREADY are high while the B and R crossing queues have space. A response is
//   forwarded as a B message (1 unit) or an R message (1 + D units) with BID/RID as the tag and
//   the aclk epoch when send_ok is high and the RX bridge's manager port does not mark its tag as
//   issued in an older epoch; otherwise it is taken and discarded (chapter "Protocol layer", M4).
//   Every B handshake and every R handshake with RLAST is reported to the manager port one cycle
//   later (mgr_*_done), so that it can clear the tag's issued entry.
// Latency: the message is written on the edge of the m_axi handshake.
// Handshakes: m_axi B and R valid/ready (ready from registers only); the queue writes are enables
//   of cycles with the queue's ready high, so they never wait.
// Reset: synchronous (done reports); run holds the ready outputs low while in reset.
module dnb_tx_rsp_intake #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    // Domain state
    input  logic                                                                run,
    input  logic                                                                send_ok,
    input  logic [                                     dnb_tx_pkg::EPOCH_W-1:0] epoch,
    // AXI4 manager B channel
    input  logic                                                                m_axi_bvalid,
    output logic                                                                m_axi_bready,
    input  logic [                                   dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_bid,
    input  logic [                                                         1:0] m_axi_bresp,
    input  logic [                                          CFG.axi_user_w-1:0] m_axi_buser,
    // AXI4 manager R channel
    input  logic                                                                m_axi_rvalid,
    output logic                                                                m_axi_rready,
    input  logic [                                   dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_rid,
    input  logic [                                          CFG.axi_data_w-1:0] m_axi_rdata,
    input  logic [                                                         1:0] m_axi_rresp,
    input  logic                                                                m_axi_rlast,
    input  logic [                                          CFG.axi_user_w-1:0] m_axi_ruser,
    // Manager port issue table: tags issued in an older epoch
    input  logic [                                             CFG.wr_tags-1:0] mgr_wr_stale,
    input  logic [                                             CFG.rd_tags-1:0] mgr_rd_stale,
    output logic                                                                mgr_b_done,
    output logic [                                   dnb_tx_pkg::MGR_TAG_W-1:0] mgr_b_done_tag,
    output logic                                                                mgr_r_done,
    output logic [                                   dnb_tx_pkg::MGR_TAG_W-1:0] mgr_r_done_tag,
    // B crossing queue
    input  logic                                                                b_fifo_ready,
    output logic                                                                b_fifo_valid,
    output logic [                dnb_tx_pkg::entry_w(dnb_tx_pkg::B_UNITS)-1:0] b_fifo_data,
    // R crossing queue
    input  logic                                                                r_fifo_ready,
    output logic                                                                r_fifo_valid,
    output logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::r_units(CFG.axi_data_w))-1:0] r_fifo_data
);

  localparam int unsigned WR_TAGS = CFG.wr_tags;
  localparam int unsigned RD_TAGS = CFG.rd_tags;
  localparam int WR_TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int RD_TAG_W = dnb_pkg::clog2_min1(CFG.rd_tags);

  dnb_pkg::rb_hdr_t                             b_hdr;
  dnb_pkg::rb_hdr_t                             r_hdr;
  logic                                         b_stale;
  logic                                         r_stale;
  logic                                         b_fire;
  logic                                         r_fire;
  logic                                         r_last_fire;
  logic                                         b_done_q;
  logic                                         r_done_q;
  logic             [dnb_tx_pkg::MGR_TAG_W-1:0] b_done_tag_q;
  logic             [dnb_tx_pkg::MGR_TAG_W-1:0] r_done_tag_q;

  // The stale flags cover the tag values this bridge issues (below the tag counts); a BID or RID
  // above them was never issued and is discarded like a stale response.
  always_comb begin
    b_stale = (32'(m_axi_bid) >= WR_TAGS) || mgr_wr_stale[m_axi_bid[WR_TAG_W-1:0]];
    r_stale = (32'(m_axi_rid) >= RD_TAGS) || mgr_rd_stale[m_axi_rid[RD_TAG_W-1:0]];
  end

  always_comb begin
    m_axi_bready = run && b_fifo_ready;
    m_axi_rready = run && r_fifo_ready;
    b_fire       = m_axi_bvalid && m_axi_bready;
    r_fire       = m_axi_rvalid && m_axi_rready;
    r_last_fire  = r_fire && m_axi_rlast;
    b_fifo_valid = b_fire && send_ok && !b_stale;
    r_fifo_valid = r_fire && send_ok && !r_stale;
  end

  always_comb begin
    b_hdr                          = '0;
    b_hdr.msg_type                 = dnb_pkg::MSG_B;
    b_hdr.resp                     = m_axi_bresp;
    b_hdr.tag                      = m_axi_bid;
    b_hdr.user[CFG.axi_user_w-1:0] = m_axi_buser;
    b_fifo_data                    = {epoch, b_hdr};
  end

  always_comb begin
    r_hdr                          = '0;
    r_hdr.msg_type                 = dnb_pkg::MSG_R;
    r_hdr.last                     = m_axi_rlast;
    r_hdr.resp                     = m_axi_rresp;
    r_hdr.tag                      = m_axi_rid;
    r_hdr.user[CFG.axi_user_w-1:0] = m_axi_ruser;
    r_fifo_data                    = {epoch, m_axi_rdata, r_hdr};
  end

  // Completion reports toward the manager port's issue table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_done_q <= 1'b0;
      r_done_q <= 1'b0;
    end else begin
      b_done_q <= b_fire;
      r_done_q <= r_last_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_done_tag_q <= m_axi_bid;
    end
    if (r_last_fire) begin
      r_done_tag_q <= m_axi_rid;
    end
  end

  always_comb begin
    mgr_b_done     = b_done_q;
    mgr_b_done_tag = b_done_tag_q;
    mgr_r_done     = r_done_q;
    mgr_r_done_tag = r_done_tag_q;
  end

endmodule
