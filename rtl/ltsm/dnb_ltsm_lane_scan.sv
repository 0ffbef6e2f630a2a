// dnb_ltsm_lane_scan: per-module lane scan that forms the training results of one module.
//
// Function: after a compare, walks the physical lanes of one module, one lane per cycle, and
//   accumulates what chapter "Link training state machine" needs from the per-lane vectors,
//   instead of a wide one-cycle search: the lanes passing identity and mirror (REVERSAL decision,
//   REPAIRVAL "no aligned data lane"), and for a repair record (REPAIRMB, DATATRAIN, section
//   "Repair records and verdicts") the failed lanes of F in [0, Lb + Sc) counted in the current
//   region [H, H + L + Sc), the lower region [0, Lb/2 + Sc) and the upper region [Lb/2, Lb + Sc),
//   the first 8 failed lanes overall and in the upper region (ascending), and whether a lane of F
//   carries a logical lane in the current receive map. A post cycle forms
//   the record (half_upper, lane list, count, verdict) and the reversal decision.
// Latency: done pulses NP + 1 cycles after start; the outputs hold until the next start.
// Handshakes: none. The per-lane inputs must be held from start until done.
module dnb_ltsm_lane_scan #(
    parameter int NP = 68
) (
    // Clock and reset
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Control
    input  logic                                                start,
    output logic                                                done,
    // Per-lane inputs, receive physical numbering
    input  logic                     [                  NP-1:0] fail_lanes,
    input  logic                     [                  NP-1:0] cmp_fail,
    input  logic                     [                  NP-1:0] cmp_mirror,
    input  logic                     [                  NP-1:0] map_fail,
    // Region bounds and limits (lane indices and counts)
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] range_end,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] low_end,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] high_start,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] cur_lo,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] cur_hi,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] cur_lanes,
    input  logic                     [dnb_ltsm_pkg::LCNT_W-1:0] fail_limit,
    input  logic                     [                     2:0] spares,
    input  logic                                                allow_reversal,
    input  logic                                                narrow_ok,
    input  logic                                                valid_fail,
    // Results
    output dnb_phy_pkg::repair_rec_t                            rec,
    output logic                                                reversed,
    output logic                                                inconclusive,
    output logic                                                no_lane
);

  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int IDX_W = (NP <= 2) ? 1 : $clog2(NP);
  localparam int LIST_N = REC_LANES;
  localparam logic [LCNT_W-1:0] LIST_MAX = LCNT_W'(LIST_N);
  localparam logic [LCNT_W-1:0] LAST = LCNT_W'(NP - 1);

  if (NP < 2 || NP > PHY_MAX_PHYS_LANES) begin : g_bad_np
    $error("dnb_ltsm_lane_scan: NP outside 2..68");
  end

  logic                          run_q;
  logic                          post_q;
  logic                          done_q;
  logic [LCNT_W-1:0]             idx_q;  // lane index, NP <= 2^LCNT_W
  logic [LCNT_W-1:0]             cnt_total_q;
  logic [LCNT_W-1:0]             cnt_low_q;
  logic [LCNT_W-1:0]             cnt_high_q;
  logic [LCNT_W-1:0]             cnt_cur_q;
  logic [LCNT_W-1:0]             carried_q;
  logic [LCNT_W-1:0]             n_id_q;
  logic [LCNT_W-1:0]             n_mir_q;
  logic                          any_fail_q;
  logic [LIST_N-1:0][LANE_W-1:0] list_all_q;
  logic [LIST_N-1:0][LANE_W-1:0] list_high_q;

  // ---------------------------------------------------------------------------------------------
  // Per-lane step
  // ---------------------------------------------------------------------------------------------

  logic [LCNT_W-1:0]             lane;
  logic                          in_range;
  logic                          failed;
  logic                          in_low;
  logic                          in_high;
  logic                          in_cur;
  logic                          carries;
  logic                          last_lane;

  assign lane = idx_q;
  assign in_range = lane < range_end;
  assign failed = fail_lanes[idx_q[IDX_W-1:0]] && in_range;
  assign in_low = lane < low_end;
  assign in_high = lane >= high_start;
  assign in_cur = (lane >= cur_lo) && (lane < cur_hi);
  // Logical lanes take the lanes without a map failure in ascending order from H.
  assign carries = in_range && (lane >= cur_lo) && !map_fail[idx_q[IDX_W-1:0]] &&
      (carried_q < cur_lanes);
  assign last_lane = (idx_q == LAST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      post_q <= 1'b0;
      done_q <= 1'b0;
      idx_q  <= '0;
    end else begin
      done_q <= post_q;
      post_q <= run_q && last_lane;
      if (start) begin
        run_q <= 1'b1;
        idx_q <= '0;
      end else if (run_q) begin
        run_q <= !last_lane;
        idx_q <= last_lane ? '0 : idx_q + 1'b1;
      end
    end
  end

  // Accumulators: datapath registers, cleared by start.
  always_ff @(posedge clk) begin
    if (start) begin
      cnt_total_q <= '0;
      cnt_low_q   <= '0;
      cnt_high_q  <= '0;
      cnt_cur_q   <= '0;
      carried_q   <= '0;
      n_id_q      <= '0;
      n_mir_q     <= '0;
      any_fail_q  <= 1'b0;
      list_all_q  <= '0;
      list_high_q <= '0;
    end else if (run_q) begin
      if (failed) begin
        cnt_total_q <= cnt_total_q + 1'b1;
        if (cnt_total_q < LIST_MAX) list_all_q[cnt_total_q[2:0]] <= idx_q;
        if (in_low) cnt_low_q <= cnt_low_q + 1'b1;
        if (in_high) begin
          cnt_high_q <= cnt_high_q + 1'b1;
          if (cnt_high_q < LIST_MAX) list_high_q[cnt_high_q[2:0]] <= idx_q;
        end
        if (in_cur) cnt_cur_q <= cnt_cur_q + 1'b1;
      end
      if (carries) carried_q <= carried_q + 1'b1;
      // A lane of F that carries a logical lane: F holds this compare's failures and, in
      // MBINIT.REPAIRMB, those of REPAIRVAL and REVERSAL (a lane stuck at 0 passes the
      // self-synchronizing PRBS check, so it is found only by the earlier lane checks).
      if (carries && failed) any_fail_q <= 1'b1;
      if (in_range && !cmp_fail[idx_q[IDX_W-1:0]]) n_id_q <= n_id_q + 1'b1;
      if (in_range && allow_reversal && cmp_mirror[idx_q[IDX_W-1:0]]) n_mir_q <= n_mir_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Post cycle: record and reversal decision
  // ---------------------------------------------------------------------------------------------

  logic     [LCNT_W-1:0] sc;
  logic                  half_upper;
  logic     [LCNT_W-1:0] sel_cnt;
  logic     [LCNT_W-1:0] list_cnt;
  logic                  list_upper;
  verdict_e              verdict;

  assign sc         = LCNT_W'(spares);
  assign half_upper = (cnt_low_q > sc) && (cnt_high_q <= sc);
  assign sel_cnt    = half_upper ? cnt_high_q : cnt_low_q;
  // More than 8 failed lanes: only those of the region half_upper selects are listed.
  assign list_upper = (cnt_total_q > LIST_MAX) && half_upper;
  assign list_cnt   = (cnt_total_q <= LIST_MAX) ? cnt_total_q : sel_cnt;

  always_comb begin
    if (valid_fail) verdict = VERDICT_SPEED;
    else if (!any_fail_q) verdict = VERDICT_PASS;
    else if (cnt_cur_q <= sc) verdict = VERDICT_REPAIR;
    else if (narrow_ok && (sel_cnt <= sc) && (cnt_total_q <= fail_limit)) verdict = VERDICT_WIDTH;
    else verdict = VERDICT_SPEED;
  end

  logic [LIST_N-1:0][LANE_W-1:0] list_sel;

  // Entries past the count are sent as 0.
  always_comb begin
    for (int k = 0; k < LIST_N; k++) begin
      list_sel[k] = (LCNT_W'(unsigned'(k)) < list_cnt) ?
          (list_upper ? list_high_q[k] : list_all_q[k]) : '0;
    end
  end

  repair_rec_t rec_q;
  logic        reversed_q;
  logic        inconclusive_q;
  logic        no_lane_q;

  always_ff @(posedge clk) begin
    if (post_q) begin
      rec_q.lane       <= list_sel;
      rec_q.count      <= (list_cnt > LIST_MAX) ? 4'(LIST_MAX) : 4'(list_cnt);
      rec_q.valid_fail <= valid_fail;
      rec_q.half_upper <= half_upper;
      rec_q.verdict    <= verdict;
      reversed_q       <= n_mir_q > n_id_q;
      inconclusive_q   <= n_mir_q == n_id_q;
      no_lane_q        <= n_id_q == '0;
    end
  end

  assign done         = done_q;
  assign rec          = rec_q;
  assign reversed     = reversed_q;
  assign inconclusive = inconclusive_q;
  assign no_lane      = no_lane_q;

endmodule
