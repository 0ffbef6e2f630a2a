// dnb_tx_tracker: write and read tag tracker, driving dnb_tracker_if toward the RX bridge.
//
// Function: one dnb_tx_tag_table per direction (free list, per-ID lists, local and failed flags,
//   original IDs), plus the write data-done flags (set when the last beat of a write leaves the
//   write-data buffer, cleared at the release) and the read lengths (ARLEN per tag). It compares
//   the reorder space a read needs with the RX bridge's unreserved count (rob_space_ok) and shows
//   the handshake of a forwarded read as the reservation. The aclk link view and the manager-port
//   completion reports pass through to the interface. Data-width conversion: each tag is one
//   piece of an original request; the piece records (wr_piece_last, rd_conv) are written at
//   allocation, and toward a narrower partner (narrow_log2 > 0) only tags below the partner's
//   tag count (partner_tags, its RSP_HDR pool) are allocated.
// Latency: status vectors change on the edge after the event (allocation, release, link loss,
//   data done).
// Handshakes: allocations only with *_alloc_ready; releases from the RX bridge only for busy
//   head tags.
// Reset: synchronous; every tag free.
module dnb_tx_tracker #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input logic clk,
    input logic rst_n,
    // Link view
    input logic usable,
    input logic [dnb_tx_pkg::EPOCH_W-1:0] epoch,
    input logic link_lost,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input logic [dnb_pkg::CREDIT_W-1:0] partner_tags,
    // Write allocation (AW acceptance)
    output logic wr_alloc_ready,
    output logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_alloc_tag,
    input logic wr_alloc_valid,
    input logic [CFG.axi_id_w-1:0] wr_alloc_id,
    input logic wr_alloc_local,
    input logic wr_alloc_failed,
    input logic wr_alloc_piece_last,
    // Write data done (last beat out of the write-data buffer)
    input logic wr_data_done_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_data_done_tag,
    // Read allocation (AR acceptance) and reorder reservation
    output logic rd_alloc_ready,
    output logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rd_alloc_tag,
    input logic rd_alloc_valid,
    input logic [CFG.axi_id_w-1:0] rd_alloc_id,
    input logic [7:0] rd_alloc_len,
    input logic rd_alloc_local,
    input logic rd_alloc_failed,
    input dnb_tx_pkg::conv_rd_t rd_alloc_conv,
    input logic rd_forward,
    output logic rob_space_ok,
    // Write tag status for the W path
    output logic [CFG.wr_tags-1:0] wr_local,
    output logic [CFG.wr_tags-1:0] wr_failed,
    output logic [CFG.wr_tags-1:0][CFG.axi_id_w-1:0] wr_id,
    // Manager-port reports
    output logic [CFG.wr_tags-1:0] mgr_wr_stale,
    output logic [CFG.rd_tags-1:0] mgr_rd_stale,
    input logic mgr_b_done,
    input logic [dnb_tx_pkg::MGR_TAG_W-1:0] mgr_b_done_tag,
    input logic mgr_r_done,
    input logic [dnb_tx_pkg::MGR_TAG_W-1:0] mgr_r_done_tag,
    // Toward the RX bridge
    dnb_tracker_if.tx trk
);

  localparam int unsigned WR_TAGS = CFG.wr_tags;
  localparam int unsigned RD_TAGS = CFG.rd_tags;
  localparam int ROB_CNT_W = $clog2(CFG.rob_beats + 1);
  localparam int BEATS_W = 9;  // ARLEN + 1, up to 256
  localparam int CMP_W = (ROB_CNT_W > BEATS_W) ? ROB_CNT_W : BEATS_W;
  localparam logic [CMP_W-1:0] ROB_BEATS = CMP_W'(CFG.rob_beats);
  localparam int WR_TAG_W = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int RD_TAG_W = dnb_pkg::clog2_min1(CFG.rd_tags);

  logic                 [          WR_TAGS-1:0]                   wr_busy;
  logic                 [          WR_TAGS-1:0]                   wr_head;
  logic                 [          WR_TAGS-1:0]                   wr_done_q;
  logic                 [          WR_TAGS-1:0]                   wr_done_d;
  logic                                                           wr_done_valid_q;
  logic                                                           wr_alloc_valid_q;
  logic                 [         WR_TAG_W-1:0]                   wr_alloc_tag_q;
  logic                                                           rd_alloc_valid_q;
  logic                 [         RD_TAG_W-1:0]                   rd_alloc_tag_q;
  logic                 [         WR_TAG_W-1:0]                   wr_done_tag_q;
  logic                 [          RD_TAGS-1:0]                   rd_busy;
  logic                 [          RD_TAGS-1:0]                   rd_head;
  logic                 [          RD_TAGS-1:0]                   rd_local;
  logic                 [          RD_TAGS-1:0]                   rd_failed;
  logic                 [          RD_TAGS-1:0][CFG.axi_id_w-1:0] rd_id;
  logic                 [          RD_TAGS-1:0][             7:0] rd_len_q;
  logic                                                           wr_promote_valid;
  logic                 [         WR_TAG_W-1:0]                   wr_promote_tag;
  logic                                                           rd_promote_valid;
  logic                 [         RD_TAG_W-1:0]                   rd_promote_tag;
  logic                 [            CMP_W-1:0]                   rd_beats;
  logic                 [            CMP_W-1:0]                   rsv_slots;
  logic                                                           limit_on;
  logic                 [$clog2(WR_TAGS+1)-1:0]                   wr_limit;
  logic                 [$clog2(RD_TAGS+1)-1:0]                   rd_limit;
  logic                 [          WR_TAGS-1:0]                   wr_piece_last_q;
  dnb_tx_pkg::conv_rd_t [          RD_TAGS-1:0]                   rd_conv_q;

  // Reorder reservation of a read: min(ARLEN + 1, rob_beats) slots, taken at the handshake of a
  // forwarded read; a longer read runs with the whole buffer (chapter "Protocol layer", R3).
  always_comb begin
    rd_beats     = CMP_W'(rd_alloc_len) + CMP_W'(1'b1);
    rsv_slots    = (rd_beats > ROB_BEATS) ? ROB_BEATS : rd_beats;
    rob_space_ok = (CMP_W'(trk.rob_free) >= rsv_slots);
  end

  // Tag limit toward a narrower partner: its tag count, never above the local one. The partner's
  // pool is at least 1 (configuration check), and the limit is off while the link is down.
  always_comb begin
    limit_on = (narrow_log2 != '0);
    wr_limit = (32'(partner_tags) < WR_TAGS) ? $bits(wr_limit)'(partner_tags) :
        $bits(wr_limit)'(WR_TAGS);
    rd_limit = (32'(partner_tags) < RD_TAGS) ? $bits(rd_limit)'(partner_tags) :
        $bits(rd_limit)'(RD_TAGS);
  end

  dnb_tx_tag_table #(
      .TAGS(WR_TAGS),
      .ID_W(CFG.axi_id_w)
  ) u_wr_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_ready  (wr_alloc_ready),
      .alloc_tag    (wr_alloc_tag),
      .alloc_valid  (wr_alloc_valid),
      .alloc_id     (wr_alloc_id),
      .alloc_local  (wr_alloc_local),
      .alloc_failed (wr_alloc_failed),
      .limit_on     (limit_on),
      .limit        (wr_limit),
      .link_lost    (link_lost),
      .release_valid(trk.wr_release_valid),
      .release_tag  (trk.wr_release_tag),
      .busy         (wr_busy),
      .head         (wr_head),
      .local_answer (wr_local),
      .failed       (wr_failed),
      .id           (wr_id),
      .promote_valid(wr_promote_valid),
      .promote_tag  (wr_promote_tag)
  );

  dnb_tx_tag_table #(
      .TAGS(RD_TAGS),
      .ID_W(CFG.axi_id_w)
  ) u_rd_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_ready  (rd_alloc_ready),
      .alloc_tag    (rd_alloc_tag),
      .alloc_valid  (rd_alloc_valid),
      .alloc_id     (rd_alloc_id),
      .alloc_local  (rd_alloc_local),
      .alloc_failed (rd_alloc_failed),
      .limit_on     (limit_on),
      .limit        (rd_limit),
      .link_lost    (link_lost),
      .release_valid(trk.rd_release_valid),
      .release_tag  (trk.rd_release_tag),
      .busy         (rd_busy),
      .head         (rd_head),
      .local_answer (rd_local),
      .failed       (rd_failed),
      .id           (rd_id),
      .promote_valid(rd_promote_valid),
      .promote_tag  (rd_promote_tag)
  );

  // Write data done: set by the last beat leaving the buffer, cleared at the release. The two never
  // meet: a write is released only after its data done.
  always_comb begin
    for (int unsigned t = 0; t < WR_TAGS; t++) begin
      wr_done_d[t] = wr_done_q[t];
      if (trk.wr_release_valid && (trk.wr_release_tag == WR_TAG_W'(t))) begin
        wr_done_d[t] = 1'b0;
      end else if (wr_data_done_valid && (wr_data_done_tag == WR_TAG_W'(t))) begin
        wr_done_d[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_done_q       <= '0;
      wr_done_valid_q <= 1'b0;
    end else begin
      wr_done_q       <= wr_done_d;
      wr_done_valid_q <= wr_data_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_data_done_valid) begin
      wr_done_tag_q <= wr_data_done_tag;
    end
  end

  // Allocation events toward the RX bridge, aligned with the status vectors.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_alloc_valid_q <= 1'b0;
      rd_alloc_valid_q <= 1'b0;
    end else begin
      wr_alloc_valid_q <= wr_alloc_valid;
      rd_alloc_valid_q <= rd_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_alloc_valid) begin
      wr_alloc_tag_q <= wr_alloc_tag;
    end
    if (rd_alloc_valid) begin
      rd_alloc_tag_q <= rd_alloc_tag;
    end
  end

  // Read lengths and piece records: datapath, written at allocation (the RX bridge reads them only
  // for busy tags).
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < RD_TAGS; t++) begin
      if (rd_alloc_valid && (rd_alloc_tag == RD_TAG_W'(t))) begin
        rd_len_q[t]  <= rd_alloc_len;
        rd_conv_q[t] <= rd_alloc_conv;
      end
    end
    for (int unsigned t = 0; t < WR_TAGS; t++) begin
      if (wr_alloc_valid && (wr_alloc_tag == WR_TAG_W'(t))) begin
        wr_piece_last_q[t] <= wr_alloc_piece_last;
      end
    end
  end

  // Interface outputs
  always_comb begin
    trk.link_usable      = usable;
    trk.link_lost        = link_lost;
    trk.epoch            = epoch;
    trk.narrow_log2      = narrow_log2;
    trk.wr_piece_last    = wr_piece_last_q & wr_busy;
    trk.rd_conv          = rd_conv_q;
    trk.wr_busy          = wr_busy;
    trk.wr_head          = wr_head;
    trk.wr_local         = wr_local;
    trk.wr_failed        = wr_failed;
    trk.wr_data_done     = wr_done_q;
    trk.wr_id            = wr_id;
    trk.wr_promote_valid = wr_promote_valid;
    trk.wr_promote_tag   = wr_promote_tag;
    trk.wr_alloc_valid   = wr_alloc_valid_q;
    trk.wr_alloc_tag     = wr_alloc_tag_q;
    trk.rd_alloc_valid   = rd_alloc_valid_q;
    trk.rd_alloc_tag     = rd_alloc_tag_q;
    trk.wr_done_valid    = wr_done_valid_q;
    trk.wr_done_tag      = wr_done_tag_q;
    trk.rd_busy          = rd_busy;
    trk.rd_head          = rd_head;
    trk.rd_local         = rd_local;
    trk.rd_failed        = rd_failed;
    trk.rd_id            = rd_id;
    trk.rd_len           = rd_len_q;
    trk.rd_promote_valid = rd_promote_valid;
    trk.rd_promote_tag   = rd_promote_tag;
    trk.rsv_valid        = rd_forward;
    trk.rsv_tag          = rd_alloc_tag;
    trk.rsv_slots        = ROB_CNT_W'(rsv_slots);
    trk.mgr_b_done       = mgr_b_done;
    trk.mgr_b_done_tag   = mgr_b_done_tag;
    trk.mgr_r_done       = mgr_r_done;
    trk.mgr_r_done_tag   = mgr_r_done_tag;
    mgr_wr_stale         = trk.mgr_wr_stale;
    mgr_rd_stale         = trk.mgr_rd_stale;
  end

endmodule
