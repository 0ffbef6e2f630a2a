// dnb_axi_checker: AXI4 protocol checker of one port (all five channels), bound to a DUT port.
// Checks (AMBA AXI4 handshake and ordering rules, and the chapter "Top-level ports"):
//   - every VALID stays high until its READY, with the payload unchanged while it waits;
//   - WLAST on beat AWLEN (counted from 0) of each write, W bursts in AW order; W beats may come
//     before their AW (framed by WLAST, checked against AWLEN when the AW arrives);
//   - no BVALID before the AW handshake and the last W handshake of a write of that BID (strictly
//     earlier cycles); no RVALID without an outstanding read of that RID; RLAST on beat ARLEN of
//     the oldest outstanding read of the RID;
//   - in the second and later cycles of a reset every VALID is 0, and so are the READY outputs of
//     the DUT's side; after reset no VALID or READY is unknown;
//   - MANAGER_IS_DUT (the DUT's manager port): WVALID only after the AW handshake of its write
//     (chapter "Protocol layer", manager port).
// MANAGER_IS_DUT selects the DUT's side: 0 the DUT is the subordinate (its AWREADY, WREADY,
// ARREADY are checked in reset), 1 the DUT is the manager (BREADY, RREADY). WR_DEPTH bounds the
// writes tracked at once (AW ahead of W, or W ahead of AW), RD_DEPTH the outstanding reads per ID;
// exceeding either is reported as a checker overflow. The bookkeeping is simulation-only.
module dnb_axi_checker #(
    parameter int ADDR_W = 64,
    parameter int DATA_W = 1024,
    parameter int ID_W = 8,
    parameter int USER_W = 16,
    parameter bit MANAGER_IS_DUT = 1'b0,
    parameter int WR_DEPTH = 512,
    parameter int RD_DEPTH = 64
) (
    // Clock and reset of the port
    input logic                clk,
    input logic                rst_n,
    // Write address channel
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awlock,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic [         3:0] awqos,
    input logic [         3:0] awregion,
    input logic [  USER_W-1:0] awuser,
    input logic                awvalid,
    input logic                awready,
    // Write data channel
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic [  USER_W-1:0] wuser,
    input logic                wvalid,
    input logic                wready,
    // Write response channel
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic [  USER_W-1:0] buser,
    input logic                bvalid,
    input logic                bready,
    // Read address channel
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arlock,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic [         3:0] arqos,
    input logic [         3:0] arregion,
    input logic [  USER_W-1:0] aruser,
    input logic                arvalid,
    input logic                arready,
    // Read data channel
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic [  USER_W-1:0] ruser,
    input logic                rvalid,
    input logic                rready
);

  localparam int NUM_IDS = 1 << ID_W;
  localparam int WR_IDX_W = $clog2(WR_DEPTH);
  localparam int RD_IDX_W = $clog2(RD_DEPTH);
  localparam int CNT_W = 32;
  localparam int BEAT_W = 9;  // beat index within a burst, 0..256

  if (WR_DEPTH != (1 << WR_IDX_W) || RD_DEPTH != (1 << RD_IDX_W) || WR_DEPTH < 2 ||
      RD_DEPTH < 2) begin : g_bad_depth
    $error("dnb_axi_checker: WR_DEPTH and RD_DEPTH must be powers of 2, at least 2");
  end

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // ---------------------------------------------------------------------------------------------
  // Valid held until ready, payload stable while waiting
  // ---------------------------------------------------------------------------------------------
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(
      awvalid,
      awready,
      {
        awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awregion, awuser
      }
  ));
  a_w_hold :
  assert property (p_hold(wvalid, wready, {wdata, wstrb, wlast, wuser}));
  a_b_hold :
  assert property (p_hold(bvalid, bready, {bid, bresp, buser}));
  a_ar_hold :
  assert property (p_hold(
      arvalid,
      arready,
      {
        arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arregion, aruser
      }
  ));
  a_r_hold :
  assert property (p_hold(rvalid, rready, {rid, rdata, rresp, rlast, ruser}));

  // ---------------------------------------------------------------------------------------------
  // Reset values and known control signals
  // ---------------------------------------------------------------------------------------------
  logic dut_readies;

  // The first edge of a reset lets synchronously reset outputs clear; from the second edge on
  // every valid is 0, and so is every ready the DUT drives.
  assign dut_readies = MANAGER_IS_DUT ? (bready || rready) : (awready || wready || arready);

  a_reset_valid :
  assert property (
      @(posedge clk) !rst_n ##1 !rst_n |-> !awvalid && !wvalid && !bvalid && !arvalid && !rvalid);
  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !dut_readies);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready}
  ));

  // ---------------------------------------------------------------------------------------------
  // Write bookkeeping: AW lengths and IDs in AW order; W bursts counted in the same order
  // ---------------------------------------------------------------------------------------------
  // aw_count_q: AW handshakes so far; w_index_q: W bursts completed so far; w_beat_q: beats of the
  // current W burst. The AW of W burst k is AW k. When W runs ahead (w_index_q > aw_count_q) the
  // burst is framed by WLAST and its last beat index kept in lead_last for the AW to match.
  cnt_t aw_count_q;
  cnt_t w_index_q;
  beat_t w_beat_q;
  logic [7:0] aw_len_mem[WR_DEPTH];
  logic [ID_W-1:0] aw_id_mem[WR_DEPTH];
  beat_t lead_last_mem[WR_DEPTH];
  logic signed [CNT_W-1:0] aw_ahead;  // AWs accepted whose W burst is not complete
  logic w_aw_before;  // the AW of the current W burst was accepted in an earlier cycle
  logic w_aw_now;  // it is accepted in this cycle
  logic w_known;
  logic [7:0] w_len;
  logic [ID_W-1:0] w_id;
  logic w_end;  // this W beat ends its burst
  logic aw_of_lead;  // this AW belongs to a W burst already complete

  assign aw_ahead = $signed(aw_count_q - w_index_q);
  assign w_aw_before = aw_ahead > 0;
  assign w_aw_now = aw_fire && aw_ahead == 0;
  assign w_known = w_aw_before || w_aw_now;
  assign w_len = w_aw_before ? aw_len_mem[w_index_q[WR_IDX_W-1:0]] : awlen;
  assign w_id = w_aw_before ? aw_id_mem[w_index_q[WR_IDX_W-1:0]] : awid;
  assign w_end = w_fire && (w_known ? (w_beat_q == beat_t'(w_len)) : wlast);
  assign aw_of_lead = aw_fire && aw_ahead < 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_index_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (aw_fire) aw_count_q <= aw_count_q + 1'b1;
      if (w_end) begin
        w_index_q <= w_index_q + 1'b1;
        w_beat_q  <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_len_mem[aw_count_q[WR_IDX_W-1:0]] <= awlen;
      aw_id_mem[aw_count_q[WR_IDX_W-1:0]]  <= awid;
    end
    if (w_end && !w_known) lead_last_mem[w_index_q[WR_IDX_W-1:0]] <= w_beat_q;
  end

  // A test that drives misplaced WLASTs into the DUT's subordinate port on purpose, to check the
  // DUT's report of them, names it with +AXI_WLAST_ERRORS; the count framing is checked still.
  bit wlast_errors_driven;
  initial wlast_errors_driven = !MANAGER_IS_DUT && $test$plusargs("AXI_WLAST_ERRORS");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_known &&
                   !wlast_errors_driven |-> wlast == (w_beat_q == beat_t'(w_len)));
  a_w_beats :
  assert property (
      @(posedge clk) disable iff (!rst_n) w_fire && w_known |-> w_beat_q <= beat_t'(w_len));
  a_lead_len :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_of_lead |-> beat_t'(awlen) == lead_last_mem[aw_count_q[WR_IDX_W-1:0]]);
  a_lead_partial :
  assert property (
      @(posedge clk) disable iff (!rst_n) aw_fire && aw_ahead == 0 |-> w_beat_q <= beat_t'(awlen));
  a_wr_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) (aw_ahead < WR_DEPTH - 1) &&
                   (aw_ahead > -(WR_DEPTH - 1)));

  if (MANAGER_IS_DUT) begin : g_w_after_aw
    a_w_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> w_aw_before);
  end

  // ---------------------------------------------------------------------------------------------
  // Write responses: per ID, writes with AW and last W done, minus the B handshakes
  // ---------------------------------------------------------------------------------------------
  // Two sources of completed writes can occur in one cycle (the end of the current W burst and
  // the AW of an earlier W burst that ran ahead), so each has its own counter per ID.
  cnt_t b_by_w_q[NUM_IDS];
  cnt_t b_by_aw_q[NUM_IDS];
  cnt_t b_taken_q[NUM_IDS];
  cnt_t b_eligible;

  assign b_eligible = b_by_w_q[bid] + b_by_aw_q[bid] - b_taken_q[bid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        b_by_w_q[i]  <= '0;
        b_by_aw_q[i] <= '0;
        b_taken_q[i] <= '0;
      end
    end else begin
      if (w_end && w_known) b_by_w_q[w_id] <= b_by_w_q[w_id] + 1'b1;
      if (aw_of_lead) b_by_aw_q[awid] <= b_by_aw_q[awid] + 1'b1;
      if (b_fire) b_taken_q[bid] <= b_taken_q[bid] + 1'b1;
    end
  end

  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_eligible != '0);

  // ---------------------------------------------------------------------------------------------
  // Reads: per ID, AR lengths in AR order, beats of the oldest outstanding read
  // ---------------------------------------------------------------------------------------------
  cnt_t        ar_count_q[NUM_IDS];
  cnt_t        r_count_q [NUM_IDS];
  beat_t       r_beat_q  [NUM_IDS];
  logic  [7:0] ar_len_mem[NUM_IDS] [RD_DEPTH];
  logic  [7:0] r_len;
  logic        r_end;

  assign r_len = ar_len_mem[rid][r_count_q[rid][RD_IDX_W-1:0]];
  assign r_end = r_fire && (r_beat_q[rid] == beat_t'(r_len));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        ar_count_q[i] <= '0;
        r_count_q[i]  <= '0;
        r_beat_q[i]   <= '0;
      end
    end else begin
      if (ar_fire) ar_count_q[arid] <= ar_count_q[arid] + 1'b1;
      if (r_end) begin
        r_count_q[rid] <= r_count_q[rid] + 1'b1;
        r_beat_q[rid]  <= '0;
      end else if (r_fire) begin
        r_beat_q[rid] <= r_beat_q[rid] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) ar_len_mem[arid][ar_count_q[arid][RD_IDX_W-1:0]] <= arlen;
  end

  a_r_after_ar :
  assert
      property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count_q[rid] != r_count_q[rid]);
  a_rlast :
  assert property (
      @(posedge clk) disable iff (!rst_n) r_fire |-> rlast == (r_beat_q[rid] == beat_t'(r_len)));
  a_rd_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_fire |-> ar_count_q[arid] - r_count_q[arid] < cnt_t'(RD_DEPTH));

  // ---------------------------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------------------------
  c_aw_wait :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);
  c_w_wait :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire && !w_known);
  c_b_wait :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);
  c_r_wait :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);

endmodule
