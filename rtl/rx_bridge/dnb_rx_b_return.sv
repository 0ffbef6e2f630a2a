// dnb_rx_b_return: B table and the AXI4 subordinate B return in per-ID order (aclk).
//
// Function: the B crossing queue drains one entry per cycle. A B message of the current epoch
//   (aclk view usable, no loss in this cycle, same epoch) that names a busy write tag which is
//   neither local nor failed and has no B yet is stored in the B table (BRESP, BUSER) and marks
//   the tag arrived; any other B of the current epoch is a message error (ERR_MSG_RSVD, context
//   type and tag); entries of other epochs are dropped. A tag is ready when it is the head of its
//   ID (tracker wr_head), all its W beats have been taken (wr_data_done) and its B arrived or it
//   is answered by the bridge (wr_local or wr_failed). dnb_rx_tag_pick picks one ready tag per
//   cycle (round robin over the tag vector, no search); the pick is loaded into the B output
//   register with BID = the original AWID and BRESP/BUSER from the table when the B arrived,
//   else SLVERR and 0. The B handshake releases the tag to the tracker. A picked tag stays
//   masked until its release. A failed tag answered without a real B counts one slverr_wr.
//   Split writes: a piece tag (wr_piece_last low) is released without an s_axi B; BRESP (worst
//   first), first BUSER and failure kept per ID until the last piece's B, which carries them.
// Latency: B message at the queue head in cycle t: arrived from t + 1, picked in t + 2, BVALID
//   from t + 3 (when the tag is head and its data done).
// Handshakes: AXI4 B valid/ready, valid and payload from registers; the queue is always read.
// Reset: synchronous; no B arrived, nothing picked. The B table is not reset.
module dnb_rx_b_return #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    // aclk link view
    input  logic                                                                   usable,
    input  logic [                      dnb_rx_pkg::EPOCH_W-1:0]                   epoch,
    input  logic                                                                   link_lost,
    // B crossing queue head: {epoch, b_entry_t}
    input  logic                                                                   q_valid,
    output logic                                                                   q_ready,
    input  logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::B_ENTRY_W-1:0]                   q_data,
    // Write tag status from the tracker
    input  logic [                              CFG.wr_tags-1:0]                   wr_busy,
    input  logic [                              CFG.wr_tags-1:0]                   wr_head,
    input  logic [                              CFG.wr_tags-1:0]                   wr_local,
    input  logic [                              CFG.wr_tags-1:0]                   wr_failed,
    input  logic [                              CFG.wr_tags-1:0]                   wr_data_done,
    input  logic [                              CFG.wr_tags-1:0][CFG.axi_id_w-1:0] wr_id,
    // The tag is the last piece of its original AW (all ones without conversion)
    input  logic [                              CFG.wr_tags-1:0]                   wr_piece_last,
    // Release of the returned tag
    output logic                                                                   wr_release_valid,
    output logic [         dnb_pkg::clog2_min1(CFG.wr_tags)-1:0]                   wr_release_tag,
    // AXI4 subordinate B channel
    output logic                                                                   b_valid,
    input  logic                                                                   b_ready,
    output logic [                             CFG.axi_id_w-1:0]                   b_id,
    output logic [                                          1:0]                   b_resp,
    output logic [                           CFG.axi_user_w-1:0]                   b_user,
    // Tags that have a real B (for the link-loss count) and events
    output logic [                              CFG.wr_tags-1:0]                   arrived,
    output logic                                                                   slverr_wr,
    output logic                                                                   msg_error,
    output logic [                    dnb_rx_pkg::MSG_CTX_W-1:0]                   msg_error_context
);

  localparam int unsigned TAGS = CFG.wr_tags;
  localparam int TW = dnb_pkg::clog2_min1(CFG.wr_tags);
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int BE = dnb_rx_pkg::B_ENTRY_W;
  localparam int UW = CFG.axi_user_w;

  if (TAGS > (1 << dnb_rx_pkg::TAG_W)) begin : g_bad_tags
    $error("dnb_rx_b_return: more write tags than the message tag field holds");
  end

  // B intake
  dnb_rx_pkg::b_entry_t                            q_entry;
  logic                 [          EW-1:0]         q_epoch;
  logic                                            head_ok;
  logic                                            tag_in_range;
  logic                 [          TW-1:0]         q_tag;
  logic                                            accept;
  logic                 [        TAGS-1:0]         accept_hit;
  logic                 [        TAGS-1:0]         arrived_q;
  logic                 [        TAGS-1:0]         arrived_d;
  logic                 [        TAGS-1:0][   1:0] resp_q;
  logic                 [        TAGS-1:0][UW-1:0] user_q;

  // Pick and output
  logic                 [        TAGS-1:0]         cand;
  logic                 [        TAGS-1:0]         picked_q;
  logic                 [        TAGS-1:0]         picked_d;
  logic                                            pick_valid;
  logic                 [          TW-1:0]         pick_tag;
  logic                 [        TAGS-1:0]         pick_onehot;
  logic                                            take;
  logic                                            fire;
  logic                 [        TAGS-1:0]         release_hit;
  logic                                            valid_q;
  logic                 [          TW-1:0]         tag_q;
  logic                 [CFG.axi_id_w-1:0]         id_q;
  logic                 [             1:0]         resp_out_q;
  logic                 [          UW-1:0]         user_out_q;
  logic                                            slverr_q;
  logic                                            pick_arrived;
  logic                                            pick_piece_last;
  logic                 [             1:0]         pick_resp;
  logic                                            piece_last_q;

  logic                 [          UW-1:0]         pick_user;
  logic                                            pick_failed;

  // Merge of the earlier pieces of the picked tag's original (merge_any low: none)
  localparam bit CONV = dnb_rx_pkg::conv_ratios(CFG.axi_data_w) > 1;
  localparam int IDS = 1 << CFG.axi_id_w;
  logic          merge_any;
  logic [   1:0] merge_resp;
  logic [UW-1:0] merge_user;
  logic          merge_failed;

  // ---------------------------------------------------------------------------------------------
  // B intake: one entry per cycle, never waiting
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    q_epoch = q_data[BE+:EW];
    q_entry = dnb_rx_pkg::b_entry_t'(q_data[BE-1:0]);
    q_tag = q_entry.tag[TW-1:0];
    tag_in_range = (32'(q_entry.tag) < TAGS);
    head_ok = usable && !link_lost && (q_epoch == epoch);
    accept = q_valid && head_ok && tag_in_range && wr_busy[q_tag] && !wr_local[q_tag] &&
        !wr_failed[q_tag] && !arrived_q[q_tag];
    msg_error = q_valid && head_ok && !accept;
    msg_error_context = dnb_rx_pkg::msg_context(dnb_pkg::MSG_B, q_entry.tag);
    q_ready = 1'b1;
  end

  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      accept_hit[t]  = accept && (q_tag == TW'(t));
      release_hit[t] = fire && (tag_q == TW'(t));
      arrived_d[t]   = arrived_q[t];
      if (accept_hit[t]) begin
        arrived_d[t] = 1'b1;
      end else if (release_hit[t]) begin
        arrived_d[t] = 1'b0;
      end
    end
  end

  // B table: datapath, written by the accepted B of its tag.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      if (accept_hit[t]) begin
        resp_q[t] <= q_entry.resp;
        user_q[t] <= q_entry.user[UW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ready tags and the pick. A tag is masked from its pick until its release; the tracker
  // clears its head and busy flags on the release edge, so it never shows ready again.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cand = wr_head & wr_data_done & (arrived_q | wr_local | wr_failed) & ~picked_q;
  end

  dnb_rx_tag_pick #(
      .N(TAGS)
  ) u_pick (
      .clk   (clk),
      .rst_n (rst_n),
      .cand  (cand),
      .valid (pick_valid),
      .tag   (pick_tag),
      .onehot(pick_onehot),
      .take  (take)
  );

  always_comb begin
    // A piece that is not the last is taken out of the register without an s_axi handshake.
    fire         = valid_q && (b_ready || !piece_last_q);
    take         = pick_valid && (!valid_q || fire);
    picked_d     = (picked_q | (take ? pick_onehot : '0)) & ~release_hit;
    // The pick holds while it waits; its B arrival flag cannot change before its release.
    pick_arrived = |(pick_onehot & arrived_q);
    pick_resp    = pick_arrived ? resp_q[pick_tag] : dnb_pkg::AXI_RESP_SLVERR;
    pick_user    = pick_arrived ? user_q[pick_tag] : '0;
    pick_failed  = !pick_arrived && |(pick_onehot & wr_failed);
  end

  // ---------------------------------------------------------------------------------------------
  // Per-ID merge of split writes (only on a die wide enough to face a narrower partner). The
  // pieces of one AW are consecutive in their ID's order, so each ID has at most one original
  // in merge: a piece's fire stores the merge so far, the last piece's fire ends it. A piece is
  // head only after its predecessor's release edge, so its pick sees the stored merge.
  // ---------------------------------------------------------------------------------------------
  if (CONV) begin : g_merge
    logic [         IDS-1:0]         id_any_q;
    logic [         IDS-1:0][   1:0] id_resp_q;
    logic [         IDS-1:0][UW-1:0] id_user_q;
    logic [         IDS-1:0]         id_failed_q;
    logic [CFG.axi_id_w-1:0]         pick_id;

    always_comb begin
      pick_piece_last = |(pick_onehot & wr_piece_last);
      pick_id         = wr_id[pick_tag];
      merge_any       = id_any_q[pick_id];
      merge_resp      = id_resp_q[pick_id];
      merge_user      = id_user_q[pick_id];
      merge_failed    = id_failed_q[pick_id];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        id_any_q <= '0;
      end else if (fire) begin
        id_any_q[id_q] <= !piece_last_q;
      end
    end

    always_ff @(posedge clk) begin
      if (fire && !piece_last_q) begin
        id_resp_q[id_q]   <= resp_out_q;
        id_user_q[id_q]   <= user_out_q;
        id_failed_q[id_q] <= slverr_q;
      end
    end
  end else begin : g_no_merge
    always_comb begin
      pick_piece_last = 1'b1;
      merge_any       = 1'b0;
      merge_resp      = dnb_pkg::AXI_RESP_EXOKAY;
      merge_user      = '0;
      merge_failed    = 1'b0;
    end

    // Every write is its own original on a die that never faces a narrower partner.
    (* maybe_unused *) logic unused_piece_last;
    assign unused_piece_last = ^wr_piece_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q <= '0;
      picked_q  <= '0;
      valid_q   <= 1'b0;
    end else begin
      arrived_q <= arrived_d;
      picked_q  <= picked_d;
      valid_q   <= take || (valid_q && !fire);
    end
  end

  // Output register: ID, response and user looked up with the one-hot pick.
  always_ff @(posedge clk) begin
    if (take) begin
      tag_q        <= pick_tag;
      id_q         <= wr_id[pick_tag];
      resp_out_q   <= merge_any ? dnb_rx_pkg::resp_merge(merge_resp, pick_resp) : pick_resp;
      user_out_q   <= merge_any ? merge_user : pick_user;
      slverr_q     <= (merge_any && merge_failed) || pick_failed;
      piece_last_q <= pick_piece_last;
    end
  end

  always_comb begin
    b_valid          = valid_q && piece_last_q;
    b_id             = id_q;
    b_resp           = resp_out_q;
    b_user           = user_out_q;
    wr_release_valid = fire;
    wr_release_tag   = tag_q;
    // One count per original write answered SLVERR because of the link.
    slverr_wr        = fire && piece_last_q && slverr_q;
    arrived          = arrived_q;
  end

  (* maybe_unused *) logic unused_b;
  assign unused_b = ^q_entry.user;

endmodule
