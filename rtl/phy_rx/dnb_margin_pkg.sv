// dnb_margin_pkg: constants of the margin engine and the margin region of the register map.
// Offsets and their widths (chapter "Analog front-end ports", "Receiver margin offsets"), the
// sweep modes, directions, results RAM layout and summary word (chapter "Logical PHY", "Margin
// engine"), and the addresses, field positions and reset values of the margin region (chapter
// "Register map", "Margin region"). The register block does not decode these addresses yet; the
// integration moves them into dnb_reg_pkg.
package dnb_margin_pkg;

  // Receiver offsets: signed steps, 0 is the trained point.
  localparam int MARGIN_OFS_W = 5;
  localparam int MARGIN_STEP_W = 4;  // step index 0..15; 0 is the summary entry of the RAM
  localparam int MARGIN_STEP_MAX = 15;
  localparam int MARGIN_CNT_W = 16;  // results RAM word: step error count or summary
  localparam int MARGIN_LEN_W = 24;  // compare window
  localparam int MARGIN_SETTLE_W = 16;  // settle timer
  localparam int MARGIN_LANE_W = 7;  // physical lane of a module, as in LANE_SEL

  typedef enum logic {
    MARGIN_TRAIN  = 1'b0,  // margining substate of training: every lane of the mask
    MARGIN_ACTIVE = 1'b1   // ACTIVE: only lanes that carry no data
  } margin_mode_e;

  typedef enum logic [1:0] {
    DIR_LEFT  = 2'd0,  // phase offset negative
    DIR_RIGHT = 2'd1,  // phase offset positive
    DIR_DOWN  = 2'd2,  // reference-voltage offset negative
    DIR_UP    = 2'd3   // reference-voltage offset positive
  } margin_dir_e;

  // Summary word (results RAM, step 0 of each lane and direction)
  localparam int SUM_MEASURED_BIT = 15;
  localparam int SUM_NO_EDGE_BIT = 14;
  localparam int SUM_SKIPPED_BIT = 13;
  localparam int SUM_MARGIN_LSB = 0;  // MARGIN_STEP_W bits: last passing step

  // Margin region of the register map (not yet decoded by the register block)
  localparam logic [11:0] ADDR_MARGIN_CTRL = 12'h800;
  localparam logic [11:0] ADDR_MARGIN_LANES0 = 12'h804;
  localparam logic [11:0] ADDR_MARGIN_LANES1 = 12'h808;
  localparam logic [11:0] ADDR_MARGIN_LANES2 = 12'h80C;
  localparam logic [11:0] ADDR_MARGIN_WORDS = 12'h810;
  localparam logic [11:0] ADDR_MARGIN_SETTLE = 12'h814;
  localparam logic [11:0] ADDR_MARGIN_CMD = 12'h818;
  localparam logic [11:0] ADDR_MARGIN_STATUS = 12'h81C;
  localparam logic [11:0] ADDR_MARGIN_RES_SEL = 12'h820;
  localparam logic [11:0] ADDR_MARGIN_RES = 12'h824;
  localparam logic [11:0] ADDR_HEALTH_CTRL = 12'h830;
  localparam logic [11:0] ADDR_HEALTH_WINDOW = 12'h834;
  localparam logic [11:0] ADDR_HEALTH_THRESHOLD = 12'h838;
  localparam logic [11:0] ADDR_HEALTH_STATUS = 12'h840;

  // MARGIN_CTRL fields
  localparam int MCTRL_MODE_BIT = 0;
  localparam int MCTRL_MODULE_LSB = 2;
  localparam int MCTRL_PHASE_STEPS_LSB = 8;
  localparam int MCTRL_VREF_STEPS_LSB = 12;
  localparam int MCTRL_ERR_LIMIT_LSB = 16;
  localparam logic [MARGIN_STEP_W-1:0] MCTRL_STEPS_RESET = 4'd8;
  // MARGIN_CMD, MARGIN_STATUS fields
  localparam int MCMD_START_BIT = 0;
  localparam int MCMD_ABORT_BIT = 1;
  localparam int MSTAT_BUSY_BIT = 0;
  localparam int MSTAT_DONE_BIT = 1;
  localparam int MSTAT_ABORTED_BIT = 2;
  localparam int MSTAT_REFUSED_BIT = 3;
  localparam int MSTAT_LANE_LSB = 8;
  // MARGIN_RES_SEL fields
  localparam int MRES_LANE_LSB = 0;
  localparam int MRES_DIR_LSB = 8;
  localparam int MRES_STEP_LSB = 10;
  // Timer reset values (normal, test length)
  localparam logic [MARGIN_LEN_W-1:0] MARGIN_WORDS_RESET = 24'd1024;
  localparam logic [MARGIN_LEN_W-1:0] MARGIN_WORDS_TEST = 24'd64;
  localparam logic [MARGIN_SETTLE_W-1:0] MARGIN_SETTLE_RESET = 16'd64;
  localparam logic [MARGIN_SETTLE_W-1:0] MARGIN_SETTLE_TEST = 16'd8;
  // HEALTH_* fields and reset values
  localparam int HCTRL_EN_BIT = 0;
  localparam int HCTRL_AUTO_RETRAIN_BIT = 1;
  localparam int HCTRL_MIN_MARGIN_LSB = 8;
  localparam logic [MARGIN_STEP_W-1:0] HCTRL_MIN_MARGIN_RESET = 4'd2;
  localparam logic [23:0] HEALTH_WINDOW_RESET = 24'd1000000;
  localparam logic [23:0] HEALTH_WINDOW_TEST = 24'd1024;
  localparam logic [15:0] HEALTH_THRESHOLD_RESET = 16'd16;
  localparam int HSTAT_DEGRADED_BIT = 0;
  localparam int HSTAT_MODULE_LSB = 8;
  localparam int HSTAT_LANE_LSB = 16;

endpackage
