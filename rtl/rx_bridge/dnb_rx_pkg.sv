// dnb_rx_pkg: definitions local to the protocol RX bridge.
// Holds the layout of the entries that the ingress buffers store and that cross from lclk to aclk
// (one layout per message kind: the fields the aclk side needs, strobe and keep already restored
// to whole masks), the event word that crosses back from aclk to lclk (with the aclk view of the
// link), and the contexts of the bridge's error reports. The message layouts themselves are
// dnb_pkg's; the epoch width and the manager-port tag space are dnb_tx_pkg's (both bridges share
// them through dnb_tracker_if).
package dnb_rx_pkg;

  localparam int EPOCH_W = dnb_tx_pkg::EPOCH_W;
  localparam int TAG_W = dnb_pkg::TAG_FIELD_W;
  localparam int USER_W = dnb_pkg::MSG_USER_W;

  // AW and AR entries: the two message units as received.
  localparam int AX_ENTRY_W = 2 * dnb_pkg::UNIT_W;

  // W entry: {WSTRB, WDATA, w_meta_t}; WSTRB is all ones when the message had no strobe units.
  typedef struct packed {
    logic [USER_W-1:0] user;
    logic last;
    logic [TAG_W-1:0] tag;
  } w_meta_t;

  // B entry.
  typedef struct packed {
    logic [USER_W-1:0] user;
    logic [1:0] resp;
    logic [TAG_W-1:0] tag;
  } b_entry_t;

  // R entry: {RDATA, r_meta_t}.
  typedef struct packed {
    logic [USER_W-1:0] user;
    logic [1:0] resp;
    logic last;
    logic [TAG_W-1:0] tag;
  } r_meta_t;

  // Stream entry: {TSTRB, TKEEP, TDATA, s_meta_t}; TKEEP and TSTRB are all ones when absent.
  typedef struct packed {
    logic [dnb_pkg::MSG_TUSER_W-1:0] tuser;
    logic [7:0] tdest;
    logic [7:0] tid;
    logic last;
  } s_meta_t;

  localparam int W_META_W = $bits(w_meta_t);
  localparam int B_ENTRY_W = $bits(b_entry_t);
  localparam int R_META_W = $bits(r_meta_t);
  localparam int S_META_W = $bits(s_meta_t);

  function automatic int w_entry_w(int axi_data_w);
    return axi_data_w + axi_data_w / 8 + W_META_W;
  endfunction

  function automatic int r_entry_w(int axi_data_w);
    return axi_data_w + R_META_W;
  endfunction

  function automatic int s_entry_w(int axi_data_w);
    return axi_data_w + 2 * (axi_data_w / 8) + S_META_W;
  endfunction

  // Data-width conversion (chapter "Protocol layer", section "Data-width conversion"). A beat in
  // compact form holds the partner's DW >> n bits in the low lanes; on the wide AXI bus its bytes
  // belong in the partner-width slot of the beat's address. Beat addresses are tracked modulo
  // the widest beat (CONV_ADDR_W bits), which is all that lane placement and original-beat
  // boundaries need. The narrowest protocol width bounds the ratio: 2**n <= DW / 256.
  localparam int CONV_ADDR_W = dnb_tx_pkg::CONV_ADDR_W;
  localparam int CONV_MIN_W = 256;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // Number of ratios (1, 2, 4) a die of this width converts.
  function automatic int conv_ratios(int axi_data_w);
    return $clog2(axi_data_w / CONV_MIN_W) + 1;
  endfunction

  // Address of the beat after the one at addr (AXI4 burst rules; WRAP wraps at (len + 1) beats,
  // len = AxLEN[3:0] (a WRAP burst has at most 16 beats),
  // FIXED repeats the address, INCR continues from the aligned address).
  function automatic logic [CONV_ADDR_W-1:0] conv_next_addr(
      logic [CONV_ADDR_W-1:0] addr, logic [2:0] size, logic [1:0] burst, logic [3:0] len);
    logic [CONV_ADDR_W-1:0] step;
    logic [CONV_ADDR_W-1:0] step_mask;
    logic [CONV_ADDR_W-1:0] wrap_mask;
    logic [CONV_ADDR_W-1:0] next;
    step      = CONV_ADDR_W'(1'b1) << size;
    step_mask = step - 1'b1;
    wrap_mask = (CONV_ADDR_W'(len) << size) | step_mask;
    next      = (addr & ~step_mask) + step;
    if (burst == BURST_FIXED) begin
      next = addr;
    end else if (burst == BURST_WRAP) begin
      next = (addr & ~wrap_mask) | (next & wrap_mask);
    end
    return next;
  endfunction

  // The beat at addr (AxSIZE size) ends a beat of AxSIZE orig_size: its last byte is the last
  // byte of an orig_size-aligned block.
  function automatic logic conv_ends_orig(logic [CONV_ADDR_W-1:0] addr, logic [2:0] size,
                                          logic [2:0] orig_size);
    logic [CONV_ADDR_W-1:0] step_mask;
    logic [CONV_ADDR_W-1:0] orig_mask;
    step_mask = (CONV_ADDR_W'(1'b1) << size) - 1'b1;
    orig_mask = (CONV_ADDR_W'(1'b1) << orig_size) - 1'b1;
    return ((addr | step_mask) & orig_mask) == orig_mask;
  endfunction

  // Worst of two responses merged from the pieces of one original request: DECERR > SLVERR >
  // OKAY > EXOKAY (EXOKAY only if both are EXOKAY, so EXOKAY is the identity of the merge).
  function automatic logic [1:0] resp_merge(logic [1:0] a, logic [1:0] b);
    if (a[1] || b[1]) begin
      return (a > b) ? a : b;
    end
    return {1'b0, a[0] && b[0]};
  endfunction

  // Conversion record of one R beat on its way to s_axi (requester side): the ratio of its
  // read (0: no conversion, the beat passes as it is), the beat's address, the piece's ARSIZE
  // and the original's, and whether the piece is the last of its original read.
  typedef struct packed {
    logic [dnb_pkg::NARROW_LOG2_W-1:0] ratio;
    logic piece_last;
    logic [2:0] size;
    logic [2:0] orig_size;
    logic [CONV_ADDR_W-1:0] addr;
  } r_conv_t;

  // Index of each ingress buffer and crossing queue: the pool it holds (dnb_pkg::pool_e).
  localparam int Q_AW = int'(dnb_pkg::POOL_WREQ_HDR);
  localparam int Q_W = int'(dnb_pkg::POOL_WREQ_DATA);
  localparam int Q_AR = int'(dnb_pkg::POOL_RREQ_HDR);
  localparam int Q_B = int'(dnb_pkg::POOL_RSP_HDR);
  localparam int Q_R = int'(dnb_pkg::POOL_RSP_DATA);
  localparam int Q_S = int'(dnb_pkg::POOL_STRM_DATA);

  // Context of an ERR_MSG_RSVD report: [3:0] message type, [15:8] tag (or TID).
  localparam int MSG_CTX_W = 16;
  function automatic logic [MSG_CTX_W-1:0] msg_context(dnb_pkg::msg_type_e msg_type,
                                                       logic [TAG_W-1:0] tag);
    return {tag, 4'b0000, msg_type};
  endfunction

  // aclk view of the link (the tracker's copy of crossing X7), returned to lclk with every event
  // word. lclk drains its ingress buffers only while this copy shows the link usable in lclk's
  // current epoch, so an entry never reaches aclk before aclk has seen the epoch it belongs to.
  typedef struct packed {
    logic usable;
    logic [EPOCH_W-1:0] epoch;
  } view_t;

  // Context of an ERR_LINKDOWN_SLVERR report: requests failed at one link loss.
  localparam int LOSS_CTX_W = 16;

  // Event counts accumulated in aclk and sent to lclk in one word (crossing X8, RX part), with
  // the oldest pending error report (ERR_MSG_RSVD or ERR_LINKDOWN_SLVERR), the number of reports
  // the word merges (the oldest one included) and the aclk view.
  localparam int EVT_CNT_W = 7;
  typedef struct packed {
    logic [EVT_CNT_W-1:0] slverr_wr;
    logic [EVT_CNT_W-1:0] slverr_rd;
    logic [EVT_CNT_W-1:0] msg_errors;
    logic [EVT_CNT_W-1:0] report_count;
    logic report_valid;
    logic report_linkdown;  // 1: ERR_LINKDOWN_SLVERR, 0: ERR_MSG_RSVD
    logic [MSG_CTX_W-1:0] report_context;
    view_t view;
  } evt_word_t;

endpackage
