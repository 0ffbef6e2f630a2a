// dnb_tracker_if: tag tracker of the TX bridge toward the RX bridge (aclk).
// The tracker owns the tags, the per-ID acceptance order (a list of tags per original ID and
// direction) and the per-tag status; the RX bridge owns the response data (B table, reorder
// buffer) and decides when a response returns. The tracker drives registers (link_lost and the
// reservation excepted): an event of cycle n (allocation, release, link loss, last W beat) shows in
// every vector from cycle n + 1, and the alloc, promote and done events of cycle n + 1 agree. A
// vector bit of a free tag is 0. The reservation (rsv_*) is the AR intake's acceptance of a read
// (behind the AR register slice): the RX bridge subtracts it on that edge. The full contract is in
// the unit chapter "Protocol TX bridge".
interface dnb_tracker_if #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
);
  localparam int WR_TAGS = CFG.wr_tags;
  localparam int RD_TAGS = CFG.rd_tags;
  localparam int WR_TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int RD_TAG_W = dnb_pkg::clog2_min1(CFG.rd_tags);
  localparam int ID_W = CFG.axi_id_w;
  localparam int LEN_W = 8;
  localparam int ROB_CNT_W = $clog2(CFG.rob_beats + 1);
  localparam int EPOCH_W = dnb_tx_pkg::EPOCH_W;
  localparam int MGR_TAG_W = dnb_tx_pkg::MGR_TAG_W;

  // aclk copy of the link status (crossing X7), to be used by both bridges for their epoch checks
  logic link_usable;  // link up and protocol widths equal
  logic link_lost;  // first cycle that sees a link loss or a new epoch
  logic [EPOCH_W-1:0] epoch;
  // Data-width conversion (dnb_tx_pkg, conv_*): the aclk copy of dnb_link_if.narrow_log2, fixed
  // while link_usable is high; per write tag, the piece is the last of its original AW (its B
  // answers the original); per read tag, the piece's record (valid while the tag is busy; not a
  // status vector); per partner tag, the m_axi read (written by the RX bridge at AR issue).
  logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2;
  logic [WR_TAGS-1:0] wr_piece_last;
  dnb_tx_pkg::conv_rd_t [RD_TAGS-1:0] rd_conv;
  dnb_tx_pkg::conv_mgr_t [RD_TAGS-1:0] mgr_rd_conv;

  // Write tags: status vectors, indexed by tag
  logic [WR_TAGS-1:0] wr_busy;  // outstanding
  logic [WR_TAGS-1:0] wr_head;  // oldest outstanding write of its original ID
  logic [WR_TAGS-1:0] wr_local;  // never forwarded: answer SLVERR locally
  logic [WR_TAGS-1:0] wr_failed;  // SLVERR caused by the link (down or lost)
  logic [WR_TAGS-1:0] wr_data_done;  // every W beat taken and out of the buffer
  logic [WR_TAGS-1:0][ID_W-1:0] wr_id;  // original AWID
  logic wr_promote_valid;  // a released head's successor became head
  logic [WR_TAG_W-1:0] wr_promote_tag;
  logic wr_alloc_valid;  // wr_alloc_tag was allocated (on the last edge)
  logic [WR_TAG_W-1:0] wr_alloc_tag;
  logic wr_done_valid;  // wr_data_done of wr_done_tag rose
  logic [WR_TAG_W-1:0] wr_done_tag;
  // Write tag release by the RX bridge at the s_axi B handshake (head tags only)
  logic wr_release_valid;
  logic [WR_TAG_W-1:0] wr_release_tag;

  // Read tags
  logic [RD_TAGS-1:0] rd_busy;
  logic [RD_TAGS-1:0] rd_head;
  logic [RD_TAGS-1:0] rd_local;
  logic [RD_TAGS-1:0] rd_failed;
  logic [RD_TAGS-1:0][ID_W-1:0] rd_id;  // original ARID
  logic [RD_TAGS-1:0][LEN_W-1:0] rd_len;  // ARLEN
  logic rd_alloc_valid;
  logic [RD_TAG_W-1:0] rd_alloc_tag;
  logic rd_promote_valid;  // a released head's successor became head
  logic [RD_TAG_W-1:0] rd_promote_tag;
  // Read tag release by the RX bridge at the s_axi R handshake with RLAST (head tags only)
  logic rd_release_valid;
  logic [RD_TAG_W-1:0] rd_release_tag;

  // Read reorder buffer reservation: the RX bridge shows its unreserved slots; the tracker takes
  // min(ARLEN + 1, rob_beats) of them at the acceptance of a forwarded read, never more than shown
  logic [ROB_CNT_W-1:0] rob_free;
  logic rsv_valid;
  logic [RD_TAG_W-1:0] rsv_tag;
  logic [ROB_CNT_W-1:0] rsv_slots;

  // Manager port: responses from m_axi of requests issued in an older epoch are discarded; the
  // TX bridge reports every m_axi B handshake and every R handshake with RLAST. The partner's tags
  // are below this die's tag counts (chapter "Protocol layer"), so one flag per local tag number
  logic [WR_TAGS-1:0] mgr_wr_stale;
  logic [RD_TAGS-1:0] mgr_rd_stale;
  logic mgr_b_done;
  logic [MGR_TAG_W-1:0] mgr_b_done_tag;
  logic mgr_r_done;
  logic [MGR_TAG_W-1:0] mgr_r_done_tag;

  modport tx(
      output link_usable, link_lost, epoch,
      output narrow_log2, wr_piece_last, rd_conv,
      input mgr_rd_conv,
      output wr_busy, wr_head, wr_local, wr_failed, wr_data_done, wr_id,
      output wr_alloc_valid, wr_alloc_tag, wr_promote_valid, wr_promote_tag, wr_done_valid,
      output wr_done_tag,
      input wr_release_valid, wr_release_tag,
      output rd_busy, rd_head, rd_local, rd_failed, rd_id, rd_len,
      output rd_alloc_valid, rd_alloc_tag, rd_promote_valid, rd_promote_tag,
      input rd_release_valid, rd_release_tag,
      input rob_free,
      output rsv_valid, rsv_tag, rsv_slots,
      input mgr_wr_stale, mgr_rd_stale,
      output mgr_b_done, mgr_b_done_tag, mgr_r_done, mgr_r_done_tag
  );

  modport rx(
      input link_usable, link_lost, epoch,
      input narrow_log2, wr_piece_last, rd_conv,
      output mgr_rd_conv,
      input wr_busy, wr_head, wr_local, wr_failed, wr_data_done, wr_id,
      input wr_alloc_valid, wr_alloc_tag, wr_promote_valid, wr_promote_tag, wr_done_valid,
      input wr_done_tag,
      output wr_release_valid, wr_release_tag,
      input rd_busy, rd_head, rd_local, rd_failed, rd_id, rd_len,
      input rd_alloc_valid, rd_alloc_tag, rd_promote_valid, rd_promote_tag,
      output rd_release_valid, rd_release_tag,
      output rob_free,
      input rsv_valid, rsv_tag, rsv_slots,
      output mgr_wr_stale, mgr_rd_stale,
      input mgr_b_done, mgr_b_done_tag, mgr_r_done, mgr_r_done_tag
  );

  modport mon(
      input link_usable, link_lost, epoch,
      input narrow_log2, wr_piece_last, rd_conv, mgr_rd_conv,
      input wr_busy, wr_head, wr_local, wr_failed, wr_data_done, wr_id,
      input wr_alloc_valid, wr_alloc_tag, wr_promote_valid, wr_promote_tag, wr_done_valid,
      input wr_done_tag,
      input wr_release_valid, wr_release_tag,
      input rd_busy, rd_head, rd_local, rd_failed, rd_id, rd_len,
      input rd_alloc_valid, rd_alloc_tag, rd_promote_valid, rd_promote_tag,
      input rd_release_valid, rd_release_tag,
      input rob_free,
      input rsv_valid, rsv_tag, rsv_slots,
      input mgr_wr_stale, mgr_rd_stale,
      input mgr_b_done, mgr_b_done_tag, mgr_r_done, mgr_r_done_tag
  );
endinterface
