// dnb_bringup_test_base: common part of the bring-up tests of the shipped configurations. Both
// dies train from reset to ACTIVE with random lane skew in both directions (every data, spare,
// valid and track lane, up to three words inside the deskew limit, plus one cycle between
// modules where there are two); the test then checks on both dies, against the values the test
// sets from the requirements: LINK_STATUS (link up, LTSM ACTIVE, LSM ACTIVE, sideband up, partner
// valid, no width mismatch), LINK_PARAMS (rate, format, full width, module mask, active lanes),
// TRAIN_STATUS.REVERSED (the reversal the channel applies toward the die), LANE_REPAIR (none),
// the LINK_UP interrupt and the irq output, the front-end model's PLL rate, lock and module power,
// and that the link is still up some time later. The bring-up cycle count is printed.
virtual class dnb_bringup_test_base extends dnb_test_base;

  // Expected values, set by the derived test from the requirements.
  dnb_pkg::cfg_t need_cfg;
  string need_cfg_name = "";
  int exp_rate = RATE_GT2;
  int exp_format = FORMAT_NONE;
  int exp_modules = 1;
  int exp_lanes = 16;
  int hold_cycles = 2000;  // link must still be up this much later
  int max_skew_ui[NUM_DIES] = '{default: 0};  // per receiving die

  virtual task configure();
    if (die[DIE_A].cfg != need_cfg || die[DIE_B].cfg != need_cfg) begin
      fail({"this test needs two ", need_cfg_name, " dies; build it with that configuration"});
    end
    // Cross-check the requirement values against the negotiation rules.
    if (expect_rate() != exp_rate || expect_format() != exp_format ||
        expect_modules() != exp_modules || expect_lanes() != exp_lanes) begin
      fail("expected link parameters disagree with the negotiation of the two configurations");
    end
    inject_lane_skew(max_skew_ui);
  endtask

  virtual task body();
    reg_data_t data;
    int module_mask;
    module_mask = (1 << exp_modules) - 1;
    foreach (die[i]) begin
      dnb_die d;
      int reversed_mask;
      d = die[i];
      reversed_mask = (i == DIE_A) ? cfg.afe_reversed_to_a : cfg.afe_reversed_to_b;
      reversed_mask &= module_mask;
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, "LINK_STATUS.LINK_UP");
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_PARTNER_VALID, 1, 1,
                   "LINK_STATUS.PARTNER_VALID");
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_SB_UP, 1, 1, "LINK_STATUS.SB_UP");
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE,
                   "LINK_STATUS.LTSM_STATE");
      expect_field(d, REG_LINK_STATUS, LINK_STATUS_LSM_LSB, 3, LSM_ACTIVE, "LINK_STATUS.LSM_STATE");
      expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, exp_rate, "LINK_PARAMS.RATE");
      expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, exp_format, "LINK_PARAMS.FORMAT");
      expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_WIDTH_LSB, 2, WIDTH_FULL, "LINK_PARAMS.WIDTH");
      expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4, module_mask,
                   "LINK_PARAMS.MODULE_MASK");
      expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_LANES_LSB, 7, exp_lanes,
                   "LINK_PARAMS.ACTIVE_LANES");
      expect_field(d, REG_TRAIN_STATUS, TRAIN_STATUS_REVERSED_LSB, 4, reversed_mask,
                   "TRAIN_STATUS.REVERSED");
      expect_field(d, REG_LANE_REPAIR, 0, 32, 0, "LANE_REPAIR");
      expect_field(d, REG_IRQ_STATUS, IRQ_LINK_UP, 1, 1, "IRQ_STATUS.LINK_UP");
      expect_field(d, REG_IRQ_STATUS, IRQ_TRAIN_ERROR, 1, 0, "IRQ_STATUS.TRAIN_ERROR");
      if (d.apb_vif.irq !== 1'b1) fail($sformatf("die %s: irq low with LINK_UP pending", d.name));
      // Front-end model: the die's transmit PLL runs at the negotiated rate, the forwarded clock
      // of every active module is locked at the partner, the active modules are powered on.
      if (d.afe_tx.pll_rate != 2'(unsigned'(exp_rate)) || !d.afe_tx.pll_locked) begin
        fail($sformatf(
             "die %s: transmit PLL at rate %0d, locked %0d; expected rate %0d",
             d.name,
             d.afe_tx.pll_rate,
             d.afe_tx.pll_locked,
             exp_rate
             ));
      end
      if (d.afe_tx.relock_requests == 0 && exp_rate != RATE_GT2) begin
        fail($sformatf("die %s: reached rate %0d without a PLL relock", d.name, exp_rate));
      end
      for (int m = 0; m < exp_modules; m++) begin
        if (d.afe_tx.mb_power[m] != 2'd2) begin
          fail($sformatf("die %s: module %0d not powered on in ACTIVE", d.name, m));
        end
        if (!d.afe_rx.rx_clk_locked[m]) begin
          fail($sformatf("die %s: forwarded clock of module %0d not locked", d.name, m));
        end
      end
    end
    die[DIE_A].wait_lclk(hold_cycles);
    foreach (die[i]) begin
      die[i].apb.read(REG_LINK_STATUS, data);
      if (!data[LINK_STATUS_LINK_UP] || int'(data[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE) begin
        fail($sformatf("die %s left ACTIVE after bring-up (LINK_STATUS 0x%08h)", die[i].name, data
             ));
      end
    end
    info($sformatf("bring-up cycles: %0d", bringup_cycles), 0);
  endtask

endclass
