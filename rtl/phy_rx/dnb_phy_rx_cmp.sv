// dnb_phy_rx_cmp: pattern compare controller of the receive path and its results.
//
// Function: chapter "Logical PHY", "Pattern compare and lane error counters". cmp_start (pulse)
//   starts a compare of cmp_mode and clears the results:
//   - CMP_TRACK, CMP_LANEID, CMP_PRBS: a window of cmp_length lclk cycles (at least one) in
//     which the per-word checks are counted (CMP_PRBS skips the first PRBS_SETTLE_WORDS words
//     of each module);
//   - CMP_ALIGN: bit lock and deskew (dnb_phy_rx_deskew) until the alignment finishes;
//   - CMP_ALIGN_PRBS: alignment, then the end of ALIGN (rx_scr_sync), two read strobes, then a
//     PRBS window of cmp_length cycles. A failed alignment ends the compare at once.
//   After CMP_DRAIN_CYCLES (the check, counter and limit-compare registers settle) cmp_done
//   pulses with the results, which hold until the next cmp_start. The track lane check
//   (CMP_TRACK) is here: per module the track word must be TRACK_WORD or TRACK_WORD_ALT and equal
//   to the previous one, and every cycle without afe_rx_clk_lock counts as an error word; the
//   module fails above cmp_err_limit error words. Results of inactive modules are 0. Margin
//   engine CMP_PRBS windows (mgn_start, mgn_accept clears the counters) answer on mgn_done only,
//   not on the LTSM's results; an LTSM start ends one. force_fail lanes fail the LTSM's PRBS
//   compares. Latency: cmp_done CMP_DRAIN_CYCLES + 1 cycles after the window (or alignment) end.
// Handshakes: cmp_start/cmp_done and mgn_start/mgn_done are one-cycle pulses; a mgn_start while
//   an LTSM compare runs is answered by mgn_done in the next cycle without a window.
module dnb_phy_rx_cmp #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = dnb_phy_pkg::PHY_WORD_W,
    localparam int LEN_W = 24,
    localparam int ERR_W = 16
) (
    // Clock and reset
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Compare request from the LTSM
    input  logic                                      cmp_start,
    input  dnb_phy_pkg::cmp_mode_e                    cmp_mode,
    input  logic                   [LEN_W-1:0]        cmp_length,
    input  logic                   [ERR_W-1:0]        cmp_err_limit,
    input  logic                   [   NM-1:0]        module_active,
    // PRBS compare requests of the margin engine, and the lanes the LTSM's PRBS compares fail
    input  logic                                      mgn_start,
    input  logic                   [LEN_W-1:0]        mgn_length,
    output logic                                      mgn_accept,
    output logic                                      mgn_done,
    input  logic                   [   NM-1:0][P-1:0] force_fail,
    // Alignment and scrambler synchronization status
    input  logic                                      rd_stb,
    input  logic                                      align_finished,
    input  logic                                      align_failed,
    input  logic                                      align_done,
    input  logic                                      rx_scr_sync,
    // Track lanes, receive strobes and forwarded-clock lock (synchronized) per module
    input  logic                   [   NM-1:0]        strobe,
    input  logic                   [   NM-1:0][W-1:0] track_data,
    input  logic                   [   NM-1:0]        clk_lock,
    // Per-lane status: check results valid (per module), lock and deskew record (index P: valid
    // lane), error counts above the limit (dnb_phy_rx_err_cnt)
    input  logic                   [   NM-1:0]        chk_valid,
    input  logic                   [   NM-1:0][  P:0] locked,
    input  logic                   [   NM-1:0][  P:0] recorded,
    input  logic                   [   NM-1:0][P-1:0] err_over,
    input  logic                   [   NM-1:0][P-1:0] id_over,
    input  logic                   [   NM-1:0][P-1:0] mirror_over,
    // Controls of the alignment, the scrambler synchronization and the error counters
    output logic                                      align_start,
    output logic                                      sync_clear,
    output logic                                      count_laneid,
    output logic                   [   NM-1:0]        count_prbs,
    // Results to the LTSM
    output logic                                      cmp_done,
    output logic                   [   NM-1:0][P-1:0] cmp_lane_fail,
    output logic                   [   NM-1:0][P-1:0] cmp_lane_mirror,
    output logic                   [   NM-1:0][P-1:0] cmp_lane_skew,
    output logic                   [   NM-1:0]        cmp_valid_fail,
    output logic                   [   NM-1:0]        cmp_track_fail
);

  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int DRAIN_W = $clog2(CMP_DRAIN_CYCLES);
  localparam logic [DRAIN_W-1:0] DRAIN_LAST = DRAIN_W'(unsigned'(CMP_DRAIN_CYCLES - 1));
  localparam logic [1:0] SETTLE_DONE = 2'(unsigned'(PRBS_SETTLE_WORDS));

  cmp_state_e                    state_q;
  cmp_state_e                    state_d;
  cmp_mode_e                     mode_q;
  logic       [  LEN_W-1:0]      timer_q;
  logic       [DRAIN_W-1:0]      drain_q;
  logic                          gap_q;  // one read strobe of the gap seen
  logic       [     NM-1:0][1:0] settle_q;
  logic                          run_entry;
  logic                          done_now;
  logic                          is_prbs_mode;

  assign is_prbs_mode = (mode_q == CMP_PRBS) || (mode_q == CMP_ALIGN_PRBS);

  // Owner of the compare in progress: the LTSM (0) or the margin engine (1). A margin request
  // while an LTSM compare runs is refused (answered at once); an LTSM start ends a margin
  // compare (answered at once).
  logic owner_q;
  logic mgn_go;
  logic mgn_refuse;
  logic mgn_preempt;

  assign mgn_refuse  = mgn_start && !cmp_start && !owner_q && (state_q != CS_IDLE);
  assign mgn_go      = mgn_start && !cmp_start && !mgn_refuse;
  assign mgn_preempt = cmp_start && owner_q && (state_q != CS_IDLE);
  assign mgn_accept  = mgn_go;

  // Compare sequence
  always_comb begin
    state_d = state_q;
    case (state_q)
      CS_ALIGN: begin
        if (align_finished) begin
          state_d = (mode_q == CMP_ALIGN_PRBS && !align_failed) ? CS_SYNC : CS_DRAIN;
        end
      end
      CS_SYNC: begin
        if (!align_done) begin
          state_d = CS_DRAIN;
        end else if (rx_scr_sync) begin
          state_d = CS_GAP;
        end
      end
      CS_GAP: begin
        if (rd_stb && gap_q) state_d = CS_RUN;
      end
      CS_RUN: begin
        if (timer_q <= LEN_W'(1'b1)) state_d = CS_DRAIN;
      end
      CS_DRAIN: begin
        if (drain_q == DRAIN_LAST) state_d = CS_IDLE;
      end
      CS_IDLE: state_d = CS_IDLE;
      default: state_d = CS_IDLE;
    endcase
    if (cmp_start) begin
      case (cmp_mode)
        CMP_TRACK, CMP_LANEID, CMP_PRBS: state_d = CS_RUN;
        CMP_ALIGN, CMP_ALIGN_PRBS: state_d = CS_ALIGN;
        CMP_NONE: state_d = CS_DRAIN;
        default: state_d = CS_DRAIN;
      endcase
    end else if (mgn_go) begin
      state_d = CS_RUN;
    end
  end

  assign run_entry = (state_d == CS_RUN) && (state_q != CS_RUN || cmp_start || mgn_go);
  assign done_now  = (state_q == CS_DRAIN) && (drain_q == DRAIN_LAST) && !cmp_start && !mgn_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= CS_IDLE;
      mode_q   <= CMP_NONE;
      owner_q  <= 1'b0;
      timer_q  <= '0;
      drain_q  <= '0;
      gap_q    <= 1'b0;
      settle_q <= '0;
    end else begin
      state_q <= state_d;
      if (cmp_start) begin
        mode_q  <= cmp_mode;
        owner_q <= 1'b0;
      end else if (mgn_go) begin
        mode_q  <= CMP_PRBS;
        owner_q <= 1'b1;
      end
      if (run_entry) begin
        timer_q <= mgn_go ? mgn_length : cmp_length;
      end else if (state_q == CS_RUN) begin
        timer_q <= timer_q - 1'b1;
      end
      if (state_q != CS_DRAIN || cmp_start || mgn_go) begin
        drain_q <= '0;
      end else begin
        drain_q <= drain_q + 1'b1;
      end
      if (state_q != CS_GAP) begin
        gap_q <= 1'b0;
      end else if (rd_stb) begin
        gap_q <= 1'b1;
      end
      for (int m = 0; m < NM; m++) begin
        if (run_entry) begin
          settle_q[m] <= '0;
        end else if (chk_valid[m] && settle_q[m] != SETTLE_DONE) begin
          settle_q[m] <= settle_q[m] + 1'b1;
        end
      end
    end
  end

  // Count enables of the per-lane error counters
  assign count_laneid = (state_q == CS_RUN) && (mode_q == CMP_LANEID);
  for (genvar m = 0; m < NM; m++) begin : g_prbs_en
    assign count_prbs[m] = (state_q == CS_RUN) && is_prbs_mode && (settle_q[m] == SETTLE_DONE);
  end
  assign align_start = cmp_start && (cmp_mode == CMP_ALIGN || cmp_mode == CMP_ALIGN_PRBS);
  assign sync_clear  = cmp_start && (cmp_mode == CMP_ALIGN_PRBS);

  // Track lane check and error counters per module
  logic [NM-1:0][    W-1:0] track_prev_q;
  logic [NM-1:0]            track_bad_q;
  logic [NM-1:0]            track_stb_q;
  logic [NM-1:0][ERR_W-1:0] track_cnt_q;
  logic [NM-1:0]            track_over_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < NM; m++) begin
      if (strobe[m]) begin
        track_prev_q[m] <= track_data[m];
        track_bad_q[m] <= !((track_data[m] == TRACK_WORD) || (track_data[m] == TRACK_WORD_ALT)) ||
            (track_data[m] != track_prev_q[m]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_stb_q  <= '0;
      track_cnt_q  <= '0;
      track_over_q <= '0;
    end else begin
      track_stb_q <= strobe;
      for (int m = 0; m < NM; m++) begin
        if (cmp_start) begin
          track_cnt_q[m] <= '0;
        end else
            if (state_q == CS_RUN && mode_q == CMP_TRACK &&
                ((track_stb_q[m] && track_bad_q[m]) || !clk_lock[m]) && track_cnt_q[m] != '1) begin
          track_cnt_q[m] <= track_cnt_q[m] + 1'b1;
        end
        track_over_q[m] <= (track_cnt_q[m] > cmp_err_limit);
      end
    end
  end

  // Results, latched at the end of the drain and held until the next start
  logic                 done_q;
  logic                 mgn_done_q;
  logic [NM-1:0][P-1:0] lane_fail_q;
  logic [NM-1:0][P-1:0] lane_mirror_q;
  logic [NM-1:0][P-1:0] lane_skew_q;
  logic [NM-1:0]        valid_fail_q;
  logic [NM-1:0]        track_fail_q;
  logic [NM-1:0][P-1:0] lane_fail_d;
  logic [NM-1:0][P-1:0] lane_mirror_d;
  logic [NM-1:0][P-1:0] lane_skew_d;
  logic [NM-1:0]        valid_fail_d;
  logic [NM-1:0]        track_fail_d;

  always_comb begin
    logic is_align;
    is_align = (mode_q == CMP_ALIGN) || (mode_q == CMP_ALIGN_PRBS);
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        case (mode_q)
          CMP_ALIGN: lane_fail_d[m][x] = !recorded[m][x];
          CMP_ALIGN_PRBS: lane_fail_d[m][x] = !recorded[m][x] || err_over[m][x] || force_fail[m][x];
          CMP_LANEID: lane_fail_d[m][x] = id_over[m][x];
          CMP_PRBS: lane_fail_d[m][x] = err_over[m][x] || force_fail[m][x];
          CMP_NONE, CMP_TRACK: lane_fail_d[m][x] = 1'b0;
          default: lane_fail_d[m][x] = 1'b0;
        endcase
        lane_fail_d[m][x]   = module_active[m] && lane_fail_d[m][x];
        lane_mirror_d[m][x] = module_active[m] && (mode_q == CMP_LANEID) && !mirror_over[m][x];
        lane_skew_d[m][x]   = module_active[m] && is_align && locked[m][x] && !recorded[m][x];
      end
      valid_fail_d[m] = module_active[m] && is_align && !recorded[m][P];
      track_fail_d[m] = module_active[m] && (mode_q == CMP_TRACK) && track_over_q[m];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q        <= 1'b0;
      mgn_done_q    <= 1'b0;
      lane_fail_q   <= '0;
      lane_mirror_q <= '0;
      lane_skew_q   <= '0;
      valid_fail_q  <= '0;
      track_fail_q  <= '0;
    end else begin
      done_q <= done_now && !owner_q;
      mgn_done_q <= (done_now && owner_q) || mgn_refuse || mgn_preempt;
      if (cmp_start) begin
        lane_fail_q   <= '0;
        lane_mirror_q <= '0;
        lane_skew_q   <= '0;
        valid_fail_q  <= '0;
        track_fail_q  <= '0;
      end else if (done_now && !owner_q) begin
        lane_fail_q   <= lane_fail_d;
        lane_mirror_q <= lane_mirror_d;
        lane_skew_q   <= lane_skew_d;
        valid_fail_q  <= valid_fail_d;
        track_fail_q  <= track_fail_d;
      end
    end
  end

  assign cmp_done        = done_q;
  assign mgn_done        = mgn_done_q;
  assign cmp_lane_fail   = lane_fail_q;
  assign cmp_lane_mirror = lane_mirror_q;
  assign cmp_lane_skew   = lane_skew_q;
  assign cmp_valid_fail  = valid_fail_q;
  assign cmp_track_fail  = track_fail_q;

endmodule
