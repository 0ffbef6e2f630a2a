// dnb_phy_ctrl_if: control and status between the link training state machine (LTSM) and the
// logical PHY transmit and receive units, all in lclk. It is the only path between those units.
// Levels unless marked: the LTSM changes tx_pattern, the lane maps, width and module_active only
// as chapter "Logical PHY" allows (pattern changes take effect at a block or ALIGN period
// boundary, reported back on tx_pattern_cur; map changes only while tx_pattern is not PAT_DATA,
// followed by MAP_SETTLE_CYCLES before use). cmp_start is a one-cycle pulse that starts a compare
// of mode cmp_mode; cmp_done is a one-cycle pulse with the results valid in the same cycle and held
// until the next cmp_start. Lane vectors are indexed [module][physical lane]; failed-lane masks are
// in receiver physical lane numbering for both directions.
interface dnb_phy_ctrl_if #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
);
  localparam int NM = CFG.num_modules;
  localparam int NP = CFG.lanes + CFG.spares;
  localparam int LEN_W = 24;  // TMR_COMPARE_LENGTH
  localparam int ERR_W = 16;  // TRAIN_CFG.LANE_ERR_LIMIT

  // Common to transmit and receive
  dnb_pkg::rate_e rate;  // current rate (strobe spacing)
  dnb_pkg::width_e width;  // active width of every active module
  logic [NM-1:0] module_active;  // active modules, always 0..M-1
  logic [1:0] blk_words_log2;  // log2(RDI words per block)
  logic scr_en;  // scrambling of mission data (both directions)
  logic scr_init;  // hold every LFSR at its seed

  // Transmit control (LTSM to logical PHY TX)
  dnb_phy_pkg::train_pattern_e tx_pattern;
  logic tx_data_en;  // RDI transmit open (ACTIVE)
  logic [NM-1:0] tx_reversed;  // partner receiver sees reversed wiring
  logic [NM-1:0] tx_half_upper;  // narrower width uses the upper region
  logic [NM-1:0][NP-1:0] tx_fail;  // partner receiver's failed lanes

  // Transmit status (logical PHY TX to LTSM)
  dnb_phy_pkg::train_pattern_e tx_pattern_cur;  // pattern now on the lanes
  logic tx_align_wrap;  // pulse: last word of an ALIGN period sent

  // Receive control (LTSM to logical PHY RX)
  logic [NM-1:0] rx_half_upper;
  logic [NM-1:0][NP-1:0] rx_fail;  // this receiver's failed lanes
  logic rx_frame_en;  // valid-lane framing and RDI receive on
  dnb_phy_pkg::cmp_mode_e cmp_mode;
  logic cmp_start;  // pulse
  logic [LEN_W-1:0] cmp_length;  // lclk cycles of one compare window
  logic [ERR_W-1:0] cmp_err_limit;  // errors a lane may show and pass

  // Receive status (logical PHY RX to LTSM)
  logic cmp_done;  // pulse
  logic [NM-1:0][NP-1:0] cmp_lane_fail;  // lane failed the compare
  logic [NM-1:0][NP-1:0] cmp_lane_mirror;  // CMP_LANEID: mirror ID seen
  logic [NM-1:0][NP-1:0] cmp_lane_skew;  // CMP_ALIGN*: beyond deskew limit
  logic [NM-1:0] cmp_valid_fail;  // CMP_ALIGN*: valid lane not aligned
  logic [NM-1:0] cmp_track_fail;  // CMP_TRACK: track lane or clock lock
  logic align_done;  // every usable lane bit-aligned and deskewed
  logic rx_scr_sync;  // end of ALIGN seen: descramblers in step
  logic [NM-1:0] rx_clk_lock;  // forwarded-clock lock, synchronized; all 1 in loopback

  modport ltsm(
      output rate,
      output width,
      output module_active,
      output blk_words_log2,
      output scr_en,
      output scr_init,
      output tx_pattern,
      output tx_data_en,
      output tx_reversed,
      output tx_half_upper,
      output tx_fail,
      input tx_pattern_cur,
      input tx_align_wrap,
      output rx_half_upper,
      output rx_fail,
      output rx_frame_en,
      output cmp_mode,
      output cmp_start,
      output cmp_length,
      output cmp_err_limit,
      input cmp_done,
      input cmp_lane_fail,
      input cmp_lane_mirror,
      input cmp_lane_skew,
      input cmp_valid_fail,
      input cmp_track_fail,
      input align_done,
      input rx_scr_sync,
      input rx_clk_lock
  );

  modport phy_tx(
      input rate,
      input width,
      input module_active,
      input blk_words_log2,
      input scr_en,
      input scr_init,
      input tx_pattern,
      input tx_data_en,
      input tx_reversed,
      input tx_half_upper,
      input tx_fail,
      output tx_pattern_cur,
      output tx_align_wrap
  );

  modport phy_rx(
      input rate,
      input width,
      input module_active,
      input blk_words_log2,
      input scr_en,
      input scr_init,
      input rx_half_upper,
      input rx_fail,
      input rx_frame_en,
      input cmp_mode,
      input cmp_start,
      input cmp_length,
      input cmp_err_limit,
      output cmp_done,
      output cmp_lane_fail,
      output cmp_lane_mirror,
      output cmp_lane_skew,
      output cmp_valid_fail,
      output cmp_track_fail,
      output align_done,
      output rx_scr_sync,
      output rx_clk_lock
  );

  modport mon(
      input rate,
      input width,
      input module_active,
      input blk_words_log2,
      input scr_en,
      input scr_init,
      input tx_pattern,
      input tx_data_en,
      input tx_reversed,
      input tx_half_upper,
      input tx_fail,
      input tx_pattern_cur,
      input tx_align_wrap,
      input rx_half_upper,
      input rx_fail,
      input rx_frame_en,
      input cmp_mode,
      input cmp_start,
      input cmp_length,
      input cmp_err_limit,
      input cmp_done,
      input cmp_lane_fail,
      input cmp_lane_mirror,
      input cmp_lane_skew,
      input cmp_valid_fail,
      input cmp_track_fail,
      input align_done,
      input rx_scr_sync,
      input rx_clk_lock
  );
endinterface
