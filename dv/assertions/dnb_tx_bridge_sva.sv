// dnb_tx_bridge_sva: bound checker of the protocol TX bridge.
//
// Checks, in aclk: the AXI4 and AXI4-Stream handshake rules on every channel the bridge receives
// (valid held until ready, payload stable while waiting); tag bookkeeping (a tag allocated by an
// intake, for reads behind the AR register slice, was free, outstanding tags never exceed the tag
// count and equal the busy flags, a release names a busy head, head, failed and data-done flags
// only on busy tags); the reorder reservation never exceeds the unreserved slots. In lclk: every
// available-credit counter stays within 0 .. pool and a credit is consumed only when available;
// class outputs hold while waiting (link usable) and carry the unit count of their header; W
// beats never reach the packer before the AW of their write; credits_load comes only with
// link_up. Data-width conversion: the AW and AR converters hold a piece while it waits, count
// at least one piece while they hold a request and at most 16; W chunks stay within their beat
// and WREADY rises only with a beat's last chunk; a narrow W or R beat has no byte above the
// partner's width; toward a narrower partner only tags below the limit are allocated; class
// outputs carry the narrow unit count of their header. An event word of X8 with an AXI rule report
// counts at least that rule error (the report's further errors are the count minus one).
// Measurement: the credit round trip per pool, from the cycle a credit is consumed to the cycle
// the partner's credit return that gives it back reaches the counters (credits of a pool come
// back in the order they were spent: one ingress FIFO per pool, messages in order); printed at
// the end of the simulation as LATENCY lines for each pool that had credits returned.
// Attached with the bind at the end of this file.
module dnb_tx_bridge_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int unsigned AW_W = 1,
    parameter int unsigned W_W = 1,
    parameter int unsigned AR_W = 1,
    parameter int unsigned S_W = 1,
    parameter int unsigned B_W = 1,
    parameter int unsigned R_W = 1,
    parameter int unsigned CONV_W = 1
) (
    // aclk
    input logic aclk,
    input logic a_rst_n,
    input logic awvalid,
    input logic awready,
    input logic [AW_W-1:0] aw_payload,
    input logic wvalid,
    input logic wready,
    input logic [W_W-1:0] w_payload,
    input logic arvalid,
    input logic arready,
    input logic [AR_W-1:0] ar_payload,
    input logic tvalid,
    input logic tready,
    input logic [S_W-1:0] t_payload,
    input logic bvalid,
    input logic bready,
    input logic [B_W-1:0] b_payload,
    input logic rvalid,
    input logic rready,
    input logic [R_W-1:0] r_payload,
    input logic wr_alloc_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_alloc_tag,
    input logic rd_alloc_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rd_alloc_tag,
    input logic [CFG.wr_tags-1:0] wr_busy,
    input logic [CFG.wr_tags-1:0] wr_head,
    input logic [CFG.wr_tags-1:0] wr_failed,
    input logic [CFG.wr_tags-1:0] wr_data_done,
    input logic wr_release_valid,
    input logic [dnb_pkg::clog2_min1(CFG.wr_tags)-1:0] wr_release_tag,
    input logic [CFG.rd_tags-1:0] rd_busy,
    input logic [CFG.rd_tags-1:0] rd_head,
    input logic [CFG.rd_tags-1:0] rd_failed,
    input logic rd_release_valid,
    input logic [dnb_pkg::clog2_min1(CFG.rd_tags)-1:0] rd_release_tag,
    input logic rsv_valid,
    input logic [$clog2(CFG.rob_beats+1)-1:0] rsv_slots,
    input logic [$clog2(CFG.rob_beats+1)-1:0] rob_free,
    // aclk: data-width converters
    input logic [1:0] conv_hold,  // [0] AW, [1] AR converter holds a request
    input logic [1:0][4:0] conv_left,  // pieces left
    input logic [1:0] conv_valid,
    input logic [1:0] conv_ready,
    input logic [1:0][CONV_W-1:0] conv_piece,
    input logic limit_on,
    input logic [$clog2(CFG.wr_tags+1)-1:0] wr_limit,
    input logic [$clog2(CFG.rd_tags+1)-1:0] rd_limit,
    input logic w_mid_beat,
    input logic w_chunk_last,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] w_chunk,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] w_chunk_final,
    input logic w_out_valid,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] w_out_narrow,
    input logic [CFG.axi_data_w-1:0] w_out_data,
    input logic [CFG.axi_data_w/8-1:0] w_out_strb,
    input logic r_out_valid,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] a_narrow_log2,
    input logic [CFG.axi_data_w-1:0] r_out_data,
    // lclk
    input logic lclk,
    input logic l_rst_n,
    input logic link_up,
    input logic link_usable,
    input logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    input logic credits_load,
    input dnb_pkg::credits_t partner_pools,
    input logic credit_rx_valid,
    input dnb_pkg::credits_t credit_rx_credits,
    input logic [dnb_pkg::NUM_POOLS-1:0][dnb_pkg::CREDIT_W-1:0] credit_available,
    input logic [dnb_pkg::NUM_POOLS-1:0] credit_take,
    input logic [2:0] cls_valid,
    input logic [2:0] cls_ready,
    input logic [2:0][64*dnb_pkg::max_msg_units(CFG)-1:0] cls_data,
    input logic [2:0][$clog2(dnb_pkg::max_msg_units(CFG)+1)-1:0] cls_num_units,
    input logic evt_report_valid,
    input logic [dnb_tx_pkg::EVT_CNT_W-1:0] evt_rule_errors
);

  localparam int unsigned WR_TAGS = CFG.wr_tags;
  localparam int unsigned RD_TAGS = CFG.rd_tags;
  localparam int NP = dnb_pkg::NUM_POOLS;
  localparam int CNT_W = 10;
  localparam logic [CNT_W-1:0] WR_TAGS_C = CNT_W'(WR_TAGS);
  localparam logic [CNT_W-1:0] RD_TAGS_C = CNT_W'(RD_TAGS);
  localparam int REQ = 0;

  // ---------------------------------------------------------------------------------------------
  // AXI4 and AXI4-Stream handshake rules on the bridge's inputs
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
  a_axis_hold :
  assert property (p_hold(tvalid, tready, t_payload));
  a_b_hold :
  assert property (p_hold(bvalid, bready, b_payload));
  a_r_hold :
  assert property (p_hold(rvalid, rready, r_payload));

  // ---------------------------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------------------------
  logic [CNT_W-1:0] wr_outstanding_q;
  logic [CNT_W-1:0] rd_outstanding_q;
  logic [CNT_W-1:0] wr_busy_count;
  logic [CNT_W-1:0] rd_busy_count;
  logic             aw_fire;
  logic             ar_fire;

  // A write is allocated per piece (one per request at ratio 1) by the AW intake.
  assign aw_fire = wr_alloc_valid;
  // A read is allocated when the AR intake takes it from the register slice behind s_axi AR.
  assign ar_fire = rd_alloc_valid;

  always_comb begin
    wr_busy_count = '0;
    rd_busy_count = '0;
    for (int unsigned t = 0; t < WR_TAGS; t++) begin
      wr_busy_count = wr_busy_count + CNT_W'(wr_busy[t]);
    end
    for (int unsigned t = 0; t < RD_TAGS; t++) begin
      rd_busy_count = rd_busy_count + CNT_W'(rd_busy[t]);
    end
  end

  always_ff @(posedge aclk) begin
    if (!a_rst_n) begin
      wr_outstanding_q <= '0;
      rd_outstanding_q <= '0;
    end else begin
      wr_outstanding_q <= wr_outstanding_q + CNT_W'(aw_fire) - CNT_W'(wr_release_valid);
      rd_outstanding_q <= rd_outstanding_q + CNT_W'(ar_fire) - CNT_W'(rd_release_valid);
    end
  end

  a_wr_alloc_free :
  assert property (@(posedge aclk) disable iff (!a_rst_n) aw_fire |-> !wr_busy[wr_alloc_tag]);
  a_rd_alloc_free :
  assert property (@(posedge aclk) disable iff (!a_rst_n) ar_fire |-> !rd_busy[rd_alloc_tag]);
  a_wr_outstanding :
  assert property (@(posedge aclk) disable iff (!a_rst_n) (wr_outstanding_q <= WR_TAGS_C) &&
                   (wr_outstanding_q == wr_busy_count));
  a_rd_outstanding :
  assert property (@(posedge aclk) disable iff (!a_rst_n) (rd_outstanding_q <= RD_TAGS_C) &&
                   (rd_outstanding_q == rd_busy_count));
  a_wr_release_head :
  assert property (@(posedge aclk) disable iff (!a_rst_n)
                   wr_release_valid |-> wr_busy[wr_release_tag] && wr_head[wr_release_tag]);
  a_rd_release_head :
  assert property (@(posedge aclk) disable iff (!a_rst_n)
                   rd_release_valid |-> rd_busy[rd_release_tag] && rd_head[rd_release_tag]);
  a_wr_flags_busy :
  assert property (@(posedge aclk)
                   disable iff (!a_rst_n) ((wr_head | wr_failed | wr_data_done) & ~wr_busy) == '0);
  a_rd_flags_busy :
  assert property (@(posedge aclk) disable iff (!a_rst_n) ((rd_head | rd_failed) & ~rd_busy) == '0);
  a_rsv_space :
  assert property (@(posedge aclk) disable iff (!a_rst_n)
                   rsv_valid |-> (rsv_slots <= rob_free) && (rsv_slots != '0));

  // ---------------------------------------------------------------------------------------------
  // Credits: 0 <= available <= pool; consumed only when available
  // ---------------------------------------------------------------------------------------------
  typedef logic [NP-1:0][dnb_pkg::CREDIT_W-1:0] pool_counts_t;
  pool_counts_t pool_q;
  logic         pools_valid_q;

  always_ff @(posedge lclk) begin
    if (!l_rst_n) begin
      pools_valid_q <= 1'b0;
    end else if (credits_load) begin
      pools_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge lclk) begin
    if (credits_load) begin
      pool_q <= pool_counts_t'(partner_pools);
    end
  end

  for (genvar p = 0; p < NP; p++) begin : g_pool
    a_credit_le_pool :
    assert property (
        @(posedge lclk) disable iff (!l_rst_n || !pools_valid_q) credit_available[p] <= pool_q[p]);
    a_consume_with_credit :
    assert property (
        @(posedge lclk) disable iff (!l_rst_n) credit_take[p] |-> (credit_available[p] != '0));
  end

  a_load_with_link :
  assert property (@(posedge lclk) disable iff (!l_rst_n) credits_load |-> link_up);

  // ---------------------------------------------------------------------------------------------
  // Credit round trip per pool (measurement): a ring of consume times per pool, restarted at
  // every credits_load; a return of n credits takes the n oldest times.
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
  longint unsigned lcycle;
  longint unsigned rtt_time[NP][RING];
  int unsigned rtt_wr[NP];
  int unsigned rtt_rd[NP];
  longint unsigned rtt_sum[NP];
  longint unsigned rtt_n[NP];
  longint unsigned rtt_max[NP];
  longint unsigned rtt_min[NP];
  pool_counts_t returned;

  assign returned = pool_counts_t'(credit_rx_credits);

  initial begin
    lcycle = 0;
    for (int p = 0; p < NP; p++) begin
      rtt_wr[p]  = 0;
      rtt_rd[p]  = 0;
      rtt_sum[p] = 0;
      rtt_n[p]   = 0;
      rtt_max[p] = 0;
      rtt_min[p] = '1;
    end
  end

  always @(posedge lclk) begin
    lcycle <= lcycle + 1;
    for (int p = 0; p < NP; p++) begin
      if (!l_rst_n || credits_load) begin
        rtt_wr[p] = 0;
        rtt_rd[p] = 0;
      end else begin
        if (credit_rx_valid && pools_valid_q) begin
          for (int k = 0; k < int'(returned[p]); k++) begin
            if (rtt_rd[p] != rtt_wr[p]) begin
              longint unsigned d;
              d = lcycle - rtt_time[p][rtt_rd[p]%RING];
              rtt_sum[p] += d;
              rtt_n[p] += 1;
              if (d > rtt_max[p]) rtt_max[p] = d;
              if (d < rtt_min[p]) rtt_min[p] = d;
              rtt_rd[p] += 1;
            end
          end
        end
        if (credit_take[p]) begin
          rtt_time[p][rtt_wr[p]%RING] = lcycle;
          rtt_wr[p] += 1;
        end
      end
    end
  end

  final begin
    for (int p = 0; p < NP; p++) begin
      if (rtt_n[p] != 0) begin
        // One output line from two calls (the format would pass 100 columns).
        $write("LATENCY credit round trip %0s (%m): ", POOL_NAME[p]);
        $display("mean %0.1f min %0d max %0d lclk cycles, %0d credits",
                 real'(rtt_sum[p]) / real'(rtt_n[p]), rtt_min[p], rtt_max[p], rtt_n[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Class outputs: hold while waiting, unit count of the header
  // ---------------------------------------------------------------------------------------------
  localparam int COUNT_W = $clog2(dnb_pkg::max_msg_units(CFG) + 1);
  logic [2:0][COUNT_W-1:0] exp_num_units;
  logic [2:0][64*dnb_pkg::max_msg_units(CFG)+COUNT_W-1:0] cls_msg;

  always_comb begin
    for (int unsigned c = 0; c < 3; c++) begin
      exp_num_units[c] =
          COUNT_W'(unsigned'(dnb_pkg::msg_units_narrow(CFG, cls_data[c][63:0], int'(narrow_log2))));
      cls_msg[c] = {cls_num_units[c], cls_data[c]};
    end
  end

  for (genvar c = 0; c < 3; c++) begin : g_class
    a_msg_hold :
    assert property (@(posedge lclk) disable iff (!l_rst_n) cls_valid[c] && !cls_ready[c] &&
                     link_usable |=> !link_usable || (cls_valid[c] && $stable(
        cls_msg[c]
    )));
    a_msg_units :
    assert property (@(posedge lclk) disable iff (!l_rst_n)
                     cls_valid[c] |-> (cls_num_units[c] == exp_num_units[c]));
  end

  // ---------------------------------------------------------------------------------------------
  // W beats of a write never precede its AW: one flag per tag value, set by the AW handed over,
  // cleared by the last W beat; every W beat needs its flag. Cleared when the link goes down.
  // ---------------------------------------------------------------------------------------------
  localparam int TAGV = 1 << dnb_pkg::TAG_FIELD_W;
  logic               [                TAGV-1:0] aw_sent_q;
  logic                                          req_fire;
  logic                                          req_last;
  dnb_pkg::msg_type_e                            req_type;
  logic               [dnb_pkg::TAG_FIELD_W-1:0] req_tag;

  always_comb begin
    req_fire = cls_valid[REQ] && cls_ready[REQ];
    // header unit: [3:0] type, [4] last (W), [15:8] tag
    req_type = dnb_pkg::msg_type_e'(cls_data[REQ][3:0]);
    req_last = cls_data[REQ][4];
    req_tag  = cls_data[REQ][15:8];
  end

  // The record holds for one link epoch: it clears when the link goes down, not when the link
  // stops being usable through a crossing reset, since a message already in a class register
  // (a W beat whose AW left in this epoch) may still be taken before the link goes down.
  always_ff @(posedge lclk) begin
    if (!l_rst_n || !link_up) begin
      aw_sent_q <= '0;
    end else if (req_fire && (req_type == dnb_pkg::MSG_AW)) begin
      aw_sent_q[req_tag] <= 1'b1;
    end else if (req_fire && (req_type == dnb_pkg::MSG_W) && req_last) begin
      aw_sent_q[req_tag] <= 1'b0;
    end
  end

  a_w_after_aw :
  assert property (@(posedge lclk) disable iff (!l_rst_n) req_fire &&
                   (req_type == dnb_pkg::MSG_W) |-> aw_sent_q[req_tag]);
  a_aw_once :
  assert property (@(posedge lclk) disable iff (!l_rst_n) req_fire &&
                   (req_type == dnb_pkg::MSG_AW) |-> !aw_sent_q[req_tag]);

  // ---------------------------------------------------------------------------------------------
  // Data-width conversion
  // ---------------------------------------------------------------------------------------------
  localparam int DW = CFG.axi_data_w;
  localparam int SW = CFG.axi_data_w / 8;

  for (genvar k = 0; k < 2; k++) begin : g_conv
    a_piece_hold :
    assert property (@(posedge aclk) disable iff (!a_rst_n) conv_hold[k] && conv_valid[k] &&
                     !conv_ready[k] |=> conv_valid[k] && $stable(
        conv_piece[k]
    ));
    a_pieces_left :
    assert property (@(posedge aclk) disable iff (!a_rst_n)
                     conv_hold[k] |-> (conv_left[k] != '0) && (conv_left[k] <= 5'd16));
    a_piece_valid_held :
    assert property (@(posedge aclk) disable iff (!a_rst_n) conv_hold[k] |-> conv_valid[k]);
  end

  a_wr_tag_limit :
  assert property (@(posedge aclk) disable iff (!a_rst_n) wr_alloc_valid && limit_on |-> ($bits(
      wr_limit
  )'(wr_alloc_tag) < wr_limit));
  a_rd_tag_limit :
  assert property (@(posedge aclk) disable iff (!a_rst_n) rd_alloc_valid && limit_on |-> ($bits(
      rd_limit
  )'(rd_alloc_tag) < rd_limit));
  a_w_chunk_range :
  assert
      property (@(posedge aclk) disable iff (!a_rst_n) w_mid_beat |-> (w_chunk <= w_chunk_final));
  a_w_ready_last_chunk :
  assert property (@(posedge aclk) disable iff (!a_rst_n) wready |-> w_chunk_last);
  a_w_compact :
  assert property (@(posedge aclk) disable iff (!a_rst_n) w_out_valid &&
                   (w_out_narrow != '0) |-> ((w_out_data >> (DW >> w_out_narrow)) == '0) &&
                   ((w_out_strb >> (SW >> w_out_narrow)) == '0));
  a_r_compact :
  assert property (@(posedge aclk) disable iff (!a_rst_n) r_out_valid &&
                   (a_narrow_log2 != '0) |-> ((r_out_data >> (DW >> a_narrow_log2)) == '0));

  a_evt_report_counted :
  assert property (
      @(posedge lclk) disable iff (!l_rst_n) evt_report_valid |-> (evt_rule_errors != '0));

endmodule

bind dnb_tx_bridge dnb_tx_bridge_sva #(
    .CFG(CFG),
    .AW_W($bits(
        {
          s_axi_awid,
          s_axi_awaddr,
          s_axi_awlen,
          s_axi_awsize,
          s_axi_awburst,
          s_axi_awlock,
          s_axi_awcache,
          s_axi_awprot,
          s_axi_awqos,
          s_axi_awregion,
          s_axi_awuser
        }
    )),
    .W_W($bits({s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wuser})),
    .AR_W($bits(
        {
          s_axi_arid,
          s_axi_araddr,
          s_axi_arlen,
          s_axi_arsize,
          s_axi_arburst,
          s_axi_arlock,
          s_axi_arcache,
          s_axi_arprot,
          s_axi_arqos,
          s_axi_arregion,
          s_axi_aruser
        }
    )),
    .S_W($bits(
        {
          s_axis_tdata,
          s_axis_tstrb,
          s_axis_tkeep,
          s_axis_tlast,
          s_axis_tid,
          s_axis_tdest,
          s_axis_tuser
        }
    )),
    .B_W($bits({m_axi_bid, m_axi_bresp, m_axi_buser})),
    .R_W($bits({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser})),
    .CONV_W($bits(
        {aw_p_id, aw_p_addr, aw_p_len, aw_p_size, aw_p_burst, aw_p_lock, aw_p_user, aw_p_wdesc}
    ))
) u_dnb_tx_bridge_sva (
    .aclk(aclk),
    .a_rst_n(a_rst_n),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .aw_payload({
      s_axi_awid,
      s_axi_awaddr,
      s_axi_awlen,
      s_axi_awsize,
      s_axi_awburst,
      s_axi_awlock,
      s_axi_awcache,
      s_axi_awprot,
      s_axi_awqos,
      s_axi_awregion,
      s_axi_awuser
    }),
    .wvalid(s_axi_wvalid),
    .wready(s_axi_wready),
    .w_payload({s_axi_wdata, s_axi_wstrb, s_axi_wlast, s_axi_wuser}),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .ar_payload({
      s_axi_arid,
      s_axi_araddr,
      s_axi_arlen,
      s_axi_arsize,
      s_axi_arburst,
      s_axi_arlock,
      s_axi_arcache,
      s_axi_arprot,
      s_axi_arqos,
      s_axi_arregion,
      s_axi_aruser
    }),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .t_payload({
      s_axis_tdata, s_axis_tstrb, s_axis_tkeep, s_axis_tlast, s_axis_tid, s_axis_tdest, s_axis_tuser
    }),
    .bvalid(m_axi_bvalid),
    .bready(m_axi_bready),
    .b_payload({m_axi_bid, m_axi_bresp, m_axi_buser}),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .r_payload({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser}),
    .wr_alloc_valid(wr_alloc_valid),
    .wr_alloc_tag(wr_alloc_tag),
    .rd_alloc_valid(rd_alloc_valid),
    .rd_alloc_tag(rd_alloc_tag),
    .wr_busy(trk.wr_busy),
    .wr_head(trk.wr_head),
    .wr_failed(trk.wr_failed),
    .wr_data_done(trk.wr_data_done),
    .wr_release_valid(trk.wr_release_valid),
    .wr_release_tag(trk.wr_release_tag),
    .rd_busy(trk.rd_busy),
    .rd_head(trk.rd_head),
    .rd_failed(trk.rd_failed),
    .rd_release_valid(trk.rd_release_valid),
    .rd_release_tag(trk.rd_release_tag),
    .rsv_valid(trk.rsv_valid),
    .rsv_slots(trk.rsv_slots),
    .rob_free(trk.rob_free),
    .conv_hold({u_ar_conv.hold_q, u_aw_conv.hold_q}),
    .conv_left({u_ar_conv.left_q, u_aw_conv.left_q}),
    .conv_valid({ar_p_valid, aw_p_valid}),
    .conv_ready({ar_p_ready, aw_p_ready}),
    .conv_piece({
      $bits(aw_p_wdesc)'(0),
      ar_p_id,
      ar_p_addr,
      ar_p_len,
      ar_p_size,
      ar_p_burst,
      ar_p_lock,
      ar_p_user,
      aw_p_id,
      aw_p_addr,
      aw_p_len,
      aw_p_size,
      aw_p_burst,
      aw_p_lock,
      aw_p_user,
      aw_p_wdesc
    }),
    .limit_on(u_tracker.limit_on),
    .wr_limit(u_tracker.wr_limit),
    .rd_limit(u_tracker.rd_limit),
    .w_mid_beat(u_w_path.mid_beat_q),
    .w_chunk_last(u_w_path.chunk_last),
    .w_chunk(u_w_path.chunk),
    .w_chunk_final(u_w_path.chunk_final),
    .w_out_valid(u_w_path.fifo_valid),
    .w_out_narrow(u_w_path.out_beat.narrow),
    .w_out_data(u_w_path.out_beat.data),
    .w_out_strb(u_w_path.out_beat.strb),
    .r_out_valid(u_rsp_intake.r_fifo_valid),
    .a_narrow_log2(a_narrow_log2),
    .r_out_data(u_rsp_intake.r_data),
    .lclk(lclk),
    .l_rst_n(l_rst_n),
    .link_up(link.link_up),
    .link_usable(link.link_up && !link.width_mismatch && lx_rst_n),
    .narrow_log2(link.narrow_log2),
    .credits_load(link.credits_load),
    .partner_pools(link.partner_pools),
    .credit_rx_valid(credit_rx.valid),
    .credit_rx_credits(credit_rx.credits),
    .credit_available(u_lclk.u_credits.available),
    .credit_take(u_lclk.take),
    .cls_valid({strm_msg.valid, rsp_msg.valid, req_msg.valid}),
    .cls_ready({strm_msg.ready, rsp_msg.ready, req_msg.ready}),
    .cls_data({strm_msg.data, rsp_msg.data, req_msg.data}),
    .cls_num_units({strm_msg.num_units, rsp_msg.num_units, req_msg.num_units}),
    .evt_report_valid(u_evt_cdc.dst_valid && u_evt_cdc.l_word.report_valid),
    .evt_rule_errors(u_evt_cdc.l_word.axi_rule_errors)
);
