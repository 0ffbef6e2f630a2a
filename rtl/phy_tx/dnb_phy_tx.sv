// dnb_phy_tx: logical PHY transmit unit (RDI words to AFE lane words).
//
// Function: chapter "Logical PHY", transmit path, one stage T1 that advances only in cycles with
//   afe_tx_strobe: pattern and gearbox decision (dnb_phy_tx_ctrl), slice select (G = 1, 2, 4 or
//   8 strobes per RDI word), byte-to-lane striping over the active lanes and modules, scrambling
//   with one LFSR per logical lane (seed scr_seed(64*m + i), reloaded after each ALIGN period)
//   (dnb_phy_tx_stripe); spare shift, region placement and reversal mirror of the lane map
//   (selects from dnb_phy_lane_sel, recomputed within 4 cycles of a map change), training
//   patterns, valid-lane code, lane enables, output registers (dnb_phy_tx_lane_map). One LFSR bank
//   (dnb_phy_lfsr_bank, a 23-bit LFSR per physical lane) serves both the scrambler and PAT_PRBS:
//   the PRBS word of lane a is the word of LFSR (m, a), which runs in PRBS strobes even while
//   scr_init holds the others at their seeds. With idle_prbs, a lane that carries no data in
//   PAT_DATA sends the word of its LFSR (m, a) with its enable set (margin sweeps in ACTIVE).
// Latency: an RDI word accepted in strobe cycle t has its first slice on afe_tx_data from the
//   first strobe after t (1 lclk cycle at 8 GT/s, 1 strobe period at 4 and 2 GT/s).
// Handshakes: RDI transmit lp_valid/pl_trdy; pl_trdy is combinational from afe_tx_strobe,
//   ctrl.tx_data_en, ctrl.tx_pattern and registers, high at most every G-th strobe.
module dnb_phy_tx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int NM = CFG.num_modules,
    localparam int P = CFG.lanes + CFG.spares,
    localparam int W = CFG.word_w
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // RDI transmit words (lp_valid, lp_data in; pl_trdy out)
           dnb_rdi_if.phy_tx                   rdi,
    // Control from and status to the LTSM
           dnb_phy_ctrl_if.phy_tx              ctrl,
    // AFE transmit: lane words (data and spare lanes), valid and track lanes, word strobe, enables
    output logic                  [NM*P*W-1:0] afe_tx_data,
    output logic                  [  NM*W-1:0] afe_tx_valid,
    output logic                  [  NM*W-1:0] afe_tx_track,
    input  logic                               afe_tx_strobe,
    output logic                  [  NM*P-1:0] afe_tx_lane_en,
    // Margin: PAT_PRBS on the lanes that carry no data in PAT_DATA (MARGIN_CTRL.TX_PRBS)
    input  logic                               idle_prbs
);

  import dnb_pkg::*;
  import dnb_phy_pkg::*;
  import dnb_phy_tx_pkg::*;

  localparam int N = CFG.lanes;
  localparam int S = CFG.spares;
  localparam int NCOMBO = num_combos(CFG.num_modules);

  // Elaboration checks of the configuration fields this unit relies on
  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_phy_tx: illegal configuration (dnb_pkg::cfg_error = %0d)", cfg_error(CFG));
  end
  if (phy_cfg_error(CFG) != 0) begin : g_bad_phy_cfg
    $error(
        "dnb_phy_tx: configuration not supported by the logical PHY (phy_cfg_error = %0d)",
        phy_cfg_error(
            CFG
        )
    );
  end
  if ((N % 4) != 0) begin : g_bad_lanes
    $error("dnb_phy_tx: data lanes must be a multiple of 4");
  end

  // Controls of the strobe
  logic                                     slice0;
  logic                                     data_valid;
  logic                                     hold_en;
  logic                                     scr_reload;
  logic                                     prbs_strobe;
  logic           [    LOG2G_W-1:0]         log2g;
  logic           [     NCOMBO-1:0]         combo;
  logic           [         NM-1:0][NM-1:0] place;  // module failover: rank of each active module
  train_pattern_e                           pat_strobe;
  logic           [ALIGN_POS_W-1:0]         pos_strobe;
  vcode_e                                   vcode_strobe;

  dnb_phy_tx_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .strobe        (afe_tx_strobe),
      .tx_pattern    (ctrl.tx_pattern),
      .tx_data_en    (ctrl.tx_data_en),
      .width         (ctrl.width),
      .module_active (ctrl.module_active),
      .blk_words_log2(ctrl.blk_words_log2),
      .lp_valid      (rdi.lp_valid),
      .pl_trdy       (rdi.pl_trdy),
      .slice0        (slice0),
      .data_valid    (data_valid),
      .hold_en       (hold_en),
      .scr_reload    (scr_reload),
      .prbs_strobe   (prbs_strobe),
      .log2g         (log2g),
      .combo         (combo),
      .place         (place),
      .pat_strobe    (pat_strobe),
      .pos_strobe    (pos_strobe),
      .vcode_strobe  (vcode_strobe),
      .tx_pattern_cur(ctrl.tx_pattern_cur),
      .tx_align_wrap (ctrl.tx_align_wrap)
  );

  // Lane LFSRs: scramblers of the logical lanes (data lanes) and the PRBS pattern of every
  // physical lane. They advance every strobe and take their seeds after ALIGN position 63;
  // scr_init holds them at their seeds except in PAT_PRBS strobes, so a PRBS pattern that follows
  // scr_init (MBINIT.REPAIRMB) or an ALIGN period (MBTRAIN.DATATRAIN) starts at the seeds.
  logic [NM-1:0][P-1:0][W-1:0] scr_seq;
  logic                        lfsr_hold;

  assign lfsr_hold = ctrl.scr_init && !prbs_strobe;

  dnb_phy_lfsr_bank #(
      .NUM_MOD   (NM),
      .LANES     (P),
      .DATA_LANES(N)
  ) u_lfsr_bank (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold_seed(lfsr_hold),
      .advance  (afe_tx_strobe),
      .reload   (scr_reload),
      .word     (scr_seq)
  );

  // Striping and scrambling (combinational)
  logic [NM-1:0][P-1:0][W-1:0] lane_word;

  dnb_phy_tx_stripe #(
      .CFG(CFG)
  ) u_stripe (
      .clk        (clk),
      .lp_data    (rdi.lp_data),
      .slice0     (slice0),
      .data_valid (data_valid),
      .hold_en    (hold_en),
      .prbs_strobe(prbs_strobe),
      .log2g      (log2g),
      .combo      (combo),
      .place      (place),
      .scr_seq    (scr_seq),
      .scr_en     (ctrl.scr_en),
      .lane_word  (lane_word)
  );

  // Lane-map selects from the partner receiver's failed lanes
  logic [NM-1:0][P-1:0][S:0] map_sel;
  logic [NM-1:0][P-1:0]      map_used;
  logic [NM-1:0][  2:0]      map_hsel;

  dnb_phy_lane_sel #(
      .CFG(CFG)
  ) u_lane_sel (
      .clk          (clk),
      .rst_n        (rst_n),
      .fail         (ctrl.tx_fail),
      .half_upper   (ctrl.tx_half_upper),
      .width        (ctrl.width),
      .module_active(ctrl.module_active),
      .sel          (map_sel),
      .used         (map_used),
      .hsel         (map_hsel)
  );

  // Lane map, patterns and output registers
  dnb_phy_tx_lane_map #(
      .CFG(CFG)
  ) u_lane_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .strobe        (afe_tx_strobe),
      .lane_word     (lane_word),
      .pat_strobe    (pat_strobe),
      .pos_strobe    (pos_strobe),
      .vcode_strobe  (vcode_strobe),
      .sel           (map_sel),
      .used          (map_used),
      .hsel          (map_hsel),
      .tx_reversed   (ctrl.tx_reversed),
      .module_active (ctrl.module_active),
      .prbs_word     (scr_seq),
      .idle_prbs     (idle_prbs),
      .afe_tx_data   (afe_tx_data),
      .afe_tx_valid  (afe_tx_valid),
      .afe_tx_track  (afe_tx_track),
      .afe_tx_lane_en(afe_tx_lane_en)
  );

endmodule
