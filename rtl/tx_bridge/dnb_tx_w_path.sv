// dnb_tx_w_path: s_axi W intake, narrow-beat conversion, write-data buffer and W message build.
//
// Function: the W intake queue holds {tag, piece descriptor} of every accepted write piece whose
//   beats are not all taken, in AW order. Each s_axi beat belongs to the piece at the queue head
//   and becomes one narrow beat per chunk it covers (chapter "Protocol layer", DW7 and DW12): the
//   chunks from that of the beat's address to the last of its 2^AWSIZE bytes, one per cycle, each
//   moved to the low byte lanes with its strobes (compact form); WREADY rises with the last chunk.
//   At ratio 1 every beat is one chunk and passes unchanged. Framing is by count (the piece's
//   beats; a WLAST that disagrees with the original's count is reported once per original as
//   ERR_AXI_RULE rule 0). Narrow beats go through dnb_tx_wdb (bypass when empty). At its output a
//   beat of a write that is local, failed, or in a cycle without send_ok is discarded; any other
//   becomes a W message of its narrow length (strobe units only when its strobes are not all
//   ones) with the aclk epoch in the W crossing queue. When the last beat of a piece leaves the
//   buffer, data_done names its tag.
// Latency: buffer empty: the s_axi handshake of a one-chunk beat on edge t, queue write on t + 1.
// Handshakes: s_axi W valid/ready (WREADY from registers only; the beat is read while it waits,
//   as AXI4 keeps it stable). The queue write is an enable of a cycle with the queue's ready high.
// Reset: synchronous; intake queue and buffer empty, beat and chunk counts 0.
module dnb_tx_w_path #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input logic clk,
    input logic rst_n,
    // Domain state
    input logic run,
    input logic send_ok,
    input logic [dnb_tx_pkg::EPOCH_W-1:0] epoch,
    // W intake queue write at AW acceptance
    output logic wiq_ready,
    input logic wiq_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wiq_tag,
    input dnb_tx_pkg::conv_w_t wiq_desc,
    // AXI4 subordinate W channel
    input logic s_axi_wvalid,
    output logic s_axi_wready,
    input logic [CFG.axi_data_w-1:0] s_axi_wdata,
    input logic [CFG.axi_data_w/8-1:0] s_axi_wstrb,
    input logic s_axi_wlast,
    input logic [CFG.axi_user_w-1:0] s_axi_wuser,
    // Tracker status of the write tags
    input logic [CFG.wr_tags-1:0] tag_local,
    input logic [CFG.wr_tags-1:0] tag_failed,
    input logic [CFG.wr_tags-1:0][CFG.axi_id_w-1:0] tag_id,
    // Last beat of a write out of the buffer
    output logic data_done_valid,
    output logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] data_done_tag,
    // W crossing queue
    input logic fifo_ready,
    output logic fifo_valid,
    output logic [dnb_tx_pkg::entry_w(dnb_tx_pkg::w_units(CFG.axi_data_w))-1:0] fifo_data,
    // WLAST rule report
    output logic rule_valid,
    output logic [dnb_tx_pkg::RULE_CTX_W-1:0] rule_context
);

  localparam int TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int DATA_W = CFG.axi_data_w;
  localparam int STRB_W = CFG.axi_data_w / 8;
  localparam int USER_W = CFG.axi_user_w;
  localparam int STRB_UNITS_W = dnb_tx_pkg::mask_units(CFG.axi_data_w) * dnb_pkg::UNIT_W;
  localparam int LEN_W = 8;
  localparam int CA_W = dnb_tx_pkg::CONV_ADDR_W;
  localparam logic [2:0] LOG2_BEAT = dnb_tx_pkg::max_axi_size(CFG.axi_data_w);
  localparam int CHUNK_W = dnb_pkg::NARROW_LOG2_W;  // chunk index within a beat: 0..3
  localparam int Q_DATA = DATA_W / 4;  // a quarter beat: the offset step of a chunk
  localparam int Q_STRB = STRB_W / 4;
  localparam logic [CA_W:0] BEAT_MASK = (CA_W + 1)'(STRB_W - 1);

  if (CFG.wdb_beats < 2) begin : g_bad_wdb
    $error("dnb_tx_w_path: wdb_beats must be at least 2");
  end

  // One beat in the write-data buffer.
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [CHUNK_W-1:0] narrow;        // log2 of the local over the narrow beat width
    logic               last;
    logic               strb_present;
    logic [USER_W-1:0]  user;
    logic [STRB_W-1:0]  strb;
    logic [DATA_W-1:0]  data;
  } beat_t;

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    dnb_tx_pkg::conv_w_t desc;
  } wiq_entry_t;

  // Intake
  wiq_entry_t                                  wiq_head;
  logic                                        wiq_head_valid;
  logic                                        wiq_pop;
  // The intake queue's occupancy is not needed.
  (* maybe_unused *)logic            [$clog2(CFG.wr_tags+1)-1:0] unused_wiq_count;
  logic            [                LEN_W-1:0] beat_cnt_q;
  logic            [                LEN_W-1:0] beat_cnt_d;
  logic                                        mismatch_q;
  logic                                        mismatch_d;
  logic                                        counted_last;
  logic                                        piece_end;
  logic                                        push;
  logic            [                 CA_W-1:0] addr_q;
  logic            [                 CA_W-1:0] beat_addr;
  logic            [                 CA_W-1:0] size_mask;
  logic            [                 CA_W-1:0] aligned;
  logic            [                 CA_W-1:0] next_addr;
  logic            [                   CA_W:0] beat_end;
  logic            [              CHUNK_W-1:0] narrow;
  logic            [              CHUNK_W-1:0] chunk_first;
  logic            [              CHUNK_W-1:0] chunk_final;
  logic            [              CHUNK_W-1:0] chunk;
  logic            [              CHUNK_W-1:0] chunk_q;
  logic                                        mid_beat_q;
  logic                                        chunk_last;
  logic            [              CHUNK_W-1:0] quarter;
  logic            [               DATA_W-1:0] data_shift;
  logic            [               STRB_W-1:0] strb_shift;
  logic            [               DATA_W-1:0] data_compact;
  logic            [               STRB_W-1:0] strb_compact;
  logic                                        strb_full;
  logic                                        w_fire;
  logic                                        wlast_wrong;
  logic                                        wdb_in_ready;
  logic            [                      7:0] id_field;
  beat_t                                       in_beat;

  // Output
  logic                                        wdb_out_valid;
  logic                                        wdb_out_ready;
  beat_t                                       out_beat;
  logic                                        discard;
  logic                                        leave;
  dnb_pkg::w_hdr_t                             hdr;
  logic            [         STRB_UNITS_W-1:0] strb_units;
  logic            [  DATA_W+STRB_UNITS_W-1:0] body;

  // ---------------------------------------------------------------------------------------------
  // W intake queue: one entry per accepted write whose beats are incomplete (at most wr_tags)
  // ---------------------------------------------------------------------------------------------
  dnb_fifo_sync #(
      .WIDTH($bits(wiq_entry_t)),
      .DEPTH(CFG.wr_tags)
  ) u_wiq (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wiq_valid),
      .wr_ready(wiq_ready),
      .wr_data ({wiq_tag, wiq_desc}),
      .rd_valid(wiq_head_valid),
      .rd_ready(wiq_pop),
      .rd_data (wiq_head),
      .count   (unused_wiq_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Beat address and chunks. Addresses are kept modulo the widest beat: the chunk of a byte is
  // (address mod beat bytes) >> chunk_log2. A beat spans the chunks from that of its address to
  // that of the last byte of its 2^AWSIZE bytes (one chunk for an unsplit write).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    beat_addr = (beat_cnt_q == '0) ? wiq_head.desc.addr_lo : addr_q;
    size_mask = CA_W'((8'd1 << wiq_head.desc.size) - 8'd1);
    aligned = beat_addr & ~size_mask;
    beat_end = ((CA_W + 1)'(aligned) & BEAT_MASK) + (CA_W + 1)'(size_mask);
    chunk_first = CHUNK_W'(((CA_W + 1)'(beat_addr) & BEAT_MASK) >> wiq_head.desc.chunk_log2);
    chunk_final = CHUNK_W'(beat_end >> wiq_head.desc.chunk_log2);
    chunk = mid_beat_q ? chunk_q : chunk_first;
    chunk_last = (chunk == chunk_final);
    narrow = CHUNK_W'(LOG2_BEAT - wiq_head.desc.chunk_log2);
    // Next beat: INCR steps by the size from the aligned address, WRAP within its region (the
    // mask), FIXED stays.
    next_addr = (beat_addr & ~wiq_head.desc.wrap_mask) |
        ((aligned + size_mask + CA_W'(1'b1)) & wiq_head.desc.wrap_mask);
    if (wiq_head.desc.fixed) begin
      next_addr = beat_addr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Intake: framing by count, WLAST check against the original's count, buffer entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    s_axi_wready               = run && wiq_head_valid && wdb_in_ready && chunk_last;
    push                       = run && wiq_head_valid && wdb_in_ready && s_axi_wvalid;
    w_fire                     = s_axi_wvalid && s_axi_wready;
    piece_end                  = (beat_cnt_q == wiq_head.desc.wide_len);
    counted_last               = piece_end && wiq_head.desc.piece_last;
    wiq_pop                    = w_fire && piece_end;
    wlast_wrong                = (s_axi_wlast != counted_last);
    rule_valid                 = w_fire && counted_last && (mismatch_q || wlast_wrong);
    id_field                   = '0;
    id_field[CFG.axi_id_w-1:0] = tag_id[wiq_head.tag];
    rule_context               = dnb_tx_pkg::rule_context(dnb_tx_pkg::RULE_WLAST, 1'b1, id_field);
  end

  always_comb begin
    beat_cnt_d = beat_cnt_q;
    mismatch_d = mismatch_q;
    if (w_fire) begin
      beat_cnt_d = piece_end ? '0 : beat_cnt_q + 1'b1;
      mismatch_d = !counted_last && (mismatch_q || wlast_wrong);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_cnt_q <= '0;
      mismatch_q <= 1'b0;
      mid_beat_q <= 1'b0;
      chunk_q    <= '0;
    end else begin
      beat_cnt_q <= beat_cnt_d;
      mismatch_q <= mismatch_d;
      if (push) begin
        mid_beat_q <= !chunk_last;
        chunk_q    <= chunk + CHUNK_W'(1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      addr_q <= next_addr;
    end
  end

  // Compact form: the chunk moved to the low lanes (its offset is a whole number of quarter
  // beats), the lanes above the narrow width cleared.
  always_comb begin
    quarter = CHUNK_W'(chunk << (CHUNK_W'(2'd2) - narrow));
    case (quarter)
      2'd1: begin
        data_shift = s_axi_wdata >> Q_DATA;
        strb_shift = s_axi_wstrb >> Q_STRB;
      end
      2'd2: begin
        data_shift = s_axi_wdata >> (2 * Q_DATA);
        strb_shift = s_axi_wstrb >> (2 * Q_STRB);
      end
      2'd3: begin
        data_shift = s_axi_wdata >> (3 * Q_DATA);
        strb_shift = s_axi_wstrb >> (3 * Q_STRB);
      end
      default: begin
        data_shift = s_axi_wdata;
        strb_shift = s_axi_wstrb;
      end
    endcase
    data_compact = data_shift;
    strb_compact = strb_shift;
    strb_full    = &s_axi_wstrb;
    case (narrow)
      2'd1: begin
        data_compact[DATA_W-1:DATA_W/2] = '0;
        strb_compact[STRB_W-1:STRB_W/2] = '0;
        strb_full                       = &strb_shift[STRB_W/2-1:0];
      end
      2'd2: begin
        data_compact[DATA_W-1:Q_DATA] = '0;
        strb_compact[STRB_W-1:Q_STRB] = '0;
        strb_full                     = &strb_shift[Q_STRB-1:0];
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    in_beat.tag          = wiq_head.tag;
    in_beat.narrow       = narrow;
    in_beat.last         = piece_end && chunk_last;
    in_beat.strb_present = !strb_full;
    in_beat.user         = s_axi_wuser;
    in_beat.strb         = strb_compact;
    in_beat.data         = data_compact;
  end

  dnb_tx_wdb #(
      .WIDTH($bits(beat_t)),
      .DEPTH(CFG.wdb_beats)
  ) u_wdb (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (wdb_in_ready),
      .in_data  (in_beat),
      .out_valid(wdb_out_valid),
      .out_ready(wdb_out_ready),
      .out_data (out_beat)
  );

  // ---------------------------------------------------------------------------------------------
  // Output: discard or build the W message. A tag is reused only after data_done, so the flags
  // looked up here belong to the write that owns the beat.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    discard         = !send_ok || tag_local[out_beat.tag] || tag_failed[out_beat.tag];
    wdb_out_ready   = discard || fifo_ready;
    leave           = wdb_out_valid && wdb_out_ready;
    fifo_valid      = wdb_out_valid && !discard && fifo_ready;
    data_done_valid = leave && out_beat.last;
    data_done_tag   = out_beat.tag;
  end

  always_comb begin
    hdr                  = '0;
    hdr.msg_type         = dnb_pkg::MSG_W;
    hdr.last             = out_beat.last;
    hdr.strb_present     = out_beat.strb_present;
    hdr.tag              = dnb_pkg::TAG_FIELD_W'(out_beat.tag);
    hdr.user[USER_W-1:0] = out_beat.user;
    strb_units           = '0;
    if (out_beat.strb_present) begin
      strb_units[STRB_W-1:0] = out_beat.strb;
    end
  end

  // Units as on the link: header, the narrow beat's data units, then its strobe units (the data
  // lanes above the narrow width are 0 in compact form).
  always_comb begin
    case (out_beat.narrow)
      2'd1:
      body = (DATA_W + STRB_UNITS_W)'(out_beat.data) |
          ((DATA_W + STRB_UNITS_W)'(strb_units) << (DATA_W / 2));
      2'd2:
      body = (DATA_W + STRB_UNITS_W)'(out_beat.data) |
          ((DATA_W + STRB_UNITS_W)'(strb_units) << (DATA_W / 4));
      default: body = {strb_units, out_beat.data};
    endcase
    fifo_data = {epoch, body, hdr};
  end

endmodule
