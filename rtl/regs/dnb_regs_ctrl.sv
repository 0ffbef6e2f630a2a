// dnb_regs_ctrl: control, timer, arbitration-weight, equalization-preset, lane-select and scratch
// registers, the LINK_CMD and CNT_CTRL commands, and the effective control record ctrl_t.
//
// Function: RW registers take strobed bytes of a write; reserved bits read 0. LINK_CMD and
//   CNT_CTRL are W1S: a 1 written gives a one-cycle pulse. ctrl_t carries the effective values
//   as dnb_reg_pkg describes them: test-length timer values while LINK_CTRL.TEST_TIMERS is 1
//   (the registers keep and read back their contents), FORMAT_MASK ANDed with the configuration,
//   MAX_RATE limited to the configuration's top rate, MAX_MODULES reduced to the largest legal
//   count (1, 2, 4) not above the value nor the configuration (0 acts as 1), MAX_WIDTH 3 read as
//   quarter, PM_REQ 3 read as none. Counts and weights of 0 are passed as written (the units
//   treat 0 as 1). Equalization presets of module slots the configuration lacks read 0.
// Latency: a write at the end of cycle n changes the registers for cycle n + 1 and ctrl for
//   cycle n + 2 (ctrl is registered); the command pulses (retrain_req, link_error_req,
//   lane.err_clear) are high in cycle n + 2 for one cycle; retrain_ask of cycle n gives
//   retrain_req in cycle n + 1. cnt_clear is high in cycle n
//   (combinational from the write bus).
// Handshakes: none.
module dnb_regs_ctrl #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // lclk domain
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    // Write bus
    input  dnb_regs_pkg::reg_wr_t                                     wr,
    // FEC_CTRL.FEC_REQ (dnb_regs_fec), carried in ctrl_t.adapter
    input  logic                                                      fec_req,
    // Effective control values toward the units (registered)
    output dnb_reg_pkg::ctrl_t                                        ctrl,
    // To the counters: CNT_CTRL.CLEAR pulse, CRC error threshold
    output logic                                                      cnt_clear,
    output dnb_regs_pkg::word_t                                       crc_threshold,
    // Read values
    output dnb_regs_pkg::word_t                                       rd_link_ctrl,
    output dnb_regs_pkg::word_t                                       rd_link_cfg,
    output dnb_regs_pkg::word_t                                       rd_train_cfg,
    output dnb_regs_pkg::word_t                                       rd_crc_threshold,
    output dnb_regs_pkg::word_t                                       rd_scratch,
    output dnb_regs_pkg::timers_t                                     rd_timers,
    output dnb_regs_pkg::word_t                                       rd_arb_weight,
    output dnb_regs_pkg::word_t   [dnb_reg_pkg::NUM_MODULE_SLOTS-1:0] rd_eq_preset,
    output dnb_regs_pkg::word_t                                       rd_lane_sel,
    // Link health: retrain asked by HEALTH_CTRL.AUTO_RETRAIN (pulse, joins LINK_CMD.RETRAIN);
    // LINK_CTRL.TEST_TIMERS toward the margin region
    input  logic                                                      retrain_ask,
    output logic                                                      test_timers_en
);

  import dnb_regs_pkg::*;

  localparam int NMS = dnb_reg_pkg::NUM_MODULE_SLOTS;
  localparam word_t LINK_CFG_RESET = dnb_reg_pkg::link_cfg_reset(CFG);
  localparam logic [dnb_reg_pkg::LINK_CFG_MAX_RATE_W-1:0] CFG_MAX_RATE = CFG.max_rate;

  typedef word_t [NMS-1:0] eq_words_t;

  function automatic dnb_reg_pkg::reg_addr_t eq_addr(int m);
    return dnb_reg_pkg::ADDR_EQ_PRESET_BASE + dnb_reg_pkg::reg_addr_t'(4 * m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  word_t     link_ctrl_q;
  word_t     link_cfg_q;
  word_t     train_cfg_q;
  word_t     crc_thr_q;
  word_t     scratch_q;
  timers_t   timer_q;
  word_t     arb_weight_q;
  eq_words_t eq_q;
  word_t     lane_sel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_ctrl_q  <= dnb_reg_pkg::LINK_CTRL_RESET;
      link_cfg_q   <= LINK_CFG_RESET;
      train_cfg_q  <= dnb_reg_pkg::TRAIN_CFG_RESET;
      crc_thr_q    <= dnb_reg_pkg::CRC_ERR_THRESHOLD_RESET;
      scratch_q    <= dnb_reg_pkg::SCRATCH_RESET;
      arb_weight_q <= dnb_reg_pkg::ARB_WEIGHT_RESET;
      lane_sel_q   <= dnb_reg_pkg::LANE_SEL_RESET;
    end else begin
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_LINK_CTRL)) begin
        link_ctrl_q <= rw_merge(link_ctrl_q, wr.data, wr.mask, dnb_reg_pkg::LINK_CTRL_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_LINK_CFG)) begin
        link_cfg_q <= rw_merge(link_cfg_q, wr.data, wr.mask, dnb_reg_pkg::LINK_CFG_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_TRAIN_CFG)) begin
        train_cfg_q <= rw_merge(train_cfg_q, wr.data, wr.mask, dnb_reg_pkg::TRAIN_CFG_MASK);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_CRC_ERR_THRESHOLD)) begin
        crc_thr_q <= rw_merge(crc_thr_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_SCRATCH)) begin
        scratch_q <= rw_merge(scratch_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_ARB_WEIGHT)) begin
        arb_weight_q <= rw_merge(arb_weight_q, wr.data, wr.mask, '1);
      end
      if (wr_hit(wr.sel, dnb_reg_pkg::ADDR_LANE_SEL)) begin
        lane_sel_q <= rw_merge(lane_sel_q, wr.data, wr.mask, dnb_reg_pkg::LANE_SEL_MASK);
      end
    end
  end

  // Timer registers and equalization presets. Preset slots of absent modules stay 0 (they are
  // unmapped, so no write reaches them; synthesis removes the constant flops).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TIMERS; t++) begin
        timer_q[t] <= timer_reset(t);
      end
      eq_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TIMERS; t++) begin
        if (wr_hit(wr.sel, timer_addr(t))) begin
          timer_q[t] <=
              TIMER_W'(rw_merge(word_t'(timer_q[t]), wr.data, wr.mask, word_t'(timer_mask(t))));
        end
      end
      for (int m = 0; m < NMS; m++) begin
        if ((m < CFG.num_modules) && wr_hit(wr.sel, eq_addr(m))) begin
          eq_q[m] <= rw_merge(eq_q[m], wr.data, wr.mask, dnb_reg_pkg::EQ_PRESET_MASK);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Commands (W1S)
  // ---------------------------------------------------------------------------------------------

  localparam int CMD_W = 2;  // LINK_CMD and CNT_CTRL have two command bits each

  logic [CMD_W-1:0] link_cmd_bits;
  logic [CMD_W-1:0] cnt_ctrl_bits;

  assign link_cmd_bits = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_LINK_CMD
  ) ? CMD_W'(wr.data & wr.mask) : '0;
  assign cnt_ctrl_bits = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_CNT_CTRL
  ) ? CMD_W'(wr.data & wr.mask) : '0;
  assign cnt_clear = cnt_ctrl_bits[dnb_reg_pkg::CNT_CTRL_CLEAR_LSB];

  // FAILOVER_CMD.REJOIN: a retrain, at which every failed-over module is tried again.
  logic failover_rejoin;

  assign failover_rejoin = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_FAILOVER_CMD
  ) && wr.data[dnb_reg_pkg::FAILOVER_CMD_REJOIN_LSB] &&
      wr.mask[dnb_reg_pkg::FAILOVER_CMD_REJOIN_LSB];

  // ---------------------------------------------------------------------------------------------
  // Effective control values
  // ---------------------------------------------------------------------------------------------

  logic                                                         test_timers;
  logic               [    dnb_reg_pkg::LINK_CTRL_PM_REQ_W-1:0] pm_req;
  logic               [   dnb_reg_pkg::LINK_CFG_MAX_RATE_W-1:0] max_rate;
  logic               [dnb_reg_pkg::LINK_CFG_MAX_MODULES_W-1:0] max_modules;
  logic               [          dnb_reg_pkg::MODULE_CNT_W-1:0] module_limit;
  logic               [  dnb_reg_pkg::LINK_CFG_MAX_WIDTH_W-1:0] max_width;
  timers_t                                                      timer_eff;
  dnb_reg_pkg::ctrl_t                                           ctrl_d;
  dnb_reg_pkg::ctrl_t                                           ctrl_q;

  assign test_timers = link_ctrl_q[dnb_reg_pkg::LINK_CTRL_TEST_TIMERS_LSB];
  assign pm_req = link_ctrl_q[dnb_reg_pkg::LINK_CTRL_PM_REQ_LSB+:dnb_reg_pkg::LINK_CTRL_PM_REQ_W];
  assign
      max_rate = link_cfg_q[dnb_reg_pkg::LINK_CFG_MAX_RATE_LSB+:dnb_reg_pkg::LINK_CFG_MAX_RATE_W];
  assign max_modules =
      link_cfg_q[dnb_reg_pkg::LINK_CFG_MAX_MODULES_LSB+:dnb_reg_pkg::LINK_CFG_MAX_MODULES_W];
  assign max_width =
      link_cfg_q[dnb_reg_pkg::LINK_CFG_MAX_WIDTH_LSB+:dnb_reg_pkg::LINK_CFG_MAX_WIDTH_W];

  // MAX_MODULES: the value, limited to the configuration, rounded down to 1, 2 or 4.
  always_comb begin
    module_limit = (int'(max_modules) > CFG.num_modules) ?
        dnb_reg_pkg::MODULE_CNT_W'(CFG.num_modules) : max_modules;
    if (module_limit >= 3'd4) begin
      module_limit = 3'd4;
    end else if (module_limit >= 3'd2) begin
      module_limit = 3'd2;
    end else begin
      module_limit = 3'd1;
    end
  end

  // Timers: the test-length constants replace every value while TEST_TIMERS is 1.
  always_comb begin
    for (int t = 0; t < NUM_TIMERS; t++) begin
      timer_eff[t] = test_timers ? timer_test(t) : timer_q[t];
    end
  end

  always_comb begin
    ctrl_d = '0;
    // Link
    ctrl_d.link.link_en = link_ctrl_q[dnb_reg_pkg::LINK_CTRL_LINK_EN_LSB];
    ctrl_d.link.retrain_req = link_cmd_bits[dnb_reg_pkg::LINK_CMD_RETRAIN_LSB] || retrain_ask ||
        failover_rejoin;
    ctrl_d.link.link_error_req = link_cmd_bits[dnb_reg_pkg::LINK_CMD_LINK_ERROR_LSB];
    ctrl_d.link.pm_req = (pm_req == dnb_reg_pkg::PM_REQ_RSVD) ? dnb_reg_pkg::PM_REQ_NONE :
        dnb_reg_pkg::pm_req_e'(pm_req);
    ctrl_d.link.loopback = link_ctrl_q[dnb_reg_pkg::LINK_CTRL_LOOPBACK_LSB];
    ctrl_d.link.format_mask =
        link_cfg_q[dnb_reg_pkg::LINK_CFG_FORMAT_MASK_LSB+:dnb_pkg::FMT_MASK_W] & CFG.formats;
    ctrl_d.link.max_rate = (max_rate > CFG_MAX_RATE) ? CFG.max_rate : dnb_pkg::rate_e'(max_rate);
    ctrl_d.link.max_modules = module_limit;
    ctrl_d.link.max_width = (max_width == dnb_pkg::WIDTH_RSVD) ? dnb_pkg::WIDTH_QUARTER :
        dnb_pkg::width_e'(max_width);
    ctrl_d.link.local_stack_id = link_cfg_q[dnb_reg_pkg::LINK_CFG_LOCAL_STACK_ID_LSB];
    // Logical PHY and LTSM
    ctrl_d.ltsm.sbinit_timeout = timer_eff[TI_SBINIT_TIMEOUT];
    ctrl_d.ltsm.mbinit_timeout = timer_eff[TI_MBINIT_TIMEOUT];
    ctrl_d.ltsm.mbtrain_timeout = timer_eff[TI_MBTRAIN_TIMEOUT];
    ctrl_d.ltsm.linkinit_timeout = timer_eff[TI_LINKINIT_TIMEOUT];
    ctrl_d.ltsm.resend_timeout = timer_eff[TI_RESEND_TIMEOUT];
    ctrl_d.ltsm.resend_limit = LIMIT_W'(timer_eff[TI_RESEND_LIMIT]);
    ctrl_d.ltsm.pll_relock = timer_eff[TI_PLL_RELOCK];
    ctrl_d.ltsm.compare_length = timer_eff[TI_COMPARE_LENGTH];
    ctrl_d.ltsm.lane_err_limit =
        train_cfg_q[dnb_reg_pkg::TRAIN_CFG_LANE_ERR_LIMIT_LSB+:dnb_reg_pkg::LANE_ERR_W];
    // Equalization presets per module slot and rate
    for (int m = 0; m < NMS; m++) begin
      for (int r = 0; r < dnb_reg_pkg::NUM_RATES; r++) begin
        ctrl_d.eq.tx_preset[m][r] = eq_q[m][dnb_reg_pkg::EQ_PRESET_W*r+:dnb_reg_pkg::EQ_PRESET_W];
        ctrl_d.eq.rx_preset[m][r] = eq_q[m][dnb_reg_pkg::EQ_PRESET_RX_LSB+
                                            dnb_reg_pkg::EQ_PRESET_W*r+:dnb_reg_pkg::EQ_PRESET_W];
      end
    end
    // Per-lane error counter select
    ctrl_d.lane.sel_module =
        lane_sel_q[dnb_reg_pkg::LANE_SEL_MODULE_LSB+:dnb_reg_pkg::LANE_SEL_MODULE_W];
    ctrl_d.lane.sel_lane = lane_sel_q[dnb_reg_pkg::LANE_SEL_LANE_LSB+:dnb_reg_pkg::LANE_SEL_LANE_W];
    ctrl_d.lane.err_clear = cnt_ctrl_bits[dnb_reg_pkg::CNT_CTRL_CLEAR_LANE_LSB];
    // Adapter
    ctrl_d.adapter.ack_interval = timer_eff[TI_ACK_INTERVAL];
    ctrl_d.adapter.nak_timer = timer_eff[TI_NAK];
    ctrl_d.adapter.replay_timer = timer_eff[TI_REPLAY];
    ctrl_d.adapter.escalation_limit = LIMIT_W'(timer_eff[TI_ESCALATION_LIMIT]);
    ctrl_d.adapter.lsm_timeout = timer_eff[TI_LSM_TIMEOUT];
    ctrl_d.adapter.fec_req = fec_req;
    // Protocol layer
    for (int k = 0; k < dnb_pkg::NUM_CLASSES; k++) begin
      ctrl_d.proto.weight[k] = arb_weight_q[dnb_reg_pkg::WEIGHT_W*k+:dnb_reg_pkg::WEIGHT_W];
    end
    ctrl_d.proto.partial_flit_timeout = timer_eff[TI_PARTIAL_FLIT];
    ctrl_d.proto.credit_return_timer = timer_eff[TI_CREDIT_RETURN];
    ctrl_d.proto.credit_return_threshold = LIMIT_W'(timer_eff[TI_CREDIT_THRESHOLD]);
    // Sideband
    ctrl_d.sb.remote_timeout = timer_eff[TI_REMOTE_TIMEOUT];
  end

  // ctrl is registered. The value fields are loaded every cycle, also during reset, so they
  // hold the effective reset values from the second reset cycle on; LINK_EN and the command
  // pulses are control state and reset to 0.
  always_ff @(posedge clk) begin
    ctrl_q <= ctrl_d;
    if (!rst_n) begin
      ctrl_q.link.link_en        <= 1'b0;
      ctrl_q.link.retrain_req    <= 1'b0;
      ctrl_q.link.link_error_req <= 1'b0;
      ctrl_q.lane.err_clear      <= 1'b0;
    end
  end

  assign ctrl             = ctrl_q;

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------

  assign crc_threshold    = crc_thr_q;
  assign rd_link_ctrl     = link_ctrl_q;
  assign rd_link_cfg      = link_cfg_q;
  assign rd_train_cfg     = train_cfg_q;
  assign rd_crc_threshold = crc_thr_q;
  assign rd_scratch       = scratch_q;
  assign rd_timers        = timer_q;
  assign rd_arb_weight    = arb_weight_q;
  assign rd_eq_preset     = eq_q;
  assign rd_lane_sel      = lane_sel_q;
  assign test_timers_en   = test_timers;

endmodule
