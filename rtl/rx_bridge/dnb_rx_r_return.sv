// dnb_rx_r_return: AXI4 subordinate R return in per-ID order, one burst at a time (aclk).
// Function: a read tag is ready when it is the head of its ID (tracker rd_head) and its first beat
//   is in the reorder buffer, or it is answered by the bridge (rd_local or rd_failed).
//   dnb_rx_tag_pick picks one ready tag (round robin, no search); the pick becomes the active burst
//   when the previous one has issued its last beat, so bursts never interleave. For the active
//   burst, each cycle with room in the output queue issues one beat: the tag's next beat from the
//   reorder buffer, else the R queue head when it is the tag's next beat (bypass), else, for a
//   local or failed read, a beat with RRESP = SLVERR, RDATA = 0, RUSER = 0. A queue head that is
//   the first beat of a head tag, with no tag picked, starts its burst at once when no burst is
//   active (direct start), or is staged in a register behind the active burst and starts it right
//   after that burst, before the pick (one staged beat at a time). RID = the original ARID; RLAST
//   on beat ARLEN (counted). A failed read returns the beats it has, then SLVERR beats (one
//   slverr_rd). Each issued beat of a reserved read frees one reserved slot while at most rob_beats
//   of its beats remain. The R handshake with RLAST releases the tag; a picked tag stays masked
//   until then. Each beat carries its conversion record (burst rules) to dnb_rx_r_pack.
// Latency: a beat issued in t (RAM read or bypass) is in the output queue at t + 1, RVALID t + 2.
// Handshakes: AXI4 R valid/ready from a two-entry output queue (dnb_fifo_sync), a beat issued
//   only when the queue will have room (one beat per cycle); deq_* to the reorder buffer, the
//   active tag also one-hot, and deq_load with deq_load_onehot when a new active tag loads.
// Reset: synchronous; no active or staged burst, output queue empty. Data registers not reset.
module dnb_rx_r_return #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset (aclk)
    input logic clk,
    input logic rst_n,
    // Read tag status from the tracker
    input logic [CFG.rd_tags-1:0] rd_head,
    input logic [CFG.rd_tags-1:0] rd_local,
    input logic [CFG.rd_tags-1:0] rd_failed,
    input logic [CFG.rd_tags-1:0][CFG.axi_id_w-1:0] rd_id,
    input logic [CFG.rd_tags-1:0][7:0] rd_len,
    // Data-width conversion per tag: the piece's record and the ratio it was split for
    input dnb_tx_pkg::conv_rd_t [CFG.rd_tags-1:0] rd_conv,
    input logic [CFG.rd_tags-1:0][dnb_pkg::NARROW_LOG2_W-1:0] rd_ratio,
    // Release of the returned tag
    output logic rd_release_valid,
    output logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rd_release_tag,
    // Reorder buffer
    input logic [CFG.rd_tags-1:0] has_beat,
    input logic [CFG.rd_tags-1:0] reserved,
    output logic deq_valid,
    output logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] deq_tag,
    output logic [CFG.rd_tags-1:0] deq_onehot,
    output logic deq_load,
    output logic [CFG.rd_tags-1:0] deq_load_onehot,
    output logic rsv_release,
    input logic [CFG.axi_data_w+2+CFG.axi_user_w-1:0] rdata,
    // Reorder buffer bypass: the R queue head beat, taken with bypass
    input logic byp_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] byp_tag,
    input logic [CFG.axi_data_w+2+CFG.axi_user_w-1:0] byp_data,
    output logic bypass,
    // AXI4 subordinate R channel
    output logic r_valid,
    input logic r_ready,
    output logic [CFG.axi_id_w-1:0] r_id,
    output logic [CFG.axi_data_w-1:0] r_data,
    output logic [1:0] r_resp,
    output logic r_last,
    output logic [CFG.axi_user_w-1:0] r_user,
    // Event: a read burst answered with SLVERR beats because of the link
    output logic slverr_rd
);

  localparam int unsigned TAGS = CFG.rd_tags;
  localparam int TW = dnb_pkg::clog2_min1(CFG.rd_tags);
  localparam int IDW = CFG.axi_id_w;
  localparam int DW = CFG.axi_data_w;
  localparam int UW = CFG.axi_user_w;
  localparam int SLOT_DW = DW + 2 + UW;
  localparam int LEFT_W = 9;  // beats of a burst, up to 256
  localparam logic [LEFT_W-1:0] ROB_BEATS = LEFT_W'(CFG.rob_beats);

  // One output queue entry: {RDATA, RRESP, RUSER, conversion record, RID, RLAST, tag}
  typedef struct packed {
    logic [SLOT_DW-1:0]  beat;
    dnb_rx_pkg::r_conv_t conv;
    logic [IDW-1:0]      id;
    logic                last;
    logic [TW-1:0]       tag;
  } out_t;

  localparam int OUT_W = $bits(out_t);

  // Conversion state of the active burst (AxLEN[3:0] is all a WRAP burst's address needs)
  typedef struct packed {
    logic [dnb_pkg::NARROW_LOG2_W-1:0] ratio;
    dnb_tx_pkg::conv_rd_t rec;
    logic [3:0] len;
  } burst_conv_t;

  function automatic burst_conv_t burst_conv(
      dnb_tx_pkg::conv_rd_t rec, logic [dnb_pkg::NARROW_LOG2_W-1:0] ratio, logic [3:0] len);
    burst_conv_t b;
    b.ratio = ratio;
    b.rec   = rec;
    b.len   = len;
    return b;
  endfunction

  // Record of one beat of the burst at addr.
  function automatic dnb_rx_pkg::r_conv_t beat_conv(
      logic [dnb_pkg::NARROW_LOG2_W-1:0] ratio, logic piece_last, logic [2:0] size,
      logic [2:0] orig_size, logic [dnb_rx_pkg::CONV_ADDR_W-1:0] addr);
    dnb_rx_pkg::r_conv_t c;
    c.ratio      = ratio;
    c.piece_last = piece_last;
    c.size       = size;
    c.orig_size  = orig_size;
    c.addr       = addr;
    return c;
  endfunction

  burst_conv_t                                       act_bc_q;
  logic                [dnb_rx_pkg::CONV_ADDR_W-1:0] act_addr_q;
  burst_conv_t                                       pick_bc;
  burst_conv_t                                       byp_bc;
  burst_conv_t                                       stg_bc;
  dnb_rx_pkg::r_conv_t                               s1_conv_q;
  dnb_rx_pkg::r_conv_t                               out_conv;
  logic                                              out_ready;

  // Pieces of a split read back to back
  logic                                              act_nonlast;
  logic                                              byp_nonlast;
  logic                                              stg_nonlast;
  logic                                              hold_id_only;
  logic                [                    IDW-1:0] hold_id;
  logic                [                   TAGS-1:0] allowed;
  logic                                              pick_allowed;
  logic                                              cont_q;
  logic                [                    IDW-1:0] cont_id_q;

  // Pick
  logic                [                   TAGS-1:0] cand;
  logic                [                   TAGS-1:0] picked_q;
  logic                [                   TAGS-1:0] picked_d;
  logic                                              pick_valid;
  logic                [                     TW-1:0] pick_tag;
  logic                [                   TAGS-1:0] pick_onehot;
  logic                                              take;
  logic                [                   TAGS-1:0] release_hit;

  // Active burst
  logic                                              act_valid_q;
  logic                [                     TW-1:0] act_tag_q;
  logic                [                   TAGS-1:0] act_oh_q;
  logic                [                   TAGS-1:0] act_oh_d;
  logic                                              act_load;
  logic                                              act_failed;
  logic                [                    IDW-1:0] act_id_q;
  logic                [                 LEFT_W-1:0] act_left_q;
  logic                                              act_rsv_q;
  logic                                              act_gen_q;
  logic                                              have;
  logic                                              gen_ok;
  logic                                              room;
  logic                                              issue;
  logic                                              gen;
  logic                                              byp_ok;
  logic                                              last;
  logic                                              first_ok;
  logic                                              direct;
  logic                [                   TAGS-1:0] byp_onehot;
  logic                [                   TAGS-1:0] direct_onehot;
  logic                                              direct_last;
  logic                                              direct_rsv;

  // Staged first beat: the first beat of a head tag that arrives behind the active burst
  logic                                              stage;
  logic                                              stg_start;
  logic                                              stg_valid_q;
  logic                [                     TW-1:0] stg_tag_q;
  logic                [                   TAGS-1:0] stg_oh_q;
  logic                                              stg_last_q;
  logic                                              stg_rsv_q;
  logic                [                SLOT_DW-1:0] stg_data_q;

  // Read stage and output queue
  logic                                              s1_valid_q;
  logic                                              s1_from_ram_q;
  logic                                              s1_bypass_q;
  logic                [                SLOT_DW-1:0] s1_byp_data_q;
  logic                [                    IDW-1:0] s1_id_q;
  logic                                              s1_last_q;
  logic                [                     TW-1:0] s1_tag_q;
  out_t                                              out_in;
  out_t                                              out_head;
  logic                [                  OUT_W-1:0] out_head_bits;
  logic                                              out_wr_ready;
  logic                                              out_valid;
  logic                                              out_pop;
  logic                [                        1:0] out_count;

  // ---------------------------------------------------------------------------------------------
  // Pieces of a split read follow each other on s_axi (rule R6a holds for the original): while
  // the active burst is a piece that is not the last of its original, and after it until the
  // next burst starts, only a tag of its ID may start (the next head of that ID is the next
  // piece, allocated in order).
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    act_nonlast  = (act_bc_q.ratio != '0) && !act_bc_q.rec.piece_last;
    hold_id_only = cont_q || (act_valid_q && act_nonlast);
    hold_id      = cont_q ? cont_id_q : act_id_q;
    for (int unsigned t = 0; t < TAGS; t++) begin
      allowed[t] = !hold_id_only || (rd_id[t] == hold_id);
    end
    pick_allowed = |(pick_onehot & allowed);
    byp_nonlast  = (byp_bc.ratio != '0) && !byp_bc.rec.piece_last;
    stg_nonlast  = (stg_bc.ratio != '0) && !stg_bc.rec.piece_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cont_q <= 1'b0;
    end else if (take || (direct && !direct_last) || (stg_start && !stg_last_q)) begin
      cont_q <= 1'b0;
    end else if (issue && last && act_nonlast) begin
      cont_q <= 1'b1;
    end else if (direct && direct_last && byp_nonlast) begin
      cont_q <= 1'b1;
    end else if (stg_start && stg_last_q && stg_nonlast) begin
      cont_q <= 1'b1;
    end else if (direct || stg_start) begin
      cont_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && last && act_nonlast) begin
      cont_id_q <= act_id_q;
    end else if (direct && direct_last) begin
      cont_id_q <= rd_id[byp_tag];
    end else if (stg_start && stg_last_q) begin
      cont_id_q <= rd_id[stg_tag_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ready tags and the pick
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cand = rd_head & (has_beat | rd_local | rd_failed) & ~picked_q & allowed;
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

  // ---------------------------------------------------------------------------------------------
  // Active burst: one beat per cycle while the output queue has room
  // ---------------------------------------------------------------------------------------------
  // The active tag's status bits are read through its one-hot register (an AND-OR per vector):
  // the binary tag would drive the selects of every 64:1 multiplexer here and in the reorder
  // buffer, a fanout that does not fit the cycle.
  always_comb begin
    have = |(act_oh_q & has_beat);
    gen_ok = |(act_oh_q & (rd_local | rd_failed));
    act_failed = |(act_oh_q & rd_failed);
    room = ((3'(out_count) + 3'(s1_valid_q) - 3'(out_pop)) <= 3'd1);
    // Beats of one tag arrive in order, so with nothing buffered for the active tag its next
    // beat is the queue head when the head names that tag.
    byp_ok = !have && byp_valid && (byp_tag == act_tag_q);
    issue = act_valid_q && (have || byp_ok || gen_ok) && room;
    gen = issue && !have && !byp_ok;
    last = (act_left_q == LEFT_W'(1'b1));
    // A staged first beat goes before the pick: it was staged while no tag was ready.
    take = pick_valid && pick_allowed && !stg_valid_q && (!act_valid_q || (issue && last));
    deq_valid = issue && have;
    deq_tag = act_tag_q;
    deq_onehot = act_oh_q;
    rsv_release = (issue && act_rsv_q && (act_left_q <= ROB_BEATS)) || (direct && direct_rsv) ||
        (stg_start && stg_rsv_q);
    // One count per original read (a split read counts at its last piece).
    slverr_rd = issue && last && act_failed && (act_gen_q || gen) &&
        ((act_bc_q.ratio == '0) || act_bc_q.rec.piece_last);
  end

  // Direct start: with no burst active and none picked, the queue head starts its burst when it
  // is the first beat of a head tag (nothing buffered and not picked: no beat of it has arrived).
  // The beat is issued in this cycle as a bypass; the rest of the burst follows as usual.
  always_comb begin
    first_ok = byp_valid && rd_head[byp_tag] && !has_beat[byp_tag] && !picked_q[byp_tag] &&
        allowed[byp_tag];
    direct = !act_valid_q && !pick_valid && !stg_valid_q && first_ok && room;
    direct_last = (rd_len[byp_tag] == 8'd0);
    direct_rsv = reserved[byp_tag] && ((LEFT_W'(rd_len[byp_tag]) + LEFT_W'(1'b1)) <= ROB_BEATS);
  end

  // Staging: behind an active burst, with no tag ready, such a first beat is taken into a
  // register instead of the buffer (the tag is marked picked) and starts its burst in the first
  // cycle without an active burst, before the pick: the R beats stay back to back without a RAM
  // write, read and pick. It is taken only when it is not the active tag's beat (first_ok: not
  // picked), so the active burst is never stalled by it.
  always_comb begin
    stage     = act_valid_q && !stg_valid_q && !pick_valid && first_ok;
    stg_start = stg_valid_q && !act_valid_q && room;
  end

  // The queue head taken without a buffer slot, and the tag a direct start or staging picks.
  always_comb begin
    bypass = (issue && byp_ok) || direct || stage;
    byp_onehot = '0;
    byp_onehot[byp_tag] = 1'b1;
    direct_onehot = (direct || stage) ? byp_onehot : '0;
  end

  // The next active tag, one-hot, and its load (take, direct and stg_start exclude each other).
  // The one-hot is selected by registers only (a staged beat first, then a pick, else the queue
  // head), so that the reorder buffer's lookup of the tag's head slot starts early in the cycle;
  // only the load itself waits for the issue decision.
  always_comb begin
    act_load = take || direct || stg_start;
    if (stg_valid_q) begin
      act_oh_d = stg_oh_q;
    end else if (pick_valid) begin
      act_oh_d = pick_onehot;
    end else begin
      act_oh_d = byp_onehot;
    end
    deq_load = act_load;
    deq_load_onehot = act_oh_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid_q <= 1'b0;
      s1_valid_q  <= 1'b0;
      stg_valid_q <= 1'b0;
    end else begin
      act_valid_q <= take || (act_valid_q && !(issue && last)) || (direct && !direct_last) ||
          (stg_start && !stg_last_q);
      s1_valid_q <= issue || direct || stg_start;
      stg_valid_q <= stage || (stg_valid_q && !stg_start);
    end
  end

  always_comb begin
    pick_bc = burst_conv(rd_conv[pick_tag], rd_ratio[pick_tag], rd_len[pick_tag][3:0]);
    byp_bc  = burst_conv(rd_conv[byp_tag], rd_ratio[byp_tag], rd_len[byp_tag][3:0]);
    stg_bc  = burst_conv(rd_conv[stg_tag_q], rd_ratio[stg_tag_q], rd_len[stg_tag_q][3:0]);
  end

  // Beat addresses: a picked burst starts at its record's address; a direct or staged start
  // issues its first beat at once, so the register holds the second beat's address.
  always_ff @(posedge clk) begin
    if (take) begin
      act_bc_q   <= pick_bc;
      act_addr_q <= pick_bc.rec.addr_lo;
    end else if (direct) begin
      act_bc_q <= byp_bc;
      act_addr_q <= dnb_rx_pkg::conv_next_addr(
          byp_bc.rec.addr_lo, byp_bc.rec.size, byp_bc.rec.burst, byp_bc.len
      );
    end else if (stg_start) begin
      act_bc_q <= stg_bc;
      act_addr_q <= dnb_rx_pkg::conv_next_addr(
          stg_bc.rec.addr_lo, stg_bc.rec.size, stg_bc.rec.burst, stg_bc.len
      );
    end else if (issue) begin
      act_addr_q <= dnb_rx_pkg::conv_next_addr(act_addr_q, act_bc_q.rec.size, act_bc_q.rec.burst,
                                               act_bc_q.len);
    end
    if (issue) begin
      s1_conv_q <= beat_conv(
          act_bc_q.ratio,
          act_bc_q.rec.piece_last,
          act_bc_q.rec.size,
          act_bc_q.rec.orig_size,
          act_addr_q
      );
    end else if (direct) begin
      s1_conv_q <= beat_conv(
          byp_bc.ratio,
          byp_bc.rec.piece_last,
          byp_bc.rec.size,
          byp_bc.rec.orig_size,
          byp_bc.rec.addr_lo
      );
    end else if (stg_start) begin
      s1_conv_q <= beat_conv(
          stg_bc.ratio,
          stg_bc.rec.piece_last,
          stg_bc.rec.size,
          stg_bc.rec.orig_size,
          stg_bc.rec.addr_lo
      );
    end
  end

  always_ff @(posedge clk) begin
    if (act_load) begin
      act_oh_q <= act_oh_d;
    end
    if (take) begin
      act_tag_q  <= pick_tag;
      act_id_q   <= rd_id[pick_tag];
      act_left_q <= LEFT_W'(rd_len[pick_tag]) + LEFT_W'(1'b1);
      act_rsv_q  <= |(pick_onehot & reserved);
      act_gen_q  <= 1'b0;
    end else if (direct) begin
      act_tag_q  <= byp_tag;
      act_id_q   <= rd_id[byp_tag];
      act_left_q <= LEFT_W'(rd_len[byp_tag]);
      act_rsv_q  <= reserved[byp_tag];
      act_gen_q  <= 1'b0;
    end else if (stg_start) begin
      act_tag_q  <= stg_tag_q;
      act_id_q   <= rd_id[stg_tag_q];
      act_left_q <= LEFT_W'(rd_len[stg_tag_q]);
      act_rsv_q  <= reserved[stg_tag_q];
      act_gen_q  <= 1'b0;
    end else if (issue) begin
      act_left_q <= act_left_q - LEFT_W'(1'b1);
      act_gen_q  <= act_gen_q || gen;
    end
    if (issue) begin
      s1_from_ram_q <= have;
      s1_bypass_q   <= byp_ok;
      s1_id_q       <= act_id_q;
      s1_last_q     <= last;
      s1_tag_q      <= act_tag_q;
    end else if (direct) begin
      s1_from_ram_q <= 1'b0;
      s1_bypass_q   <= 1'b1;
      s1_id_q       <= rd_id[byp_tag];
      s1_last_q     <= direct_last;
      s1_tag_q      <= byp_tag;
    end else if (stg_start) begin
      s1_from_ram_q <= 1'b0;
      s1_bypass_q   <= 1'b1;
      s1_id_q       <= rd_id[stg_tag_q];
      s1_last_q     <= stg_last_q;
      s1_tag_q      <= stg_tag_q;
    end
    if (stage) begin
      stg_tag_q  <= byp_tag;
      stg_oh_q   <= byp_onehot;
      stg_last_q <= direct_last;
      stg_rsv_q  <= direct_rsv;
    end
  end

  // Datapath registers of a bypassed beat (its queue entry is gone after the bypass cycle) and of
  // a staged first beat.
  always_ff @(posedge clk) begin
    if (stg_start) begin
      s1_byp_data_q <= stg_data_q;
    end else if ((issue && byp_ok) || direct) begin
      s1_byp_data_q <= byp_data;
    end
    if (stage) begin
      stg_data_q <= byp_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output queue toward s_axi R (the RAM data of a beat read in the previous cycle)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    if (s1_from_ram_q) begin
      out_in.beat = rdata;
    end else if (s1_bypass_q) begin
      out_in.beat = s1_byp_data_q;
    end else begin
      out_in.beat = {{DW{1'b0}}, dnb_pkg::AXI_RESP_SLVERR, {UW{1'b0}}};
    end
    out_in.conv = s1_conv_q;
    out_in.id   = s1_id_q;
    out_in.last = s1_last_q;
    out_in.tag  = s1_tag_q;
  end

  dnb_fifo_sync #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(s1_valid_q),
      .wr_ready(out_wr_ready),
      .wr_data (out_in),
      .rd_valid(out_valid),
      .rd_ready(out_ready),
      .rd_data (out_head_bits),
      .count   (out_count)
  );

  always_comb begin
    out_head = out_t'(out_head_bits);
    out_conv = out_head.conv;
    out_pop  = out_valid && out_ready;
  end

  // Split reads are packed into the original beats; others pass without a cycle.
  dnb_rx_r_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (out_valid),
      .in_ready     (out_ready),
      .in_beat      (out_head.beat),
      .in_id        (out_head.id),
      .in_last      (out_head.last),
      .in_tag       (out_head.tag),
      .in_conv      (out_conv),
      .release_valid(rd_release_valid),
      .release_tag  (rd_release_tag),
      .r_valid      (r_valid),
      .r_ready      (r_ready),
      .r_id         (r_id),
      .r_data       (r_data),
      .r_resp       (r_resp),
      .r_last       (r_last),
      .r_user       (r_user)
  );

  // ---------------------------------------------------------------------------------------------
  // Picked tags stay masked until their release
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      release_hit[t] = rd_release_valid && (rd_release_tag == TW'(t));
    end
    picked_d = (picked_q | (take ? pick_onehot : '0) | direct_onehot) & ~release_hit;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked_q <= '0;
    end else begin
      picked_q <= picked_d;
    end
  end

  // The output queue always has room for the read stage (see room).
  (* maybe_unused *) logic unused_out;
  assign unused_out = out_wr_ready;

endmodule
