// dnb_ltsm_results: compare control and training results of the pattern substates.
//
// Function: starts the logical PHY compare of a pattern substate (REPAIRCLK, REPAIRVAL, REVERSAL,
//   REPAIRMB, DATATRAIN) when the partner's first START_REQ is acted on, and on cmp_done forms the
//   local result of chapter "Link training state machine": the module masks of REPAIRCLK
//   (track/clock failures), REPAIRVAL (valid-lane failures, modules without an aligned data lane)
//   and REVERSAL (reversed, inconclusive), or one repair record per module (REPAIRMB, DATATRAIN)
//   through the per-module lane scans. Keeps the failed-lane masks F (receive numbering, lanes
//   [0, Lb + Sc)) and F_hard (cleared per module when a failed-over module rejoins), records the
//   partner's results (RESULT_REQ fields and records), and
//   gives the link verdict (largest verdict of all records of both dies) with its worst record.
// Latency: result_ready rises 1 cycle after cmp_done (REPAIRCLK) or NP + 4 cycles after it
//   (scanned results); it clears when the state changes.
// Handshakes: none; start_compare, cmp_done and peer_result are one-cycle pulses.
module dnb_ltsm_results #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // State
    input dnb_phy_pkg::ltsm_state_e state,
    input logic state_change,
    // Training configuration, sampled at every compare start
    input logic [dnb_reg_pkg::LANE_ERR_W-1:0] lane_err_limit,
    input logic [dnb_reg_pkg::TIMER_W-1:0] compare_length,
    // Compare with the logical PHY receive side
    input logic start_compare,
    output logic cmp_start,
    output logic [dnb_reg_pkg::TIMER_W-1:0] cmp_length,
    output logic [dnb_reg_pkg::LANE_ERR_W-1:0] cmp_err_limit,
    input logic cmp_done,
    input logic [CFG.num_modules-1:0][CFG.lanes+CFG.spares-1:0] cmp_lane_fail,
    input logic [CFG.num_modules-1:0][CFG.lanes+CFG.spares-1:0] cmp_lane_mirror,
    input logic [CFG.num_modules-1:0] cmp_valid_fail,
    input logic [CFG.num_modules-1:0] cmp_track_fail,
    // Failed-lane masks
    input logic f_clear,
    input logic f_save,
    input logic f_restore,
    input logic [CFG.num_modules-1:0] f_clear_modules,
    // Negotiated parameters
    input logic [CFG.num_modules-1:0] module_mask,
    input dnb_pkg::width_e base_width,
    input logic [dnb_ltsm_pkg::LCNT_W-1:0] base_lanes,
    input logic [2:0] spares,
    input logic allow_reversal,
    input logic narrow_ok,
    // Receive map in use
    input logic [CFG.num_modules-1:0][CFG.lanes+CFG.spares-1:0] rx_fail,
    input logic [CFG.num_modules-1:0] rx_half_upper,
    input dnb_pkg::width_e width,
    // Partner's results (RESULT_REQ acted on)
    input logic peer_result,
    input logic [dnb_ltsm_pkg::MOD_W-1:0] peer_module,
    input logic [dnb_ltsm_pkg::INFO_W-1:0] peer_info,
    input logic [63:0] peer_data,
    // Local results
    output logic result_ready,
    output logic [3:0] local_mask_a,
    output logic [3:0] local_mask_b,
    output dnb_phy_pkg::repair_rec_t [CFG.num_modules-1:0] rec_local,
    // Partner's results
    output logic [3:0] peer_mask_a,
    output logic [3:0] peer_mask_b,
    output dnb_phy_pkg::repair_rec_t [CFG.num_modules-1:0] rec_peer,
    // Reversal
    output logic [CFG.num_modules-1:0] reversed_local,
    output logic [CFG.num_modules-1:0] peer_reversed,
    // Link verdict of REPAIRMB and DATATRAIN
    output dnb_phy_pkg::verdict_e link_verdict,
    output logic [dnb_ltsm_pkg::MOD_W-1:0] worst_module,
    output logic [3:0] worst_count
);

  import dnb_phy_pkg::*;
  import dnb_ltsm_pkg::*;

  localparam int NM = CFG.num_modules;
  localparam int NP = CFG.lanes + CFG.spares;
  localparam logic [LCNT_W-1:0] N = LCNT_W'(CFG.lanes);

  if (NM < 1 || NM > 4) begin : g_bad_modules
    $error("dnb_ltsm_results: num_modules outside 1..4");
  end

  // ---------------------------------------------------------------------------------------------
  // Region bounds (static during a scan; registered to keep the scan path short)
  // ---------------------------------------------------------------------------------------------

  logic [LCNT_W-1:0]             range_end_q;
  logic [LCNT_W-1:0]             low_end_q;
  logic [LCNT_W-1:0]             high_start_q;
  logic [LCNT_W-1:0]             fail_limit_q;
  logic [LCNT_W-1:0]             cur_lanes_q;
  logic [    NM-1:0][LCNT_W-1:0] cur_lo_q;
  logic [    NM-1:0][LCNT_W-1:0] cur_hi_q;
  logic                          scan_narrow_ok_q;
  logic [    NP-1:0]             range_mask;
  logic [LCNT_W-1:0]             cur_lanes;

  assign cur_lanes = N >> 2'(width);

  always_ff @(posedge clk) begin
    range_end_q      <= base_lanes + LCNT_W'(spares);
    low_end_q        <= (base_lanes >> 1) + LCNT_W'(spares);
    high_start_q     <= base_lanes >> 1;
    fail_limit_q     <= base_lanes >> 2;
    cur_lanes_q      <= cur_lanes;
    scan_narrow_ok_q <= narrow_ok && (width == base_width);
    for (int m = 0; m < NM; m++) begin
      cur_lo_q[m] <= ((width != base_width) && rx_half_upper[m]) ? cur_lanes : '0;
      cur_hi_q[m] <= (((width != base_width) && rx_half_upper[m]) ? cur_lanes : '0) + cur_lanes +
          LCNT_W'(spares);
    end
  end

  for (genvar a = 0; a < NP; a++) begin : g_range
    localparam logic [LCNT_W-1:0] LANE = LCNT_W'(a);
    assign range_mask[a] = LANE < range_end_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Compare sequencing
  // ---------------------------------------------------------------------------------------------

  logic                               cmp_start_q;
  logic [   dnb_reg_pkg::TIMER_W-1:0] cmp_length_q;
  logic [dnb_reg_pkg::LANE_ERR_W-1:0] cmp_err_limit_q;
  logic                               cmp_running_q;
  logic                               scan_start_q;
  logic                               scanning_q;
  logic                               ready_q;
  logic                               compare_end;
  logic [                     NM-1:0] scan_done;

  assign compare_end = cmp_done && cmp_running_q && is_pattern_state(state) && !state_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_start_q     <= 1'b0;
      cmp_length_q    <= '0;
      cmp_err_limit_q <= '0;
      cmp_running_q   <= 1'b0;
      scan_start_q    <= 1'b0;
      scanning_q      <= 1'b0;
      ready_q         <= 1'b0;
    end else begin
      cmp_start_q  <= start_compare && !state_change;
      scan_start_q <= compare_end && (state != LTSM_MBINIT_REPAIRCLK);
      if (start_compare && !state_change) cmp_length_q <= compare_length;
      // TRAIN_CFG.LANE_ERR_LIMIT at each compare start, as TMR_COMPARE_LENGTH: a value written in
      // ACTIVE applies from the next retrain, which does not pass MBINIT.PARAM.
      if (start_compare && !state_change) cmp_err_limit_q <= lane_err_limit;
      if (state_change) begin
        cmp_running_q <= 1'b0;
        scanning_q    <= 1'b0;
        ready_q       <= 1'b0;
        scan_start_q  <= 1'b0;
      end else begin
        if (start_compare) cmp_running_q <= 1'b1;
        else if (cmp_done) cmp_running_q <= 1'b0;
        if (scan_start_q) scanning_q <= 1'b1;
        else if (scan_done[0]) scanning_q <= 1'b0;
        if ((compare_end && (state == LTSM_MBINIT_REPAIRCLK)) || (scanning_q && scan_done[0])) begin
          ready_q <= 1'b1;
        end
      end
    end
  end

  assign cmp_start     = cmp_start_q;
  assign cmp_length    = cmp_length_q;
  assign cmp_err_limit = cmp_err_limit_q;
  assign result_ready  = ready_q;

  // ---------------------------------------------------------------------------------------------
  // Lane scans, one per module
  // ---------------------------------------------------------------------------------------------

  logic        [NM-1:0][NP-1:0] f_q;
  logic        [NM-1:0][NP-1:0] f_hard_q;
  repair_rec_t [NM-1:0]         scan_rec;
  logic        [NM-1:0]         scan_reversed;
  logic        [NM-1:0]         scan_inconclusive;
  logic        [NM-1:0]         scan_no_lane;

  for (genvar m = 0; m < NM; m++) begin : g_scan
    dnb_ltsm_lane_scan #(
        .NP(NP)
    ) u_scan (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (scan_start_q),
        .done          (scan_done[m]),
        .fail_lanes    (f_q[m]),
        .cmp_fail      (cmp_lane_fail[m]),
        .cmp_mirror    (cmp_lane_mirror[m]),
        .map_fail      (rx_fail[m]),
        .range_end     (range_end_q),
        .low_end       (low_end_q),
        .high_start    (high_start_q),
        .cur_lo        (cur_lo_q[m]),
        .cur_hi        (cur_hi_q[m]),
        .cur_lanes     (cur_lanes_q),
        .fail_limit    (fail_limit_q),
        .spares        (spares),
        .allow_reversal(allow_reversal),
        .narrow_ok     (scan_narrow_ok_q),
        .valid_fail    (cmp_valid_fail[m]),
        .rec           (scan_rec[m]),
        .reversed      (scan_reversed[m]),
        .inconclusive  (scan_inconclusive[m]),
        .no_lane       (scan_no_lane[m])
    );
  end

  logic scan_end;
  assign scan_end = scanning_q && scan_done[0] && !state_change;

  // ---------------------------------------------------------------------------------------------
  // Failed-lane masks F and F_hard
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n || f_clear) begin
      f_q      <= '0;
      f_hard_q <= '0;
    end else if (f_clear_modules != '0) begin
      // Rejoin: failed-over modules are tried again with no failed lane.
      for (int m = 0; m < NM; m++) begin
        if (f_clear_modules[m]) begin
          f_q[m]      <= '0;
          f_hard_q[m] <= '0;
        end
      end
    end else begin
      if (f_save) f_hard_q <= f_q;
      if (f_restore) begin
        f_q <= f_hard_q;
      end else if (compare_end && (state != LTSM_MBINIT_REPAIRCLK) &&
                   (state != LTSM_MBINIT_REVERSAL)) begin
        for (int m = 0; m < NM; m++) f_q[m] <= f_q[m] | (cmp_lane_fail[m] & range_mask);
      end else if (scan_end && (state == LTSM_MBINIT_REVERSAL)) begin
        // Lanes failing in the chosen orientation.
        for (int m = 0; m < NM; m++) begin
          f_q[m] <= f_q[m] |
              ((scan_reversed[m] ? ~cmp_lane_mirror[m] : cmp_lane_fail[m]) & range_mask);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Local results
  // ---------------------------------------------------------------------------------------------

  logic        [   3:0] mask4;
  logic        [   3:0] local_a_q;
  logic        [   3:0] local_b_q;
  logic        [NM-1:0] reversed_q;
  repair_rec_t [NM-1:0] rec_local_q;

  assign mask4 = 4'(module_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_a_q  <= '0;
      local_b_q  <= '0;
      reversed_q <= '0;
    end else if (f_clear) begin
      local_a_q  <= '0;
      local_b_q  <= '0;
      reversed_q <= '0;
    end else if (compare_end) begin
      // REVERSAL, REPAIRMB and DATATRAIN results come at the end of the scan.
      if (state == LTSM_MBINIT_REPAIRCLK) begin
        local_a_q <= 4'(cmp_track_fail) & mask4;
        local_b_q <= '0;
      end else if (state == LTSM_MBINIT_REPAIRVAL) begin
        local_a_q <= 4'(cmp_valid_fail) & mask4;
      end
    end else if (scan_end) begin
      if (state == LTSM_MBINIT_REPAIRVAL) begin
        local_b_q <= 4'(scan_no_lane) & mask4;
      end else if (state == LTSM_MBINIT_REVERSAL) begin
        local_a_q  <= 4'(scan_reversed) & mask4;
        local_b_q  <= 4'(scan_inconclusive) & mask4;
        reversed_q <= scan_reversed & module_mask;
      end
    end
  end

  // Records: datapath registers, written at the end of the scan of REPAIRMB and DATATRAIN.
  always_ff @(posedge clk) begin
    if (scan_end && is_record_state(state)) rec_local_q <= scan_rec;
  end

  assign local_mask_a   = local_a_q;
  assign local_mask_b   = local_b_q;
  assign rec_local      = rec_local_q;
  assign reversed_local = reversed_q;

  // ---------------------------------------------------------------------------------------------
  // Partner's results
  // ---------------------------------------------------------------------------------------------

  logic        [   3:0] peer_a_q;
  logic        [   3:0] peer_b_q;
  logic        [NM-1:0] peer_reversed_q;
  repair_rec_t [NM-1:0] rec_peer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || f_clear) begin
      peer_a_q        <= '0;
      peer_b_q        <= '0;
      peer_reversed_q <= '0;
    end else if (state_change) begin
      peer_a_q <= '0;
      peer_b_q <= '0;
    end else if (peer_result && !is_record_state(state)) begin
      peer_a_q <= peer_info[INFO_MASK_LSB+:4] & mask4;
      peer_b_q <= peer_info[INFO_MASK2_LSB+:4] & mask4;
      if (state == LTSM_MBINIT_REVERSAL) begin
        peer_reversed_q <= NM'(peer_info[INFO_MASK_LSB+:4]) & module_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < NM; m++) begin
      if (peer_result && is_record_state(state) && (peer_module == MOD_W'(unsigned'(m)))) begin
        rec_peer_q[m] <= repair_rec_t'(peer_data);
      end
    end
  end

  assign peer_mask_a   = peer_a_q;
  assign peer_mask_b   = peer_b_q;
  assign rec_peer      = rec_peer_q;
  assign peer_reversed = peer_reversed_q;

  // ---------------------------------------------------------------------------------------------
  // Link verdict and the worst record (first local module, then first partner module)
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    verdict_e v;
    logic     found;
    v = VERDICT_PASS;
    for (int m = 0; m < NM; m++) begin
      if (module_mask[m]) begin
        if (rec_local_q[m].verdict > v) v = rec_local_q[m].verdict;
        if (rec_peer_q[m].verdict > v) v = rec_peer_q[m].verdict;
      end
    end
    link_verdict = v;
    worst_module = '0;
    worst_count  = '0;
    found        = 1'b0;
    for (int m = 0; m < NM; m++) begin
      if (!found && module_mask[m] && (rec_local_q[m].verdict == v)) begin
        found        = 1'b1;
        worst_module = MOD_W'(unsigned'(m));
        worst_count  = rec_local_q[m].count;
      end
    end
    for (int m = 0; m < NM; m++) begin
      if (!found && module_mask[m] && (rec_peer_q[m].verdict == v)) begin
        found        = 1'b1;
        worst_module = MOD_W'(unsigned'(m));
        worst_count  = rec_peer_q[m].count;
      end
    end
  end

  (* maybe_unused *) logic unused_inputs;
  assign unused_inputs = ^{peer_info, scan_done};

endmodule
