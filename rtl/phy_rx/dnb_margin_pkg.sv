// dnb_margin_pkg: constants and records of the margin engine and the link-health monitor.
// Offsets and their widths (chapter "Analog front-end ports", "Receiver margin offsets"), the
// sweep modes, directions, results RAM layout and summary word (chapter "Logical PHY", "Margin
// engine"), the field positions and reset values of the margin region (chapter "Register map",
// "Margin region"; the addresses and the access decode are in dnb_reg_pkg), and the records
// between the register block and the logical PHY: margin_ctrl_t (controls), margin_status_t
// (status levels) and margin_events_t (one-cycle events for interrupts and counters).
package dnb_margin_pkg;

  // Receiver offsets: signed steps, 0 is the trained point.
  localparam int MARGIN_OFS_W = 5;
  localparam int MARGIN_STEP_W = 4;  // step index 0..15; 0 is the summary entry of the RAM
  localparam int MARGIN_STEP_MAX = 15;
  localparam int MARGIN_CNT_W = 16;  // results RAM word: step error count or summary
  localparam int MARGIN_LEN_W = 24;  // compare window
  localparam int MARGIN_SETTLE_W = 16;  // settle timer
  localparam int MARGIN_LANE_W = 7;  // physical lane of a module, as in LANE_SEL
  localparam int MARGIN_MOD_W = 2;  // module index, as in LANE_SEL
  localparam int MARGIN_MASK_W = 96;  // MARGIN_LANES0 - 2
  localparam int HEALTH_WIN_W = 24;  // HEALTH_WINDOW
  localparam int HEALTH_CNT_W = 16;  // per-lane error words in one window, HEALTH_THRESHOLD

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

  // MARGIN_CTRL fields
  localparam int MCTRL_MODE_BIT = 0;
  localparam int MCTRL_TX_PRBS_BIT = 1;
  localparam int MCTRL_MODULE_LSB = 2;
  localparam int MCTRL_PHASE_STEPS_LSB = 8;
  localparam int MCTRL_VREF_STEPS_LSB = 12;
  localparam int MCTRL_ERR_LIMIT_LSB = 16;
  localparam logic [MARGIN_STEP_W-1:0] MCTRL_STEPS_RESET = 4'd8;
  localparam logic [31:0] MCTRL_MASK = 32'hFFFF_FF0F;
  localparam logic [31:0] MCTRL_RESET = 32'h0000_8800;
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
  localparam logic [31:0] MRES_SEL_MASK = 32'h0000_3F7F;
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
  localparam logic [31:0] HCTRL_MASK = 32'h0000_0F03;
  localparam logic [31:0] HCTRL_RESET = 32'h0000_0200;
  localparam logic [HEALTH_WIN_W-1:0] HEALTH_WINDOW_RESET = 24'd1000000;
  localparam logic [HEALTH_WIN_W-1:0] HEALTH_WINDOW_TEST = 24'd1024;
  localparam logic [HEALTH_CNT_W-1:0] HEALTH_THRESHOLD_RESET = 16'd16;
  localparam int HSTAT_DEGRADED_BIT = 0;
  localparam int HSTAT_MODULE_LSB = 8;
  localparam int HSTAT_LANE_LSB = 16;

  // Register block to logical PHY (levels unless marked)
  typedef struct packed {
    logic start;  // pulse: MARGIN_CMD.START
    logic sweep_abort;  // pulse: MARGIN_CMD.ABORT
    margin_mode_e mode;
    logic tx_prbs;  // the transmitter sends PAT_PRBS on its lanes that carry no data
    logic [MARGIN_MOD_W-1:0] module_sel;
    logic [MARGIN_MASK_W-1:0] lane_mask;
    logic [MARGIN_STEP_W-1:0] phase_steps;
    logic [MARGIN_STEP_W-1:0] vref_steps;
    logic [MARGIN_CNT_W-1:0] err_limit;
    logic [MARGIN_LEN_W-1:0] words;  // effective value (test length while TEST_TIMERS)
    logic [MARGIN_SETTLE_W-1:0] settle;  // effective value
    logic res_rd;  // pulse: MARGIN_RES_SEL written
    logic [MARGIN_LANE_W-1:0] res_lane;
    margin_dir_e res_dir;
    logic [MARGIN_STEP_W-1:0] res_step;
    logic health_en;
    logic [MARGIN_STEP_W-1:0] min_margin;
    logic [HEALTH_WIN_W-1:0] health_window;  // effective value
    logic [HEALTH_CNT_W-1:0] health_threshold;
    logic health_clear;  // pulse: 1 written to HEALTH_STATUS.DEGRADED
  } margin_ctrl_t;

  // Logical PHY to register block: status levels
  typedef struct packed {
    logic busy;
    logic done;
    logic aborted;
    logic refused;
    logic [MARGIN_LANE_W-1:0] lane;
    logic [MARGIN_CNT_W-1:0] res_data;  // results RAM word of the last MARGIN_RES_SEL write
    logic degraded;
    logic [MARGIN_MOD_W-1:0] deg_module;  // first degrading lane since the last clear
    logic [MARGIN_LANE_W-1:0] deg_lane;
  } margin_status_t;

  // Logical PHY to register block: one-cycle events
  typedef struct packed {
    logic sweep_done;  // a sweep ended normally
    logic sweep_aborted;  // a sweep ended by an abort
    logic lane_degraded;  // one or more lanes newly marked degrading
  } margin_events_t;

endpackage
