// dnb_phy_rx_frame: output stage of the receive path: descramble, framing, de-stripe, gearbox.
//
// Function: chapter "Logical PHY", "Valid-lane framing" (receive) and "Unmap, descrambling,
//   de-striping and receive gearbox". For each read strobe (in the cycle after it, b_stb) while
//   frame_on: the block position c classifies the strobe. c = 0: the ones of the active modules'
//   valid words reaching VALID_START_MIN_ONES per module starts a block (error if a valid word is
//   not VALID_FIRST), else the strobe is idle and discarded (an event if a valid word is not
//   VALID_IDLE). c != 0: next strobe of the block (error if not VALID_DATA). A block always runs
//   Sb = G * blk_words strobes. The logical lane words are XORed with the descrambler words and
//   their bytes placed by inverse striping as slice c mod G of the RDI word: per RDI byte one
//   AND-OR mux over the pairs (width combination, physical module) that can hold the byte's rank
//   (the rank of an active module is the count of active modules below it, so the inverse striping
//   also covers the subsets a module failover leaves). After slice G - 1 the word leaves with
//   pl_valid for one cycle and pl_frame_err = OR of its strobes' errors. Each flagged word and each
//   discarded non-idle strobe is one evt_framing_error.
// Latency: one cycle: pl_valid in the cycle after b_stb of the word's last slice.
// Handshakes: none (no backpressure on the RDI receive side).
module dnb_phy_rx_frame #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int N = CFG.lanes,
    localparam int R = dnb_pkg::rdi_bytes(CFG),
    localparam int W = dnb_phy_pkg::PHY_WORD_W
) (
    // Clock and reset
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Read stage outputs (valid in b_stb cycles)
    input  logic                                    b_stb,
    input  logic            [ NM-1:0][N-1:0][W-1:0] lane_word,
    input  logic            [ NM-1:0]               v_first,
    input  logic            [ NM-1:0]               v_idle,
    input  logic            [ NM-1:0]               v_data,
    input  logic                                    v_start,
    // Descrambler words of the logical lanes and the scrambling enable
    input  logic            [ NM-1:0][N-1:0][W-1:0] scr_seq,
    input  logic                                    scr_en,
    // Framing on (rx_frame_en, rx_scr_sync, align_done) and the configuration
    input  logic                                    frame_on,
    input  dnb_pkg::width_e                         width,
    input  logic            [ NM-1:0]               module_active,
    input  logic            [    1:0]               blk_words_log2,
    // RDI receive words
    output logic                                    pl_valid,
    output logic            [R*8-1:0]               pl_data,
    output logic                                    pl_frame_err,
    // Events and the first mismatching module of a strobe with a framing error
    output logic                                    evt_framing_error,
    output logic                                    mismatch,
    output logic            [    1:0]               mismatch_module
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_phy_rx_pkg::*;

  localparam int LOG2NM = $clog2(NM);
  localparam int NCOMBO = num_combos(NM);
  localparam int DATA_W = R * 8;
  localparam logic [2:0] LOG2NM_V = LOG2NM[2:0];
  localparam logic [2:0] MAX_LOG2G_V = MAX_LOG2G[2:0];

  // Registered configuration: combination one-hot, G - 1, Sb - 1
  logic [   NCOMBO-1:0]         combo_q;
  logic [       NM-1:0][NM-1:0] place_q;  // place_q[p][r]: module p holds rank r
  logic [       NM-1:0][NM-1:0] place_d;
  logic [          2:0]         gmask_q;
  logic [BLK_CNT_W-1:0]         sb_mask_q;
  logic [   NCOMBO-1:0]         combo_d;
  logic [          2:0]         gmask_d;
  logic [BLK_CNT_W-1:0]         sb_mask_d;
  logic [          1:0]         log2m;
  logic [          1:0]         wsel;
  logic [          2:0]         log2g_wide;
  logic [          1:0]         log2g;

  always_comb begin
    int active_count;
    active_count = $countones(module_active);
    if (active_count >= 4 && LOG2NM >= 2) begin
      log2m = 2'd2;
    end else if (active_count >= 2 && LOG2NM >= 1) begin
      log2m = 2'd1;
    end else begin
      log2m = 2'd0;
    end
    case (width)
      WIDTH_HALF: wsel = 2'd1;
      WIDTH_QUARTER: wsel = 2'd2;
      WIDTH_FULL, WIDTH_RSVD: wsel = 2'd0;
      default: wsel = 2'd0;
    endcase
    log2g_wide = LOG2NM_V - {1'b0, log2m} + {1'b0, wsel};
    log2g = (log2g_wide > MAX_LOG2G_V) ? MAX_LOG2G_V[1:0] : log2g_wide[1:0];
    gmask_d = 3'((4'd1 << log2g) - 4'd1);
    sb_mask_d = BLK_CNT_W'((7'd1 << (3'(log2g) + 3'(blk_words_log2))) - 7'd1);
    combo_d = '0;
    for (int k = 0; k < NCOMBO; k++) begin
      if (combo_valid(
              NM, k
          ) && combo_width(
              NM, k
          ) == int'(wsel) && combo_log2m(
              NM, k
          ) == int'(log2m)) begin
        combo_d[k] = 1'b1;
      end
    end
  end

  // Rank of each active module: the count of active modules below it.
  always_comb begin
    int below;
    below   = 0;
    place_d = '0;
    for (int p = 0; p < NM; p++) begin
      if (module_active[p]) begin
        place_d[p][below] = 1'b1;
        below = below + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_q <= '0;
    end else begin
      place_q <= place_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combo_q   <= '0;
      gmask_q   <= '0;
      sb_mask_q <= '0;
    end else begin
      combo_q   <= combo_d;
      gmask_q   <= gmask_d;
      sb_mask_q <= sb_mask_d;
    end
  end

  // A combination whose gearbox ratio exceeds 8 (four modules, one of them active, at quarter
  // width) is never selected, since training refuses it: its bit of combo_q stays 0, unread.
  logic [NCOMBO-1:0] combo_unused;
  for (genvar k = 0; k < NCOMBO; k++) begin : g_combo_unused
    assign combo_unused[k] = combo_valid(NM, k) ? 1'b0 : combo_q[k];
  end

  // Framing decision of the strobe
  logic [BLK_CNT_W-1:0] blk_q;
  logic [BLK_CNT_W-1:0] blk_d;
  logic                 err_acc_q;
  logic                 err_acc_d;
  logic                 data_strobe;
  logic                 idle_strobe;
  logic                 strobe_err;
  logic [          2:0] slice;
  logic [          7:0] slice_is;
  logic                 word_done;
  logic [       NM-1:0] bad;
  logic [          1:0] first_bad;

  always_comb begin
    slice = blk_q[2:0] & gmask_q;
    data_strobe = 1'b0;
    idle_strobe = 1'b0;
    blk_d = blk_q;
    for (int m = 0; m < NM; m++) begin
      if (blk_q != '0) begin
        bad[m] = module_active[m] && !v_data[m];
      end else if (v_start) begin
        bad[m] = module_active[m] && !v_first[m];
      end else begin
        bad[m] = module_active[m] && !v_idle[m];
      end
    end
    strobe_err = |bad;
    if (!frame_on) begin
      blk_d = '0;
    end else if (b_stb) begin
      if (blk_q != '0 || v_start) begin
        data_strobe = 1'b1;
        blk_d = (blk_q == sb_mask_q) ? '0 : blk_q + 1'b1;
      end else begin
        idle_strobe = 1'b1;
      end
    end
    word_done = data_strobe && (slice == gmask_q);
    err_acc_d = ((slice == '0) ? 1'b0 : err_acc_q) || strobe_err;
    slice_is  = 8'(1'b1) << slice;
    first_bad = '0;
    for (int m = NM - 1; m >= 0; m--) begin
      if (bad[m]) first_bad = m[1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_q     <= '0;
      err_acc_q <= 1'b0;
    end else begin
      blk_q <= blk_d;
      if (data_strobe) begin
        err_acc_q <= err_acc_d;
      end
    end
  end

  // Descramble and de-stripe: RDI byte b of slice g comes from byte j of logical lane (m, i).
  logic [NM-1:0][N-1:0][W-1:0] desc;
  logic [ R-1:0][  7:0]        byte_d;
  logic [ R-1:0]               byte_en;

  always_comb begin
    for (int m = 0; m < NM; m++) begin
      for (int i = 0; i < N; i++) begin
        desc[m][i] = lane_word[m][i] ^ (scr_seq[m][i] & {W{scr_en}});
      end
    end
  end

  // Module p can hold rank r in a combination of M modules when r <= p and the ranks above r
  // fit into the modules above p.
  function automatic bit rank_fits(int k, int p, int r);
    int mods;
    mods = 1 << combo_log2m(NM, k);
    return (r < mods) && (r <= p) && (p - r <= NM - mods);
  endfunction

  for (genvar b = 0; b < R; b++) begin : g_byte
    logic [NCOMBO-1:0][NM-1:0][7:0] part;
    logic [NCOMBO-1:0]              part_en;
    for (genvar k = 0; k < NCOMBO; k++) begin : g_combo
      if (combo_valid(NM, k)) begin : g_used
        localparam int LANE = destripe_lane(NM, N, k, b);
        localparam int HALF = destripe_byte(NM, N, k, b);
        localparam int SLICE = destripe_slice(NM, N, k, b);
        localparam int RANK = LANE / N;
        for (genvar p = 0; p < NM; p++) begin : g_mod
          if (rank_fits(k, p, RANK)) begin : g_fit
            assign part[k][p] = {8{combo_q[k] && place_q[p][RANK]}} & desc[p][LANE%N][HALF*8+:8];
          end else begin : g_nofit
            assign part[k][p] = '0;
          end
        end
        assign part_en[k] = combo_q[k] && slice_is[SLICE];
      end else begin : g_unused
        assign part[k]    = '0;
        assign part_en[k] = 1'b0;
      end
    end
    always_comb begin
      byte_d[b] = '0;
      for (int k = 0; k < NCOMBO; k++) begin
        for (int p = 0; p < NM; p++) begin
          byte_d[b] = byte_d[b] | part[k][p];
        end
      end
      byte_en[b] = data_strobe && (|part_en);
    end
  end

  // Output registers
  logic [R-1:0][7:0] pl_data_q;
  logic              pl_valid_q;
  logic              pl_frame_err_q;
  logic              evt_q;
  logic              mismatch_q;
  logic [  1:0]      mismatch_module_q;

  always_ff @(posedge clk) begin
    for (int b = 0; b < R; b++) begin
      if (byte_en[b]) begin
        pl_data_q[b] <= byte_d[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pl_valid_q        <= 1'b0;
      pl_frame_err_q    <= 1'b0;
      evt_q             <= 1'b0;
      mismatch_q        <= 1'b0;
      mismatch_module_q <= '0;
    end else begin
      pl_valid_q        <= word_done;
      pl_frame_err_q    <= word_done && err_acc_d;
      evt_q             <= (word_done && err_acc_d) || (idle_strobe && strobe_err);
      mismatch_q        <= (data_strobe || idle_strobe) && strobe_err;
      mismatch_module_q <= first_bad;
    end
  end

  assign pl_valid          = pl_valid_q;
  assign pl_data           = DATA_W'(pl_data_q);
  assign pl_frame_err      = pl_frame_err_q;
  assign evt_framing_error = evt_q;
  assign mismatch          = mismatch_q;
  assign mismatch_module   = mismatch_module_q;

endmodule
