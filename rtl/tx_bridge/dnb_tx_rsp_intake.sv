// dnb_tx_rsp_intake: m_axi B and R intake (responses to the partner's requests) and their messages.
//
// Function: BREADY and RREADY are high while the B and R crossing queues have space. A response is
//   forwarded as a B message (1 unit) or an R message (1 + D units) with BID/RID as the tag and
//   the aclk epoch when send_ok is high and the RX bridge's manager port does not mark its tag as
//   issued in an older epoch; otherwise it is taken and discarded (chapter "Protocol layer", M4).
//   Every B handshake and every R handshake with RLAST is reported to the manager port one cycle
//   later (mgr_*_done), so that it can clear the tag's issued entry. Toward a narrower partner
//   (narrow_log2 > 0) RDATA is compacted before the R message is built (chapter "Protocol layer",
//   DW7 and DW18): the chunk of each beat's address moves to the low byte lanes, the rest is 0.
//   The address comes from the read's record (mgr_rd_conv, written by the RX bridge at AR issue)
//   and, per tag, the address of the next beat, kept from the previous beat of that tag (bursts
//   of different tags may interleave; beats of one tag arrive in order).
// Latency: the message is written on the edge of the m_axi handshake.
// Handshakes: m_axi B and R valid/ready (ready from registers only); the queue writes are enables
//   of cycles with the queue's ready high, so they never wait.
// Reset: synchronous (done reports, per-tag burst-started flags); run holds the ready outputs low
//   while in reset. Next-beat addresses are datapath registers, used only while started.
module dnb_tx_rsp_intake #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input logic clk,
    input logic rst_n,
    // Domain state
    input logic run,
    input logic send_ok,
    input logic [dnb_tx_pkg::EPOCH_W-1:0] epoch,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // AXI4 manager B channel
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic [CFG.axi_user_w-1:0] m_axi_buser,
    // AXI4 manager R channel
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [dnb_tx_pkg::MGR_TAG_W-1:0] m_axi_rid,
    input logic [CFG.axi_data_w-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic [CFG.axi_user_w-1:0] m_axi_ruser,
    // Manager port issue table: tags issued in an older epoch
    input logic [CFG.wr_tags-1:0] mgr_wr_stale,
    input logic [CFG.rd_tags-1:0] mgr_rd_stale,
    // Manager port read records (per partner tag), for the compaction of R beats
    input dnb_tx_pkg::conv_mgr_t [CFG.rd_tags-1:0] mgr_rd_conv,
    output logic mgr_b_done,
    output logic [dnb_tx_pkg::MGR_TAG_W-1:0] mgr_b_done_tag,
    output logic mgr_r_done,
    output logic [dnb_tx_pkg::MGR_TAG_W-1:0] mgr_r_done_tag,
    // B crossing queue
    input logic b_fifo_ready,
    output logic b_fifo_valid,
    output logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::B_UNITS)-1:0] b_fifo_data,
    // R crossing queue
    input logic r_fifo_ready,
    output logic r_fifo_valid,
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

  localparam int CA_W = dnb_tx_pkg::CONV_ADDR_W;
  localparam int CHUNK_W = dnb_pkg::NARROW_LOG2_W;
  localparam logic [2:0] LOG2_BEAT = dnb_tx_pkg::max_axi_size(CFG.axi_data_w);
  localparam logic [CA_W:0] BEAT_MASK = (CA_W + 1)'(CFG.axi_data_w / 8 - 1);
  localparam int DATA_W = CFG.axi_data_w;
  localparam int Q_DATA = DATA_W / 4;
  localparam logic [DATA_W-1:0] HALF_LANES = DATA_W'({(DATA_W / 2) {1'b1}});
  localparam logic [DATA_W-1:0] QUARTER_LANES = DATA_W'({Q_DATA{1'b1}});

  // R compaction
  logic                                           r_tag_ok;
  logic                  [RD_TAG_W-1:0]           r_tag;
  dnb_tx_pkg::conv_mgr_t                          r_conv;
  logic                  [ RD_TAGS-1:0]           started_q;
  logic                  [ RD_TAGS-1:0]           started_d;
  logic                  [ RD_TAGS-1:0][CA_W-1:0] next_addr_q;
  logic                  [    CA_W-1:0]           beat_addr;
  logic                  [    CA_W-1:0]           size_mask;
  logic                  [    CA_W-1:0]           wrap_mask;
  logic                  [    CA_W-1:0]           aligned;
  logic                  [    CA_W-1:0]           next_addr;
  logic                  [         2:0]           chunk_log2;
  logic                  [ CHUNK_W-1:0]           chunk;
  logic                  [ CHUNK_W-1:0]           quarter;
  logic                  [  DATA_W-1:0]           data_shift;
  logic                  [  DATA_W-1:0]           r_data;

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
    r_fifo_data                    = {epoch, r_data, r_hdr};
  end

  // ---------------------------------------------------------------------------------------------
  // R compaction: the beat's address is the read's start address for its first beat, else the
  // address kept from the tag's previous beat (AXI4 beat addresses, modulo the beat bytes).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    r_tag_ok  = (32'(m_axi_rid) < RD_TAGS);
    r_tag     = m_axi_rid[RD_TAG_W-1:0];
    r_conv    = mgr_rd_conv[r_tag];
    beat_addr = started_q[r_tag] ? next_addr_q[r_tag] : r_conv.addr_lo;
    size_mask = CA_W'((8'd1 << r_conv.size) - 8'd1);
    wrap_mask = '1;
    if (r_conv.burst == dnb_pkg::AXI_BURST_WRAP) begin
      wrap_mask = CA_W'(((13'(r_conv.len) + 13'd1) << r_conv.size) - 13'd1);
    end
    aligned   = beat_addr & ~size_mask;
    next_addr = (beat_addr & ~wrap_mask) | ((aligned + size_mask + CA_W'(1'b1)) & wrap_mask);
    if (r_conv.burst == dnb_pkg::AXI_BURST_FIXED) begin
      next_addr = beat_addr;
    end
    chunk_log2 = LOG2_BEAT - 3'(narrow_log2);
    chunk      = CHUNK_W'(((CA_W + 1)'(beat_addr) & BEAT_MASK) >> chunk_log2);
    quarter    = CHUNK_W'(chunk << (CHUNK_W'(2'd2) - narrow_log2));
  end

  always_comb begin
    case (quarter)
      2'd1: data_shift = m_axi_rdata >> Q_DATA;
      2'd2: data_shift = m_axi_rdata >> (2 * Q_DATA);
      2'd3: data_shift = m_axi_rdata >> (3 * Q_DATA);
      default: data_shift = m_axi_rdata;
    endcase
    // Ratio 1: RDATA unchanged (no compaction).
    case (narrow_log2)
      2'd1: r_data = data_shift & HALF_LANES;
      2'd2: r_data = data_shift & QUARTER_LANES;
      default: r_data = m_axi_rdata;
    endcase
  end

  always_comb begin
    started_d = started_q;
    if (r_fire && r_tag_ok) begin
      started_d[r_tag] = !m_axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= '0;
    end else begin
      started_q <= started_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < RD_TAGS; t++) begin
      if (r_fire && r_tag_ok && (r_tag == RD_TAG_W'(t))) begin
        next_addr_q[t] <= next_addr;
      end
    end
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
