// dnb_phy_tx_ctrl: control of the logical PHY transmit pipeline (pattern, gearbox, framing).
//
// Function: per transmit strobe, decides the pattern of the strobe (a change of tx_pattern takes
//   effect at the next strobe, except that a block in progress finishes in PAT_DATA and an ALIGN
//   period finishes at position 63; PAT_ALIGN starts at position 0), the ALIGN position, the
//   gearbox slice of the RDI word, whether the strobe carries data, and its valid-lane code.
//   pl_trdy is high in a strobe cycle when tx_data_en is 1, the strobe is in PAT_DATA (the
//   pattern of the strobe and the one on the lanes) and the gearbox is at slice 0. A word
//   boundary inside a block without an accepted word sends a zero word (data_valid 0);
//   prbs_strobe marks a strobe of PAT_PRBS (the lane LFSRs then run even while scr_init). Also
//   derives the gearbox ratio and the striping combination from width and module_active, and the
//   rank of each active module (place[p][r]: module p carries the bytes of rank r, the number of
//   active modules below p), so that striping runs over any subset left by a module failover.
// Latency: the decision is combinational in the strobe cycle (pat_strobe, pos_strobe,
//   vcode_strobe: the input of the transmit stage's output registers); tx_pattern_cur and
//   tx_align_wrap describe the output registers (the lanes).
// Handshakes: pl_trdy depends on strobe, tx_data_en, tx_pattern and registers, never on lp_valid.
module dnb_phy_tx_ctrl #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int NCOMBO = dnb_phy_pkg::num_combos(CFG.num_modules)
) (
    // Clock and reset
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    // Transmit word strobe of the AFE
    input  logic                                                               strobe,
    // Control from the LTSM
    input  dnb_phy_pkg::train_pattern_e                                        tx_pattern,
    input  logic                                                               tx_data_en,
    input  dnb_pkg::width_e                                                    width,
    input  logic                        [                      NM-1:0]         module_active,
    input  logic                        [                         1:0]         blk_words_log2,
    // RDI handshake
    input  logic                                                               lp_valid,
    output logic                                                               pl_trdy,
    // Controls of the strobe (valid in strobe cycles)
    output logic                                                               slice0,
    output logic                                                               data_valid,
    output logic                                                               hold_en,
    output logic                                                               scr_reload,
    output logic                                                               prbs_strobe,
    // Configuration derived from width and module_active (registered)
    output logic                        [ dnb_phy_tx_pkg::LOG2G_W-1:0]         log2g,
    output logic                        [                  NCOMBO-1:0]         combo,
    output logic                        [                      NM-1:0][NM-1:0] place,
    // Pattern, ALIGN position and valid code of the strobe (into the output registers)
    output dnb_phy_pkg::train_pattern_e                                        pat_strobe,
    output logic                        [dnb_phy_pkg::ALIGN_POS_W-1:0]         pos_strobe,
    output dnb_phy_tx_pkg::vcode_e                                             vcode_strobe,
    // Lanes: pattern now on the lanes, and the strobe that sends ALIGN position 63
    output dnb_phy_pkg::train_pattern_e                                        tx_pattern_cur,
    output logic                                                               tx_align_wrap
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_phy_tx_pkg::*;

  localparam int LOG2NM = $clog2(CFG.num_modules);
  localparam logic [2:0] LOG2NM_V = LOG2NM[2:0];
  localparam logic [2:0] MAX_LOG2G_V = MAX_LOG2G[2:0];
  localparam int POS_W = ALIGN_POS_W;
  localparam logic [POS_W-1:0] ALIGN_LAST = POS_W'(ALIGN_PERIOD - 1);

  if (dnb_pkg::cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_phy_tx_ctrl: illegal configuration (dnb_pkg::cfg_error)");
  end

  // Registered configuration
  logic [LOG2G_W-1:0] log2g_q;
  logic [NCOMBO-1:0] combo_q;
  logic [2:0] gmask_q;  // G - 1
  logic [BLK_CNT_W-1:0] sb_mask_q;  // Sb - 1 (strobes per block - 1)
  logic [LOG2G_W-1:0] log2g_d;
  logic [NCOMBO-1:0] combo_d;
  logic [2:0] gmask_d;
  logic [BLK_CNT_W-1:0] sb_mask_d;
  logic [NM-1:0][NM-1:0] place_q;
  logic [NM-1:0][NM-1:0] place_d;

  // Pipeline control state: pattern and ALIGN position on the lanes (the output registers)
  train_pattern_e pat1_q;
  logic [POS_W-1:0] pos1_q;
  logic [BLK_CNT_W-1:0] blk_q;  // position of the next strobe in its block; 0: none
  logic word_valid_q;  // the word in the gearbox was accepted (not zero)

  // Decision of the strobe
  train_pattern_e pat_req;
  train_pattern_e pat_eff;
  logic [POS_W-1:0] pos_eff;
  logic in_block;
  logic align_busy;
  logic accept;
  logic data_strobe;
  vcode_e vcode_eff;
  logic [BLK_CNT_W-1:0] blk_d;

  // Configuration: log2(M) from the contiguous active mask, log2(G), combination, masks.
  logic [1:0] log2m;
  logic [1:0] wsel;
  logic [2:0] log2g_wide;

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
    // G = (NM / M) * (N / L); a ratio above 8 is refused in training and clipped here.
    log2g_wide = LOG2NM_V - {1'b0, log2m} + {1'b0, wsel};
    log2g_d = (log2g_wide > MAX_LOG2G_V) ? MAX_LOG2G_V[LOG2G_W-1:0] : log2g_wide[LOG2G_W-1:0];
    gmask_d = 3'((4'd1 << log2g_d) - 4'd1);
    sb_mask_d = BLK_CNT_W'((7'd1 << (3'(log2g_d) + 3'(blk_words_log2))) - 7'd1);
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
      log2g_q   <= '0;
      combo_q   <= '0;
      gmask_q   <= '0;
      sb_mask_q <= '0;
      place_q   <= '0;
    end else begin
      log2g_q   <= log2g_d;
      combo_q   <= combo_d;
      gmask_q   <= gmask_d;
      sb_mask_q <= sb_mask_d;
      place_q   <= place_d;
    end
  end

  // Pattern of the strobe: a block in progress and an unfinished ALIGN period keep their pattern.
  always_comb begin
    case (tx_pattern)
      PAT_QUIET, PAT_CLOCK, PAT_ALIGN, PAT_LANEID, PAT_PRBS, PAT_DATA: pat_req = tx_pattern;
      default: pat_req = PAT_QUIET;
    endcase
    in_block   = (blk_q != '0);
    align_busy = (pat1_q == PAT_ALIGN) && (pos1_q != ALIGN_LAST);
    if (in_block) begin
      pat_eff = PAT_DATA;
    end else if (align_busy) begin
      pat_eff = PAT_ALIGN;
    end else begin
      pat_eff = pat_req;
    end
    pos_eff = (pat_eff == PAT_ALIGN && align_busy) ? pos1_q + 1'b1 : '0;
  end

  // Gearbox and RDI ready: slice 0 when the block position is a multiple of G.
  always_comb begin
    slice0 = ((blk_q[2:0] & gmask_q) == '0);
    pl_trdy = strobe && tx_data_en && (pat_eff == PAT_DATA) && (pat1_q == PAT_DATA) && slice0;
    accept = pl_trdy && lp_valid;
    data_strobe = (pat_eff == PAT_DATA) && (in_block || accept);
    data_valid = slice0 ? accept : word_valid_q;
    hold_en = strobe && (pat_eff == PAT_DATA);
    scr_reload = (pat_eff == PAT_ALIGN) && (pos_eff == ALIGN_LAST);
    prbs_strobe = (pat_eff == PAT_PRBS);
  end

  // Block position and valid code: a block, once started, runs Sb strobes.
  always_comb begin
    if (data_strobe) begin
      vcode_eff = (blk_q == '0) ? VCODE_FIRST : VCODE_DATA;
      blk_d = (blk_q == sb_mask_q) ? '0 : blk_q + 1'b1;
    end else begin
      vcode_eff = VCODE_IDLE;
      blk_d = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pat1_q       <= PAT_QUIET;
      pos1_q       <= '0;
      blk_q        <= '0;
      word_valid_q <= 1'b0;
    end else if (strobe) begin
      pat1_q       <= pat_eff;
      pos1_q       <= pos_eff;
      blk_q        <= blk_d;
      word_valid_q <= data_valid;
    end
  end

  assign log2g          = log2g_q;
  assign combo          = combo_q;
  assign place          = place_q;
  assign pat_strobe     = pat_eff;
  assign pos_strobe     = pos_eff;
  assign vcode_strobe   = vcode_eff;
  assign tx_pattern_cur = pat1_q;
  assign tx_align_wrap  = strobe && (pat1_q == PAT_ALIGN) && (pos1_q == ALIGN_LAST);

endmodule
