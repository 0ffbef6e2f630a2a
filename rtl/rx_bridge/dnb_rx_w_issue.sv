// dnb_rx_w_issue: AXI4 manager W issue (aclk): beats behind their AW, zero-strobe completion.
//
// Function: every AW handshake on m_axi pushes its AWLEN into the W issue queue (dnb_fifo_sync,
//   WQ_DEPTH deep; the AW side loads a request only while two places are free). W beats from the
//   head of the W crossing queue are issued only for the write at the head of this queue, so a
//   beat never runs ahead of its AW; the burst is framed by count (beat AWLEN carries WLAST, which
//   equals the message's last flag in every correct stream), WSTRB all ones when the message had
//   no strobe units. On a link whose partner is narrower (narrow_log2 = n > 0) the beats arrive
//   in compact form, each placed into the byte lanes of its address (dnb_rx_conv_place; address
//   from the queued AWADDR, AWSIZE, AWBURST, AWLEN), strobes likewise; n = 0: no change. A head
//   entry is read and dropped when the aclk view is not usable, shows a loss, or has another
//   epoch. At a link loss every write whose AW has had (or will finish) its
//   handshake is completed: old_count counts the queue entries of ended epochs (always the oldest
//   ones), and while it is not zero the head write's remaining beats are issued with WSTRB = 0,
//   WDATA = 0, WUSER = 0 and WLAST on the last, so the completer fabric sees whole bursts and
//   writes nothing more. A beat already presented stays until its handshake.
// Latency: one cycle from the crossing queue head to WVALID; one beat per cycle.
// Handshakes: AXI4 W valid/ready, valid and payload from registers; q_ready is high in the cycles
//   in which the head is dropped or issued.
// Reset: synchronous; queue empty, channel idle. Payload registers are not reset.
module dnb_rx_w_issue #(
    parameter dnb_pkg::cfg_t CFG      = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int unsigned   WQ_DEPTH = 16
) (
    // Clock and reset (aclk)
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // aclk link view
    input  logic                                                                 usable,
    input  logic [                                      dnb_rx_pkg::EPOCH_W-1:0] epoch,
    input  logic                                                                 link_lost,
    // AW handshakes on m_axi
    input  logic                                                                 aw_fire,
    input  logic                                                                 aw_fire_old,
    input  logic [                                                          7:0] aw_fire_len,
    input  logic [                                                          2:0] aw_fire_size,
    input  logic [                                                          1:0] aw_fire_burst,
    input  logic [                                  dnb_rx_pkg::CONV_ADDR_W-1:0] aw_fire_addr,
    output logic                                                                 aw_side_ready,
    // Data-width ratio (aclk copy of dnb_link_if.narrow_log2, fixed while usable)
    input  logic [                                   dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2,
    // W crossing queue head: {epoch, WSTRB, WDATA, w_meta_t}
    input  logic                                                                 q_valid,
    output logic                                                                 q_ready,
    input  logic [dnb_rx_pkg::EPOCH_W+dnb_rx_pkg::w_entry_w(CFG.axi_data_w)-1:0] q_data,
    // AXI4 manager W channel
    output logic                                                                 w_valid,
    input  logic                                                                 w_ready,
    output logic [                                           CFG.axi_data_w-1:0] w_data,
    output logic [                                         CFG.axi_data_w/8-1:0] w_strb,
    output logic                                                                 w_last,
    output logic [                                           CFG.axi_user_w-1:0] w_user
);

  localparam int DW = CFG.axi_data_w;
  localparam int SW = DW / 8;
  localparam int EW = dnb_rx_pkg::EPOCH_W;
  localparam int MW = dnb_rx_pkg::W_META_W;
  localparam int W_E = dnb_rx_pkg::w_entry_w(DW);
  localparam int CNT_W = $clog2(WQ_DEPTH + 1);
  localparam logic [CNT_W-1:0] AW_ROOM_MAX = CNT_W'(WQ_DEPTH - 2);
  localparam int AW_W = dnb_rx_pkg::CONV_ADDR_W;
  localparam int RATIOS = dnb_rx_pkg::conv_ratios(DW);

  // One W issue queue entry: the burst of one AW handshake.
  typedef struct packed {
    logic [AW_W-1:0] addr;
    logic [2:0]      size;
    logic [1:0]      burst;
    logic [7:0]      len;
  } wq_entry_t;

  localparam int WQ_W = $bits(wq_entry_t);

  if (WQ_DEPTH < 4) begin : g_bad_depth
    $error("dnb_rx_w_issue: WQ_DEPTH must be at least 4");
  end

  // Crossing queue head
  logic                [            EW-1:0] q_epoch;
  dnb_rx_pkg::w_meta_t                      q_meta;
  logic                [            DW-1:0] q_wdata;
  logic                [            SW-1:0] q_wstrb;
  logic                                     head_ok;
  logic                                     drop;

  // W issue queue
  logic                                     wq_wr_ready;
  logic                                     wq_valid;
  logic                                     wq_pop;
  logic                [               7:0] wq_len;
  wq_entry_t                                wq_in;
  wq_entry_t                                wq_head;
  logic                [          WQ_W-1:0] wq_head_bits;
  logic                [         CNT_W-1:0] wq_count;
  logic                [         CNT_W-1:0] old_count_q;
  logic                [         CNT_W-1:0] old_count_d;

  // Beat issue
  logic                [               7:0] beat_q;
  logic                [               7:0] beat_d;
  logic                                     zero_mode;
  logic                                     out_free;
  logic                                     load_real;
  logic                                     load_zero;
  logic                                     load;
  logic                                     last;
  logic                                     valid_q;
  logic                [            DW-1:0] data_q;
  logic                [            SW-1:0] strb_q;
  logic                                     last_q;
  logic                [CFG.axi_user_w-1:0] user_q;

  // Lane placement
  logic                [        RATIOS-1:0] ratio_sel;
  logic                [          AW_W-1:0] baddr_q;
  logic                [          AW_W-1:0] cur_addr;
  logic                [            DW-1:0] placed_data;
  logic                [            SW-1:0] placed_strb;

  // ---------------------------------------------------------------------------------------------
  // W issue queue: AWLEN of every write whose AW has had its handshake and whose beats are not
  // all issued. The AW side needs two free places: one for the AW handing over in this cycle.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    wq_in.addr  = aw_fire_addr;
    wq_in.size  = aw_fire_size;
    wq_in.burst = aw_fire_burst;
    wq_in.len   = aw_fire_len;
    wq_head     = wq_entry_t'(wq_head_bits);
    wq_len      = wq_head.len;
  end

  dnb_fifo_sync #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(aw_fire),
      .wr_ready(wq_wr_ready),
      .wr_data (wq_in),
      .rd_valid(wq_valid),
      .rd_ready(wq_pop),
      .rd_data (wq_head_bits),
      .count   (wq_count)
  );

  assign aw_side_ready = (wq_count <= AW_ROOM_MAX);

  // Entries of ended epochs: all entries at a loss, then the old AW that finishes afterwards
  // (it is the only one that can be pushed before the new epoch's first AW).
  always_comb begin
    if (link_lost) begin
      old_count_d = wq_count + CNT_W'(aw_fire) - CNT_W'(wq_pop);
    end else begin
      old_count_d = old_count_q + CNT_W'(aw_fire && aw_fire_old) -
          CNT_W'(wq_pop && (old_count_q != '0));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beats: real beats from the crossing queue, or zero-strobe beats for writes of ended epochs
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    q_epoch   = q_data[W_E+:EW];
    q_meta    = dnb_rx_pkg::w_meta_t'(q_data[MW-1:0]);
    q_wdata   = q_data[MW+:DW];
    q_wstrb   = q_data[MW+DW+:SW];
    head_ok   = usable && !link_lost && (q_epoch == epoch);
    drop      = q_valid && !head_ok;
    zero_mode = (old_count_q != '0);
    out_free  = !valid_q || w_ready;
    load_real = !zero_mode && wq_valid && q_valid && head_ok && out_free;
    load_zero = zero_mode && wq_valid && out_free;
    load      = load_real || load_zero;
    last      = (beat_q == wq_len);
    wq_pop    = load && last;
    beat_d    = load ? (last ? '0 : beat_q + 8'd1) : beat_q;
    q_ready   = drop || load_real;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      beat_q      <= '0;
      old_count_q <= '0;
    end else begin
      valid_q     <= load || (valid_q && !w_ready);
      beat_q      <= beat_d;
      old_count_q <= old_count_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lane placement: the first beat's address is AWADDR, each next one follows the burst rules
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ratio_sel = '0;
    for (int n = 0; n < RATIOS; n++) begin
      ratio_sel[n] = (int'(narrow_log2) == n);
    end
    if (ratio_sel == '0) begin
      ratio_sel[0] = 1'b1;
    end
    cur_addr = (beat_q == '0) ? wq_head.addr : baddr_q;
  end

  dnb_rx_conv_place #(
      .DW    (DW),
      .RATIOS(RATIOS)
  ) u_place (
      .in_data  (q_wdata),
      .in_strb  (q_wstrb),
      .addr     (cur_addr),
      .ratio_sel(ratio_sel),
      .out_data (placed_data),
      .out_strb (placed_strb)
  );

  always_ff @(posedge clk) begin
    if (load) begin
      baddr_q <=
          dnb_rx_pkg::conv_next_addr(cur_addr, wq_head.size, wq_head.burst, wq_head.len[3:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      data_q <= load_zero ? '0 : placed_data;
      strb_q <= load_zero ? '0 : placed_strb;
      user_q <= load_zero ? '0 : q_meta.user[CFG.axi_user_w-1:0];
      last_q <= last;
    end
  end

  always_comb begin
    w_valid = valid_q;
    w_data  = data_q;
    w_strb  = strb_q;
    w_last  = last_q;
    w_user  = user_q;
  end

  // The W issue queue never refuses a push (see aw_side_ready); the message's tag and last flag
  // are implied by the order and the count.
  (* maybe_unused *) logic unused_w;
  assign unused_w = wq_wr_ready ^ q_meta.last ^ (^q_meta.tag) ^ (^q_meta.user);

endmodule
