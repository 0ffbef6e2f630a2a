// dnb_rx_bridge_sva: bound checker of the protocol RX bridge.
//
// Checks, in aclk: the AXI4 and AXI4-Stream handshake rules on every channel the bridge drives
// (valid held until ready, payload stable while waiting): m_axi AW, W, AR, s_axi B, R, m_axis;
// on m_axi a W beat only inside a burst whose AW has had its handshake, WLAST exactly on beat
// AWLEN, and no AW or AR with an ID still issued (until the TX bridge reports its completion); on
// s_axi one B per write (a B only for a busy head tag, once until the tag is allocated again), R
// beats only for a busy head tag, ARLEN + 1 beats per read with RLAST on the last and nowhere
// else, no interleaving of bursts; split requests (data-width conversion): every piece's tag is
// released once, a B only at the release of a last piece (so one B per original), a packed R
// beat's RLAST exactly at the release of a last piece, no interleaving inside a piece; the tag
// picks are one-hot or zero; the reorder reservation count never exceeds the buffer. In lclk: no
// ingress buffer overflows outside Raw format, every ingress occupancy and every pending credit
// count stays within its pool, and the credit-return message holds until the packer takes it;
// an event word of X8 with an error report counts at least that report (the report's further
// errors are the count minus one).
// Measurement: read first beats staged behind an active burst (counted, with a final check when
// the plusarg RD_STAGED_EXPECT is given); per pool, the cycles from the release of a credit (an
// entry leaving its ingress buffer) to the packer's handshake of the credit-return message that
// carries it (threshold or timer wait plus the message register and the wait for the packer),
// printed at the end of the simulation as LATENCY lines for each pool that returned credits.
// Attached with the bind at the end of this file.
module dnb_rx_bridge_sva #(
    parameter dnb_pkg::cfg_t CFG  = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int unsigned   AW_W = 1,
    parameter int unsigned   W_W  = 1,
    parameter int unsigned   AR_W = 1,
    parameter int unsigned   B_W  = 1,
    parameter int unsigned   R_W  = 1,
    parameter int unsigned   S_W  = 1
) (
    // aclk
    input logic aclk,
    input logic a_rst_n,
    input logic awvalid,
    input logic awready,
    input logic [AW_W-1:0] aw_payload,
    input logic [7:0] awid,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic [W_W-1:0] w_payload,
    input logic wlast,
    input logic arvalid,
    input logic arready,
    input logic [AR_W-1:0] ar_payload,
    input logic [7:0] arid,
    input logic bvalid,
    input logic bready,
    input logic [B_W-1:0] b_payload,
    input logic rvalid,
    input logic rready,
    input logic [R_W-1:0] r_payload,
    input logic rlast,
    input logic tvalid,
    input logic tready,
    input logic [S_W-1:0] t_payload,
    input logic mgr_b_done,
    input logic [7:0] mgr_b_done_tag,
    input logic mgr_r_done,
    input logic [7:0] mgr_r_done_tag,
    input logic [CFG.wr_tags-1:0] wr_piece_last,
    input logic [CFG.rd_tags-1:0] rd_piece_last,
    input logic r_packed,
    input logic [CFG.wr_tags-1:0] wr_busy,
    input logic [CFG.wr_tags-1:0] wr_head,
    input logic wr_alloc_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_alloc_tag,
    input logic wr_release_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_release_tag,
    input logic [CFG.rd_tags-1:0] rd_busy,
    input logic [CFG.rd_tags-1:0] rd_head,
    input logic [CFG.rd_tags-1:0][7:0] rd_len,
    input logic rd_release_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rd_release_tag,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] r_tag,
    input logic [CFG.wr_tags-1:0] b_pick,
    input logic [CFG.rd_tags-1:0] r_pick,
    input logic [$clog2(CFG.rob_beats+1)-1:0] rob_free,
    input logic r_stage,
    input logic r_stg_start,
    // lclk
    input logic lclk,
    input logic l_rst_n,
    input logic raw_mode,
    input logic [dnb_pkg::NUM_POOLS-1:0] overflow,
    input logic [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W:0] occupancy,
    input logic [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W-1:0] pending,
    input logic flush,
    input logic [dnb_pkg::NUM_POOLS-1:0] freed,
    input logic cred_valid,
    input logic cred_ready,
    input logic [63:0] cred_hdr,
    input logic evt_report_valid,
    input logic [dnb_rx_pkg::EVT_CNT_W-1:0] evt_report_count
);

  localparam int unsigned WR_TAGS = CFG.wr_tags;
  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int TAGV = 1 << dnb_pkg::TAG_FIELD_W;
  localparam int WQ_MAX = 256;

  typedef logic [NP-1:0][dnb_pkg::CREDIT_W:0] pool_sizes_t;
  localparam pool_sizes_t POOL = '{
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_strm_data)),
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_rsp_data)),
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_rsp_hdr)),
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_rreq_hdr)),
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_wreq_data)),
      (dnb_pkg::CREDIT_W + 1)'(unsigned'(CFG.pool_wreq_hdr))
  };

  // ---------------------------------------------------------------------------------------------
  // AXI4 and AXI4-Stream handshake rules on the bridge's outputs
  // ---------------------------------------------------------------------------------------------
  property p_hold(valid, ready, payload);
    @(posedge aclk) disable iff (!a_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(awvalid, awready, aw_payload));
  a_w_hold :
  assert property (p_hold(wvalid, wready, w_payload));
  a_ar_hold :
  assert property (p_hold(arvalid, arready, ar_payload));
  a_b_hold :
  assert property (p_hold(bvalid, bready, b_payload));
  a_r_hold :
  assert property (p_hold(rvalid, rready, r_payload));
  a_axis_hold :
  assert property (p_hold(tvalid, tready, t_payload));

  // ---------------------------------------------------------------------------------------------
  // Manager port: W beats inside bursts whose AW has had its handshake, framed by AWLEN; no
  // request with an ID that is still issued
  // ---------------------------------------------------------------------------------------------
  logic            aw_fire;
  logic            w_fire;
  logic            ar_fire;
  logic [     8:0] bursts_open_q;
  logic [     7:0] beat_q;
  logic [     7:0] len_fifo_q    [WQ_MAX];
  logic [     7:0] len_rd_q;
  logic [     7:0] len_wr_q;
  logic [TAGV-1:0] wr_issued_q;
  logic [TAGV-1:0] rd_issued_q;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign ar_fire = arvalid && arready;

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      bursts_open_q <= '0;
      beat_q        <= '0;
      len_rd_q      <= '0;
      len_wr_q      <= '0;
    end else begin
      bursts_open_q <= bursts_open_q + 9'(aw_fire) - 9'(w_fire && wlast);
      if (aw_fire) begin
        len_wr_q <= len_wr_q + 8'd1;
      end
      if (w_fire) begin
        beat_q <= wlast ? '0 : beat_q + 8'd1;
      end
      if (w_fire && wlast) begin
        len_rd_q <= len_rd_q + 8'd1;
      end
    end
  end

  always_ff @(posedge aclk) begin
    if (aw_fire) begin
      len_fifo_q[len_wr_q] <= awlen;
    end
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      wr_issued_q <= '0;
      rd_issued_q <= '0;
    end else begin
      for (int v = 0; v < TAGV; v++) begin
        if (aw_fire && (awid == 8'(unsigned'(v)))) begin
          wr_issued_q[v] <= 1'b1;
        end else if (mgr_b_done && (mgr_b_done_tag == 8'(unsigned'(v)))) begin
          wr_issued_q[v] <= 1'b0;
        end
        if (ar_fire && (arid == 8'(unsigned'(v)))) begin
          rd_issued_q[v] <= 1'b1;
        end else if (mgr_r_done && (mgr_r_done_tag == 8'(unsigned'(v)))) begin
          rd_issued_q[v] <= 1'b0;
        end
      end
    end
  end

  // AWLEN of the oldest open burst; the public_flat_rd pragma keeps it a signal of its own, so
  // that Verilator samples it instead of the whole length FIFO in every time step.
  logic [7:0] head_len  /* verilator public_flat_rd */;
  assign head_len = len_fifo_q[len_rd_q];

  a_w_after_aw :
  assert property (@(posedge aclk) disable iff (!a_rst_n) w_fire |-> (bursts_open_q != '0));
  a_wlast_count :
  assert property (@(posedge aclk) disable iff (!a_rst_n) w_fire &&
                   (bursts_open_q != '0) |-> (wlast == (beat_q == head_len)));
  a_aw_id_free :
  assert property (@(posedge aclk) disable iff (!a_rst_n) aw_fire |-> !wr_issued_q[awid]);
  a_ar_id_free :
  assert property (@(posedge aclk) disable iff (!a_rst_n) ar_fire |-> !rd_issued_q[arid]);

  // ---------------------------------------------------------------------------------------------
  // Subordinate port: one B per write, whole R bursts for busy head tags, no interleaving
  // ---------------------------------------------------------------------------------------------
  logic                    b_fire;
  logic                    r_fire;
  logic [     WR_TAGS-1:0] b_done_q;
  logic                    r_in_burst_q;
  logic [$bits(r_tag)-1:0] r_tag_q;
  logic [             8:0] r_beat_q;

  assign b_fire = bvalid && bready;
  assign r_fire = rvalid && rready;

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      b_done_q     <= '0;
      r_in_burst_q <= 1'b0;
      r_beat_q     <= '0;
    end else begin
      for (int unsigned t = 0; t < WR_TAGS; t++) begin
        if (wr_alloc_valid && (wr_alloc_tag == $bits(wr_alloc_tag)'(t))) begin
          b_done_q[t] <= 1'b0;
        end else if (wr_release_valid && (wr_release_tag == $bits(wr_release_tag)'(t))) begin
          b_done_q[t] <= 1'b1;
        end
      end
      // A burst on s_axi is one tag's beats (a piece's, for a split read): it ends at the
      // tag's release.
      if (r_fire) begin
        r_in_burst_q <= !rd_release_valid;
        r_beat_q     <= rd_release_valid ? '0 : r_beat_q + 9'd1;
      end
    end
  end

  always_ff @(posedge aclk) begin
    if (r_fire) begin
      r_tag_q <= r_tag;
    end
  end

  // Every release is of a busy head tag not yet released; the B handshake is exactly the release
  // of a last piece (all tags without conversion), so each original write has one B.
  a_b_release :
  assert property (@(posedge aclk) disable iff (!a_rst_n) b_fire ==
                   (wr_release_valid && wr_piece_last[wr_release_tag]));
  a_b_once :
  assert property (@(posedge aclk) disable iff (!a_rst_n) wr_release_valid |->
                   wr_busy[wr_release_tag] && wr_head[wr_release_tag] && !b_done_q[wr_release_tag]);
  a_r_head :
  assert
      property (@(posedge aclk) disable iff (!a_rst_n) r_fire |-> rd_busy[r_tag] && rd_head[r_tag]);
  a_r_no_interleave :
  assert property (
      @(posedge aclk) disable iff (!a_rst_n) r_fire && r_in_burst_q |-> (r_tag == r_tag_q));
  // Beats as received: ARLEN + 1 per tag, RLAST on the last. Packed beats of a split read: the
  // tag's release only at an R handshake, RLAST exactly at the release of a last piece.
  a_rlast_count :
  assert property (@(posedge aclk) disable iff (!a_rst_n) r_fire &&
                   !r_packed |-> (rlast == (r_beat_q == 9'(rd_len[r_tag]))));
  a_r_release :
  assert property (@(posedge aclk) disable iff (!a_rst_n)
                   !r_packed |-> (rd_release_valid == (r_fire && rlast)) &&
                   (!rd_release_valid || (rd_release_tag == r_tag)));
  a_r_packed_release :
  assert property (@(posedge aclk) disable iff (!a_rst_n)
                   r_packed |-> (!rd_release_valid || (r_fire && (rd_release_tag == r_tag))) &&
                   (!r_fire || (rlast == (rd_release_valid && rd_piece_last[r_tag]))));
  a_picks_onehot :
  assert property (@(posedge aclk) disable iff (!a_rst_n) $onehot0(b_pick) && $onehot0(r_pick));
  a_rob_free_max :
  assert
      property (@(posedge aclk) disable iff (!a_rst_n) 32'(rob_free) <= unsigned'(CFG.rob_beats));

  // ---------------------------------------------------------------------------------------------
  // lclk: ingress buffers and pending credits within their pools; credit message held
  // ---------------------------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge lclk) disable iff (!l_rst_n) !raw_mode |-> (overflow == '0));

  for (genvar p = 0; p < NP; p++) begin : g_pool
    a_occupancy_le_pool :
    assert property (@(posedge lclk) disable iff (!l_rst_n) occupancy[p] <= POOL[p]);
    a_pending_le_pool :
    assert property (
        @(posedge lclk) disable iff (!l_rst_n) (dnb_pkg::CREDIT_W + 1)'(pending[p]) <= POOL[p]);
    a_held_le_pool :
    assert property (@(posedge lclk) disable iff (!l_rst_n) (10'(occupancy[p]) + 10'(pending[p])) <=
                     10'(POOL[p]));
  end

  // ---------------------------------------------------------------------------------------------
  // Credit release to return handshake per pool (measurement): a ring of release times per pool;
  // the message's counts take the oldest ones (pending credits leave in release order).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned RING = 512;
  localparam string POOL_NAME[NP] = '{
      "WREQ_HDR",
      "WREQ_DATA",
      "RREQ_HDR",
      "RSP_HDR",
      "RSP_DATA",
      "STRM_DATA"
  };
  typedef logic [NP-1:0][dnb_pkg::CREDIT_W-1:0] pool_counts_t;
  longint unsigned lcycle;
  longint unsigned rel_time[NP][RING];
  int unsigned rel_wr[NP];
  int unsigned rel_rd[NP];
  longint unsigned rel_sum[NP];
  longint unsigned rel_n[NP];
  longint unsigned rel_max[NP];
  pool_counts_t sent;
  dnb_pkg::cred_hdr_t cred;

  always_comb begin
    cred = dnb_pkg::cred_hdr_t'(cred_hdr);
    sent = pool_counts_t'(cred.credits);
  end

  initial begin
    lcycle = 0;
    for (int p = 0; p < NP; p++) begin
      rel_wr[p]  = 0;
      rel_rd[p]  = 0;
      rel_sum[p] = 0;
      rel_n[p]   = 0;
      rel_max[p] = 0;
    end
  end

  always @(posedge lclk) begin
    lcycle <= lcycle + 1;
    for (int p = 0; p < NP; p++) begin
      if (!l_rst_n || flush) begin
        rel_wr[p] = 0;
        rel_rd[p] = 0;
      end else begin
        if (cred_valid && cred_ready) begin
          for (int k = 0; k < int'(sent[p]); k++) begin
            if (rel_rd[p] != rel_wr[p]) begin
              longint unsigned d;
              d = lcycle - rel_time[p][rel_rd[p]%RING];
              rel_sum[p] += d;
              rel_n[p] += 1;
              if (d > rel_max[p]) rel_max[p] = d;
              rel_rd[p] += 1;
            end
          end
        end
        if (freed[p]) begin
          rel_time[p][rel_wr[p]%RING] = lcycle;
          rel_wr[p] += 1;
        end
      end
    end
  end

  // First beats of a read staged behind an active burst (bypass of the reorder buffer) and the
  // R cycles between the active burst's last beat and the staged beat: a test that expects the
  // staging (+RD_STAGED_EXPECT) fails when none happened.
  longint unsigned staged_n = 0;
  longint unsigned staged_starts = 0;

  always_ff @(posedge aclk) begin
    if (a_rst_n && r_stage) staged_n <= staged_n + 1;
    if (a_rst_n && r_stg_start) staged_starts <= staged_starts + 1;
  end

  c_r_staged :
  cover property (@(posedge aclk) disable iff (!a_rst_n) r_stage);

  final begin
    if (staged_n != 0 || $test$plusargs("RD_STAGED_EXPECT")) begin
      $display("INFO read first beats staged behind an active burst (%m): %0d, started %0d",
               staged_n, staged_starts);
    end
    if ($test$plusargs("RD_STAGED_EXPECT") && staged_n == 0) begin
      $error("no read first beat was staged behind an active burst (%m)");
    end
    if ($test$plusargs("RD_STAGED_EXPECT") && staged_starts != staged_n) begin
      $error("%0d staged read first beats, %0d started (%m)", staged_n, staged_starts);
    end
    for (int p = 0; p < NP; p++) begin
      if (rel_n[p] != 0) begin
        $display("LATENCY credit release to return sent %0s (%m): mean %0.1f max %0d lclk cycles",
                 POOL_NAME[p], real'(rel_sum[p]) / real'(rel_n[p]), rel_max[p]);
      end
    end
  end

  a_cred_hold :
  assert property (@(posedge lclk) disable iff (!l_rst_n) cred_valid && !cred_ready |=> $past(
      cred_hdr
  ) == cred_hdr || !cred_valid);

  a_evt_report_counted :
  assert property (
      @(posedge lclk) disable iff (!l_rst_n) evt_report_valid |-> (evt_report_count != '0));

endmodule

bind dnb_rx_bridge dnb_rx_bridge_sva #(
    .CFG(CFG),
    .AW_W($bits(
        {
          m_axi_awid,
          m_axi_awaddr,
          m_axi_awlen,
          m_axi_awsize,
          m_axi_awburst,
          m_axi_awlock,
          m_axi_awcache,
          m_axi_awprot,
          m_axi_awqos,
          m_axi_awregion,
          m_axi_awuser
        }
    )),
    .W_W($bits({m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser})),
    .AR_W($bits(
        {
          m_axi_arid,
          m_axi_araddr,
          m_axi_arlen,
          m_axi_arsize,
          m_axi_arburst,
          m_axi_arlock,
          m_axi_arcache,
          m_axi_arprot,
          m_axi_arqos,
          m_axi_arregion,
          m_axi_aruser
        }
    )),
    .B_W($bits({s_axi_bid, s_axi_bresp, s_axi_buser})),
    .R_W($bits({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser})),
    .S_W($bits(
        {
          m_axis_tdata,
          m_axis_tstrb,
          m_axis_tkeep,
          m_axis_tlast,
          m_axis_tid,
          m_axis_tdest,
          m_axis_tuser
        }
    ))
) u_dnb_rx_bridge_sva (
    .aclk(aclk),
    .a_rst_n(a_rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .aw_payload({
      m_axi_awid,
      m_axi_awaddr,
      m_axi_awlen,
      m_axi_awsize,
      m_axi_awburst,
      m_axi_awlock,
      m_axi_awcache,
      m_axi_awprot,
      m_axi_awqos,
      m_axi_awregion,
      m_axi_awuser
    }),
    .awid(m_axi_awid),
    .awlen(m_axi_awlen),
    .wvalid(m_axi_wvalid),
    .wready(m_axi_wready),
    .w_payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser}),
    .wlast(m_axi_wlast),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .ar_payload({
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arlock,
      m_axi_arcache,
      m_axi_arprot,
      m_axi_arqos,
      m_axi_arregion,
      m_axi_aruser
    }),
    .arid(m_axi_arid),
    .bvalid(s_axi_bvalid),
    .bready(s_axi_bready),
    .b_payload({s_axi_bid, s_axi_bresp, s_axi_buser}),
    .rvalid(s_axi_rvalid),
    .rready(s_axi_rready),
    .r_payload({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_ruser}),
    .rlast(s_axi_rlast),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .t_payload({
      m_axis_tdata, m_axis_tstrb, m_axis_tkeep, m_axis_tlast, m_axis_tid, m_axis_tdest, m_axis_tuser
    }),
    .mgr_b_done(trk.mgr_b_done),
    .mgr_b_done_tag(trk.mgr_b_done_tag),
    .mgr_r_done(trk.mgr_r_done),
    .mgr_r_done_tag(trk.mgr_r_done_tag),
    .wr_piece_last(trk.wr_piece_last),
    .rd_piece_last(rd_piece_last),
    .r_packed(u_r_return.u_pack.ob_valid_q),
    .wr_busy(trk.wr_busy),
    .wr_head(trk.wr_head),
    .wr_alloc_valid(trk.wr_alloc_valid),
    .wr_alloc_tag(trk.wr_alloc_tag),
    .wr_release_valid(trk.wr_release_valid),
    .wr_release_tag(trk.wr_release_tag),
    .rd_busy(trk.rd_busy),
    .rd_head(trk.rd_head),
    .rd_len(trk.rd_len),
    .rd_release_valid(trk.rd_release_valid),
    .rd_release_tag(trk.rd_release_tag),
    .r_tag(u_r_return.u_pack.shown_tag),
    .b_pick(u_b_return.pick_onehot),
    .r_pick(u_r_return.pick_onehot),
    .rob_free(trk.rob_free),
    .r_stage(u_r_return.stage),
    .r_stg_start(u_r_return.stg_start),
    .lclk(lclk),
    .l_rst_n(l_rst_n),
    .raw_mode(link.raw_mode),
    .overflow(u_lclk.overflow),
    .occupancy(u_lclk.occupancy),
    .pending(u_lclk.pending),
    .flush(u_lclk.flush),
    .freed(u_lclk.freed),
    .cred_valid(cred_msg.valid),
    .cred_ready(cred_msg.ready),
    .cred_hdr(cred_msg.data[63:0]),
    .evt_report_valid(u_evt_cdc.dst_valid && u_evt_cdc.l_word.report_valid),
    .evt_report_count(u_evt_cdc.l_word.report_count)
);
