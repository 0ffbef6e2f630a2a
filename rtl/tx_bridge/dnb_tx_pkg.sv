// dnb_tx_pkg: definitions local to the protocol TX bridge.
// Holds the layout of the entries of the aclk-to-lclk crossing queues (one queue per message kind,
// each entry the epoch of its writer and the message units), the link status word that crosses
// from lclk to aclk, the event word that crosses back, and the AXI rule check of the chapter
// "Protocol layer" (section "AXI rule checks"). Message layouts themselves are dnb_pkg's.
package dnb_tx_pkg;

  // Epoch carried by every crossing entry; equal to dnb_link_if's EPOCH_W.
  localparam int EPOCH_W = 4;

  // Units of the fixed-length messages.
  localparam int AX_UNITS = 2;
  localparam int B_UNITS = 1;

  // Manager-port ID width: m_axi IDs are the partner's tags in the 8-bit message tag field; the
  // tables behind them are sized by the tag counts of the configuration.
  localparam int MGR_TAG_W = dnb_pkg::TAG_FIELD_W;

  // Data units and strobe (keep) units of one beat of the given AXI data width.
  function automatic int beat_units(int axi_data_w);
    return axi_data_w / dnb_pkg::UNIT_W;
  endfunction

  function automatic int mask_units(int axi_data_w);
    return (axi_data_w / 8 + dnb_pkg::UNIT_W - 1) / dnb_pkg::UNIT_W;
  endfunction

  // Longest W message: header, data units, strobe units.
  function automatic int w_units(int axi_data_w);
    return 1 + beat_units(axi_data_w) + mask_units(axi_data_w);
  endfunction

  // R message: header and data units.
  function automatic int r_units(int axi_data_w);
    return 1 + beat_units(axi_data_w);
  endfunction

  // Longest stream message: header, data, keep and strobe units.
  function automatic int s_units(int axi_data_w);
    return 1 + beat_units(axi_data_w) + 2 * mask_units(axi_data_w);
  endfunction

  // Width of a crossing entry holding a message of the given number of units.
  function automatic int entry_w(int num_units);
    return EPOCH_W + num_units * dnb_pkg::UNIT_W;
  endfunction

  // Link status word, lclk to aclk (crossing X7 of the chapter "Clocks, resets and crossings").
  // narrow_log2 and partner_tags (the partner's RSP_HDR pool: the tag limit toward a narrower
  // partner) are fixed while link_up is high and change in the same word as link_up.
  typedef struct packed {
    logic link_up;
    logic width_mismatch;
    logic [EPOCH_W-1:0] epoch;
    logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2;
    logic [dnb_pkg::CREDIT_W-1:0] partner_tags;
  } link_word_t;

  // Data-width conversion of a mixed pair (chapter "Protocol layer", section "Data-width
  // conversion"). On a link whose partner is narrower (dnb_link_if.narrow_log2 > 0) every W, R and
  // stream beat inside the bridges is in compact form: its bytes sit in the low partner-width byte
  // lanes. The records below travel beside a tag so that the far end of a request can undo the
  // compaction and merge the pieces of a split request.
  localparam int CONV_ADDR_W = 7;  // byte offset within the widest beat (1024 bits)

  // Requester side, per read tag (TX bridge to RX bridge): how the piece sent under this tag maps
  // onto the original s_axi read.
  typedef struct packed {
    logic piece_last;  // last piece of its original request: RLAST of the original follows it
    logic [2:0] size;  // ARSIZE of the piece as sent on the link
    logic [2:0] orig_size;  // ARSIZE of the original s_axi request
    logic [1:0] burst;  // ARBURST of the piece
    logic [CONV_ADDR_W-1:0] addr_lo;  // start address of the piece, bits [CONV_ADDR_W-1:0]
  } conv_rd_t;

  // Requester side, per write piece (AW split to W path): how the original W beats that the piece
  // covers become narrow beats. Beat addresses are kept modulo the widest beat (CONV_ADDR_W bits);
  // chunk_log2 is log2 of the partner's beat bytes (the local beat's at ratio 1, so that every
  // beat is one chunk and passes unchanged).
  typedef struct packed {
    logic [7:0] wide_len;  // original beats of the piece, minus 1
    logic [CONV_ADDR_W-1:0] addr_lo;  // address of the piece's first original beat
    logic [2:0] size;  // AWSIZE of the original, at most chunk_log2 for an unsplit write
    logic fixed;  // FIXED original: every beat at addr_lo
    logic [CONV_ADDR_W-1:0] wrap_mask;  // wrap region bytes minus 1 (all ones: no wrap)
    logic [2:0] chunk_log2;  // log2 of the narrow beat bytes
    logic piece_last;  // last piece of its original (the WLAST check ends with it)
  } conv_w_t;

  // Manager side, per partner tag (RX bridge to TX bridge): the m_axi read issued under this tag,
  // so that its R beats can be compacted before they are sent.
  typedef struct packed {
    logic [7:0] len;  // ARLEN issued on m_axi (the wrap region of a WRAP burst)
    logic [2:0] size;  // ARSIZE issued on m_axi
    logic [1:0] burst;  // ARBURST issued on m_axi
    logic [CONV_ADDR_W-1:0] addr_lo;  // ARADDR bits [CONV_ADDR_W-1:0]
  } conv_mgr_t;

  // AXI rule numbers of the chapter "Protocol layer"; 0 names a WLAST that disagrees with AWLEN.
  localparam int RULE_W = 4;
  localparam logic [RULE_W-1:0] RULE_WLAST = 4'd0;
  localparam logic [RULE_W-1:0] RULE_BURST_RSVD = 4'd1;
  localparam logic [RULE_W-1:0] RULE_WRAP = 4'd2;
  localparam logic [RULE_W-1:0] RULE_LEN = 4'd3;
  localparam logic [RULE_W-1:0] RULE_SIZE = 4'd4;
  localparam logic [RULE_W-1:0] RULE_4KB = 4'd5;

  localparam logic [1:0] AXI_BURST_RSVD = 2'b11;
  localparam int PAGE_OFFSET_W = 12;  // 4 KB boundary
  localparam int PAGE_SUM_W = 17;  // offset (12 bits) plus burst bytes (up to 256 x 128)
  localparam logic [PAGE_SUM_W-1:0] PAGE_BYTES = 17'd4096;

  // Result of the AXI rule check of one AW or AR.
  typedef struct packed {
    logic error;
    logic [RULE_W-1:0] rule;  // lowest failing rule number
  } rule_result_t;

  // log2 of the bytes of one data beat: the largest legal AxSIZE.
  function automatic logic [2:0] max_axi_size(int axi_data_w);
    return 3'(unsigned'($clog2(axi_data_w / 8)));
  endfunction

  // AXI rule check. Only the address bits below the 4 KB boundary matter; max_size is
  // max_axi_size() of the configuration.
  function automatic rule_result_t axi_rule_check(logic [2:0] max_size,
                                                  logic [PAGE_OFFSET_W-1:0] addr, logic [7:0] len,
                                                  logic [2:0] size, logic [1:0] burst);
    rule_result_t                     result;
    logic         [PAGE_OFFSET_W-1:0] size_mask;
    logic         [   PAGE_SUM_W-1:0] burst_bytes;
    logic         [PAGE_OFFSET_W-1:0] aligned_addr;
    logic         [   PAGE_SUM_W-1:0] burst_end;
    logic                             len_is_wrap;
    logic                             bad_burst;
    logic                             bad_wrap;
    logic                             bad_len;
    logic                             bad_size;
    logic                             bad_4kb;
    size_mask = PAGE_OFFSET_W'((13'd1 << size) - 13'd1);
    burst_bytes = (PAGE_SUM_W'(len) + PAGE_SUM_W'(1'b1)) << size;
    aligned_addr = addr & ~size_mask;
    burst_end = PAGE_SUM_W'(aligned_addr) + burst_bytes;
    len_is_wrap = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    bad_burst = (burst == AXI_BURST_RSVD);
    bad_wrap = (burst == dnb_pkg::AXI_BURST_WRAP) && (!len_is_wrap || ((addr & size_mask) != '0));
    bad_len = (burst != dnb_pkg::AXI_BURST_INCR) && (len > 8'd15);
    bad_size = (size > max_size);
    bad_4kb = (burst == dnb_pkg::AXI_BURST_INCR) && (burst_end > PAGE_BYTES);
    result.error = bad_burst || bad_wrap || bad_len || bad_size || bad_4kb;
    if (bad_burst) begin
      result.rule = RULE_BURST_RSVD;
    end else if (bad_wrap) begin
      result.rule = RULE_WRAP;
    end else if (bad_len) begin
      result.rule = RULE_LEN;
    end else if (bad_size) begin
      result.rule = RULE_SIZE;
    end else if (bad_4kb) begin
      result.rule = RULE_4KB;
    end else begin
      result.rule = RULE_WLAST;
    end
    return result;
  endfunction

  // Context of an ERR_AXI_RULE report: [3:0] rule, [4] write, [15:8] AXI ID.
  localparam int RULE_CTX_W = 16;
  function automatic logic [RULE_CTX_W-1:0] rule_context(logic [RULE_W-1:0] rule, logic is_write,
                                                         logic [7:0] axi_id);
    return {axi_id, 3'b000, is_write, rule};
  endfunction

  // Event counts accumulated in aclk and sent to lclk in one word (crossing X8, TX part).
  localparam int EVT_CNT_W = 7;
  typedef struct packed {
    logic [EVT_CNT_W-1:0] axi_rule_errors;
    logic [EVT_CNT_W-1:0] stream_drops;
    logic report_valid;  // an ERR_AXI_RULE report rides along
    logic [RULE_CTX_W-1:0] report_context;
  } evt_word_t;

endpackage
