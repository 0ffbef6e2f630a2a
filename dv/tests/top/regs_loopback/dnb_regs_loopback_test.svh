// regs_loopback: near-end loopback (LINK_CTRL.LOOPBACK, chapter "Logical PHY", "Loopback", and
// chapter "Sideband controller"). Both dies set LOOPBACK with LINK_EN, so each trains with itself
// as the partner through its own transmit lanes and sideband. Checks on each die: link up, LTSM
// and LSM ACTIVE, the die's own top rate, full width, its module mask and lanes, the 68-byte
// format of RF-control; PARTNER_CAP_PHY equals the die's own CAP_PHY; a remote read through the
// mailbox returns the die's own SCRATCH (it is its own partner). No AXI traffic is sent: the
// reference model maps each die's writes to the other die, and in loopback they would reach the
// sending die's own manager port.
class dnb_regs_loopback_test extends dnb_regs_top_test_base;

  function new();
    sw_bring_up = 1'b0;  // the driver's bring-up has no loopback setting
  endfunction

  virtual function string name();
    return "regs_loopback";
  endfunction

  virtual task enable_link(dnb_die d);
    d.apb.write(REG_LINK_CTRL, (32'(1) << LINK_CTRL_TEST_TIMERS) | (32'(1) << LINK_CTRL_LOOPBACK));
    d.apb.write(REG_LINK_CTRL,
                (32'(1) << LINK_CTRL_TEST_TIMERS) | (32'(1) << LINK_CTRL_LOOPBACK) |
                    (32'(1) << LINK_CTRL_LINK_EN));
  endtask

  virtual task bring_up();
    super.bring_up();
    model.set_link_view(dnb_ref_model::LINK_NOT_USABLE);
  endtask

  virtual task body();
    reg_data_t v;
    foreach (die[d]) begin
      int own;
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, "LINK_STATUS.LINK_UP");
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE, "LTSM_STATE");
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LSM_LSB, 3, LSM_ACTIVE, "LSM_STATE");
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, int'(die[d].cfg.max_rate),
                   "LINK_PARAMS.RATE");
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_WIDTH_LSB, 2, WIDTH_FULL,
                   "LINK_PARAMS.WIDTH");
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4,
                   (1 << die[d].cfg.num_modules) - 1, "LINK_PARAMS.MODULE_MASK");
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_LANES_LSB, 7, die[d].cfg.lanes,
                   "LINK_PARAMS.ACTIVE_LANES");
      own = (die[d].cfg.formats[2]) ?
          FORMAT_F256 : (die[d].cfg.formats[1]) ? FORMAT_F68 : FORMAT_RAW;
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, own, "LINK_PARAMS.FORMAT");
      die[d].apb.read(REG_CAP_PHY, v);
      expect_field(die[d], R_PARTNER_CAP_PHY, 0, 32, int'(v), "PARTNER_CAP_PHY");
      v = $urandom;
      die[d].apb.write(REG_SCRATCH, v);
      expect_remote(d, 1'b0, REG_SCRATCH, '0, MBOX_OK, v, 1'b1);
    end
  endtask

endclass
