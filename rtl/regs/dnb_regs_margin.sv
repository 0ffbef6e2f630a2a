// dnb_regs_margin: registers of the margin region (margin sweeps and link health, 0x900 - 0x9FF).
//
// Function: chapter "Register map", "Margin region". MARGIN_CTRL, MARGIN_LANES0-2,
//   MARGIN_WORDS, MARGIN_SETTLE, MARGIN_RES_SEL, HEALTH_CTRL, HEALTH_WINDOW, HEALTH_THRESHOLD
//   (RW), MARGIN_CMD (W1S: start and abort pulses), MARGIN_STATUS and MARGIN_RES (RO, from the
//   logical PHY), HEALTH_STATUS (RO, DEGRADED write 1 to clear). The timer registers give their
//   test-length value while LINK_CTRL.TEST_TIMERS is 1. A write of MARGIN_RES_SEL reads the
//   results RAM (res_rd). Interrupt causes: MARGIN_DONE at the end of a sweep (normal or
//   aborted), LINK_HEALTH when a lane is marked degrading; with HEALTH_CTRL.AUTO_RETRAIN a lane
//   marked degrading asks for a retrain (retrain_ask), counted in CNT_HEALTH_RETRAIN.
// Latency: a write reaches ctrl one cycle after it executes; res_rd one cycle after the write of
//   MARGIN_RES_SEL, MARGIN_RES 3 cycles after res_rd (the logical PHY's read), 4 after the write
//   as the chapter allows, in time for the earliest following read;
//   events to causes and counter pulses one cycle.
// Handshakes: none; start, sweep_abort, res_rd, health_clear and retrain_ask are pulses.
module dnb_regs_margin (
    // lclk domain
    input  logic                           clk,
    input  logic                           rst_n,
    // Write bus and LINK_CTRL.TEST_TIMERS
    input  dnb_regs_pkg::reg_wr_t          wr,
    input  logic                           test_timers,
    // Logical PHY: controls, status levels and events
    output dnb_margin_pkg::margin_ctrl_t   ctrl,
    input  dnb_margin_pkg::margin_status_t status,
    input  dnb_margin_pkg::margin_events_t events,
    // Interrupt causes, counter events, retrain request (pulses)
    output logic                           irq_margin_done,
    output logic                           irq_link_health,
    output logic                           cnt_sweep,
    output logic                           cnt_abort,
    output logic                           cnt_degrade,
    output logic                           cnt_retrain,
    output logic                           retrain_ask,
    // Read words, in address order of the region
    output dnb_regs_pkg::word_t            rd_ctrl,
    output dnb_regs_pkg::word_t            rd_lanes0,
    output dnb_regs_pkg::word_t            rd_lanes1,
    output dnb_regs_pkg::word_t            rd_lanes2,
    output dnb_regs_pkg::word_t            rd_words,
    output dnb_regs_pkg::word_t            rd_settle,
    output dnb_regs_pkg::word_t            rd_status,
    output dnb_regs_pkg::word_t            rd_res_sel,
    output dnb_regs_pkg::word_t            rd_res,
    output dnb_regs_pkg::word_t            rd_health_ctrl,
    output dnb_regs_pkg::word_t            rd_health_window,
    output dnb_regs_pkg::word_t            rd_health_threshold,
    output dnb_regs_pkg::word_t            rd_health_status
);

  import dnb_regs_pkg::*;
  import dnb_margin_pkg::*;

  localparam word_t LEN_MASK = word_t'({MARGIN_LEN_W{1'b1}});
  localparam word_t SETTLE_MASK = word_t'({MARGIN_SETTLE_W{1'b1}});
  localparam word_t WIN_MASK = word_t'({HEALTH_WIN_W{1'b1}});
  localparam word_t THR_MASK = word_t'({HEALTH_CNT_W{1'b1}});

  // ---------------------------------------------------------------------------------------------
  // RW registers
  // ---------------------------------------------------------------------------------------------

  word_t mctrl_q;
  word_t lanes0_q;
  word_t lanes1_q;
  word_t lanes2_q;
  word_t words_q;
  word_t settle_q;
  word_t res_sel_q;
  word_t hctrl_q;
  word_t window_q;
  word_t threshold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mctrl_q     <= MCTRL_RESET;
      lanes0_q    <= '0;
      lanes1_q    <= '0;
      lanes2_q    <= '0;
      words_q     <= word_t'(MARGIN_WORDS_RESET);
      settle_q    <= word_t'(MARGIN_SETTLE_RESET);
      res_sel_q   <= '0;
      hctrl_q     <= HCTRL_RESET;
      window_q    <= word_t'(HEALTH_WINDOW_RESET);
      threshold_q <= word_t'(HEALTH_THRESHOLD_RESET);
    end else begin
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_CTRL)) begin
        mctrl_q <= rw_merge(mctrl_q, wr.data, wr.mask, MCTRL_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_LANES0)) begin
        lanes0_q <= rw_merge(lanes0_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_LANES1)) begin
        lanes1_q <= rw_merge(lanes1_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_LANES2)) begin
        lanes2_q <= rw_merge(lanes2_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_WORDS)) begin
        words_q <= rw_merge(words_q, wr.data, wr.mask, LEN_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_SETTLE)) begin
        settle_q <= rw_merge(settle_q, wr.data, wr.mask, SETTLE_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_RES_SEL)) begin
        res_sel_q <= rw_merge(res_sel_q, wr.data, wr.mask, MRES_SEL_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_HEALTH_CTRL)) begin
        hctrl_q <= rw_merge(hctrl_q, wr.data, wr.mask, HCTRL_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_HEALTH_WINDOW)) begin
        window_q <= rw_merge(window_q, wr.data, wr.mask, WIN_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_HEALTH_THRESHOLD)) begin
        threshold_q <= rw_merge(threshold_q, wr.data, wr.mask, THR_MASK);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Command pulses (MARGIN_CMD W1S, MARGIN_RES_SEL write, HEALTH_STATUS W1C)
  // ---------------------------------------------------------------------------------------------

  logic start_q;
  logic abort_q;
  logic res_rd_q;
  logic hclear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      abort_q  <= 1'b0;
      res_rd_q <= 1'b0;
      hclear_q <= 1'b0;
    end else begin
      start_q <= wr_hit(
          wr.sel, dnb_reg_pkg::ADDR_MARGIN_CMD
      ) && wr.data[MCMD_START_BIT] && wr.mask[MCMD_START_BIT];
      abort_q <= wr_hit(
          wr.sel, dnb_reg_pkg::ADDR_MARGIN_CMD
      ) && wr.data[MCMD_ABORT_BIT] && wr.mask[MCMD_ABORT_BIT];
      res_rd_q <= wr_hit(wr.sel, dnb_reg_pkg::ADDR_MARGIN_RES_SEL);
      hclear_q <= wr_hit(
          wr.sel, dnb_reg_pkg::ADDR_HEALTH_STATUS
      ) && wr.data[HSTAT_DEGRADED_BIT] && wr.mask[HSTAT_DEGRADED_BIT];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Controls toward the logical PHY
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    ctrl = '0;
    ctrl.start = start_q;
    ctrl.sweep_abort = abort_q;
    ctrl.mode = margin_mode_e'(mctrl_q[MCTRL_MODE_BIT]);
    ctrl.tx_prbs = mctrl_q[MCTRL_TX_PRBS_BIT];
    ctrl.module_sel = mctrl_q[MCTRL_MODULE_LSB+:MARGIN_MOD_W];
    ctrl.lane_mask = {lanes2_q, lanes1_q, lanes0_q};
    ctrl.phase_steps = mctrl_q[MCTRL_PHASE_STEPS_LSB+:MARGIN_STEP_W];
    ctrl.vref_steps = mctrl_q[MCTRL_VREF_STEPS_LSB+:MARGIN_STEP_W];
    ctrl.err_limit = mctrl_q[MCTRL_ERR_LIMIT_LSB+:MARGIN_CNT_W];
    ctrl.words = test_timers ? MARGIN_WORDS_TEST : words_q[MARGIN_LEN_W-1:0];
    ctrl.settle = test_timers ? MARGIN_SETTLE_TEST : settle_q[MARGIN_SETTLE_W-1:0];
    ctrl.res_rd = res_rd_q;
    ctrl.res_lane = res_sel_q[MRES_LANE_LSB+:MARGIN_LANE_W];
    ctrl.res_dir = margin_dir_e'(res_sel_q[MRES_DIR_LSB+:2]);
    ctrl.res_step = res_sel_q[MRES_STEP_LSB+:MARGIN_STEP_W];
    ctrl.health_en = hctrl_q[HCTRL_EN_BIT];
    ctrl.min_margin = hctrl_q[HCTRL_MIN_MARGIN_LSB+:MARGIN_STEP_W];
    ctrl.health_window = test_timers ? HEALTH_WINDOW_TEST : window_q[HEALTH_WIN_W-1:0];
    ctrl.health_threshold = threshold_q[HEALTH_CNT_W-1:0];
    ctrl.health_clear = hclear_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Events: interrupt causes, counters, retrain request
  // ---------------------------------------------------------------------------------------------

  logic done_q;
  logic aborted_q;
  logic degrade_q;
  logic retrain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      aborted_q <= 1'b0;
      degrade_q <= 1'b0;
      retrain_q <= 1'b0;
    end else begin
      done_q    <= events.sweep_done;
      aborted_q <= events.sweep_aborted;
      degrade_q <= events.lane_degraded;
      retrain_q <= events.lane_degraded && hctrl_q[HCTRL_AUTO_RETRAIN_BIT];
    end
  end

  assign irq_margin_done = done_q || aborted_q;
  assign irq_link_health = degrade_q;
  assign cnt_sweep       = done_q;
  assign cnt_abort       = aborted_q;
  assign cnt_degrade     = degrade_q;
  assign cnt_retrain     = retrain_q;
  assign retrain_ask     = retrain_q;

  // ---------------------------------------------------------------------------------------------
  // Read words
  // ---------------------------------------------------------------------------------------------

  always_comb begin
    rd_status = '0;
    rd_status[MSTAT_BUSY_BIT] = status.busy;
    rd_status[MSTAT_DONE_BIT] = status.done;
    rd_status[MSTAT_ABORTED_BIT] = status.aborted;
    rd_status[MSTAT_REFUSED_BIT] = status.refused;
    rd_status[MSTAT_LANE_LSB+:MARGIN_LANE_W] = status.lane;
    rd_health_status = '0;
    rd_health_status[HSTAT_DEGRADED_BIT] = status.degraded;
    rd_health_status[HSTAT_MODULE_LSB+:MARGIN_MOD_W] = status.deg_module;
    rd_health_status[HSTAT_LANE_LSB+:MARGIN_LANE_W] = status.deg_lane;
  end

  assign rd_ctrl             = mctrl_q;
  assign rd_lanes0           = lanes0_q;
  assign rd_lanes1           = lanes1_q;
  assign rd_lanes2           = lanes2_q;
  assign rd_words            = words_q;
  assign rd_settle           = settle_q;
  assign rd_res_sel          = res_sel_q;
  assign rd_res              = word_t'(status.res_data);
  assign rd_health_ctrl      = hctrl_q;
  assign rd_health_window    = window_q;
  assign rd_health_threshold = threshold_q;

endmodule
