// regs_sw: the shipped C driver (sw/dnb_drv.c, run through DPI-C by dnb_sw_host) brings the link
// up and reads it, with expected values from chapter "Register map" (RF-control column) and
// from the traffic sent:
//   - dnb_link_bring_up on both dies at once returns DNB_OK (base class), with the LINK_UP,
//     LINK_DOWN, TRAIN_ERROR, REMOTE_DONE, REMOTE_ERROR and FIRST_ERROR interrupts enabled;
//   - dnb_probe: the RF-control capabilities; dnb_read_status: link up, sideband up, LTSM and
//     LSM ACTIVE, 4 GT/s, 68-byte flits, full width, one module of 16 lanes, no repair, the
//     partner's offer equal to the partner's CAP_PHY;
//   - dnb_irq_service: the irq pin is high with LINK_UP pending and low once the service
//     cleared what it found (LINK_UP among it);
//   - random writes both ways (scoreboard), then dnb_read_counters: flits sent by each die equal
//     flits received by the other plus its CRC errors; no CRC error on the clean channel;
//     dnb_clear_counters leaves counts no larger than before;
//   - dnb_remote_write and dnb_remote_read of the partner's SCRATCH from both dies (DNB_OK, the
//     data written); dnb_remote_read of an unmapped address returns DNB_EREMOTE, and the next
//     dnb_irq_service reports REMOTE_DONE, REMOTE_ERROR and FIRST_ERROR with the captured
//     error ERR_REMOTE_ERROR from the sideband controller, after which irq is low; the
//     partner's own dnb_irq_service finds FIRST_ERROR with ERR_REMOTE_REJECT (it refused the
//     access) and its irq falls.
class dnb_regs_sw_test extends dnb_regs_top_test_base;

  localparam int ERR_REMOTE_ERROR = 'h55;
  localparam int ERR_REMOTE_REJECT = 'h56;
  localparam int ERR_SRC_SIDEBAND = 2;

  function new();
    irq_enable_mask = (1 << IRQ_LINK_UP) | (1 << IRQ_LINK_DOWN) | (1 << IRQ_TRAIN_ERROR) |
        (1 << IRQ_REMOTE_DONE) | (1 << IRQ_REMOTE_ERROR) | (1 << IRQ_FIRST_ERROR);
  endfunction

  virtual function string name();
    return "regs_sw";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != dnb_pkg::CFG_RF_CONTROL ||
        die[DIE_B].cfg != dnb_pkg::CFG_RF_CONTROL) begin
      fail("this test needs two RF-control dies");
    end
    super.configure();
  endtask

  task expect_result(int d, int idx, int exp, string what);
    if (sw[d].result(idx) != exp) begin
      fail($sformatf(
           "die %s: driver %s = %0d, expected %0d", die[d].name, what, sw[d].result(idx), exp));
    end
  endtask

  task wait_irq(int d, bit level, string what);
    for (int i = 0; i < 20; i++) begin
      if (die[d].apb_vif.irq === level) return;
      @(posedge die[d].clk.pclk);
    end
    fail($sformatf("die %s: irq not %0b (%s)", die[d].name, level, what));
  endtask

  virtual task body();
    int ca[NUM_COUNTERS + 1];
    int cb[NUM_COUNTERS + 1];
    reg_data_t v;
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      sw[d].call(dnb_sw_host::SW_PROBE);
      expect_result(d, 0, dnb_sw_host::DNB_OK, "dnb_probe");
      expect_result(d, 1, 1, "modules");
      expect_result(d, 2, 16, "lanes");
      expect_result(d, 3, 2, "spares");
      expect_result(d, 4, RATE_GT4, "max_rate");
      expect_result(d, 5, 3, "formats");
      expect_result(d, 6, 64, "fdi_bytes");
      expect_result(d, 7, 256, "axi_data_w");
      expect_result(d, 8, 8, "wr_tags");
      expect_result(d, 9, 8, "rd_tags");
      expect_result(d, 10, 16, "retry_flits");
      sw[d].call(dnb_sw_host::SW_STATUS);
      expect_result(d, 1, 1, "link_up");
      expect_result(d, 2, 0, "width_mismatch");
      expect_result(d, 3, 1, "sb_up");
      expect_result(d, 4, LTSM_ACTIVE, "ltsm_state");
      expect_result(d, 5, LSM_ACTIVE, "lsm_state");
      expect_result(d, 6, RATE_GT4, "rate");
      expect_result(d, 7, FORMAT_F68, "format");
      expect_result(d, 8, WIDTH_FULL, "width");
      expect_result(d, 9, 1, "module_mask");
      expect_result(d, 10, 16, "active_lanes");
      expect_result(d, 11, 0, "lane_repair");
      die[o].apb.read(REG_CAP_PHY, v);
      expect_result(d, 12, int'(v), "partner_cap_phy");
      // Interrupt service: LINK_UP is pending from the bring-up
      wait_irq(d, 1'b1, "LINK_UP pending");
      sw[d].call(dnb_sw_host::SW_IRQ_SERVICE);
      if ((sw[d].result(2) & (1 << IRQ_LINK_UP)) == 0) begin
        fail($sformatf(
             "die %s: dnb_irq_service found 0x%03h, without LINK_UP", die[d].name, sw[d].result(2)
             ));
      end
      wait_irq(d, 1'b0, "after the interrupt service");
    end
    // Counters against the traffic
    traffic(40, 40);
    die[DIE_A].wait_lclk(3000);
    sw[DIE_A].call(dnb_sw_host::SW_COUNTERS);
    sw[DIE_B].call(dnb_sw_host::SW_COUNTERS);
    for (int i = 0; i <= NUM_COUNTERS; i++) begin
      ca[i] = sw[DIE_A].result(i);
      cb[i] = sw[DIE_B].result(i);
    end
    info($sformatf(
         "driver counters: A flit_tx %0d flit_rx %0d crc %0d; B flit_tx %0d rx %0d crc %0d",
         ca[1+CNT_FLIT_TX],
         ca[1+CNT_FLIT_RX],
         ca[1+CNT_CRC_ERR],
         cb[1+CNT_FLIT_TX],
         cb[1+CNT_FLIT_RX],
         cb[1+CNT_CRC_ERR]
         ), 0);
    if (ca[1+CNT_FLIT_TX] != cb[1+CNT_FLIT_RX] + cb[1+CNT_CRC_ERR] ||
        cb[1+CNT_FLIT_TX] != ca[1+CNT_FLIT_RX] + ca[1+CNT_CRC_ERR]) begin
      fail("flits sent by one die differ from flits received by the other plus its CRC errors");
    end
    if (ca[1+CNT_CRC_ERR] != 0 || cb[1+CNT_CRC_ERR] != 0) fail("CRC errors on a clean channel");
    if (ca[1+CNT_FLIT_TX] == 0 || cb[1+CNT_FLIT_TX] == 0) fail("no flits counted");
    sw[DIE_A].call(dnb_sw_host::SW_CLEAR_COUNTERS);
    sw[DIE_A].call(dnb_sw_host::SW_COUNTERS);
    if (sw[DIE_A].result(1 + CNT_FLIT_TX) > ca[1+CNT_FLIT_TX] / 2) begin
      fail($sformatf(
           "die A: %0d flits counted after dnb_clear_counters", sw[DIE_A].result(1 + CNT_FLIT_TX)));
    end
    // Remote access through the driver
    foreach (die[d]) begin
      int o;
      reg_data_t x;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      x = $urandom;
      sw[d].call(dnb_sw_host::SW_REMOTE_WRITE, int'(REG_SCRATCH), int'(x));
      expect_result(d, 0, dnb_sw_host::DNB_OK, "dnb_remote_write");
      die[o].apb.read(REG_SCRATCH, v);
      if (v !== x)
        fail($sformatf("die %s: SCRATCH 0x%08h after remote write 0x%08h", die[o].name, v, x));
      sw[d].call(dnb_sw_host::SW_REMOTE_READ, int'(REG_SCRATCH));
      expect_result(d, 0, dnb_sw_host::DNB_OK, "dnb_remote_read");
      expect_result(d, 1, int'(x), "dnb_remote_read data");
      sw[d].call(dnb_sw_host::SW_REMOTE_READ, 'hC00);
      expect_result(d, 0, dnb_sw_host::DNB_EREMOTE, "dnb_remote_read of an unmapped address");
      wait_irq(d, 1'b1, "remote error");
      sw[d].call(dnb_sw_host::SW_IRQ_SERVICE);
      if ((sw[d].result(
              2
          ) & ((1 << IRQ_REMOTE_DONE) | (1 << IRQ_REMOTE_ERROR) | (1 << IRQ_FIRST_ERROR))) !=
              ((1 << IRQ_REMOTE_DONE) | (1 << IRQ_REMOTE_ERROR) | (1 << IRQ_FIRST_ERROR))) begin
        fail($sformatf("die %s: dnb_irq_service found 0x%03h", die[d].name, sw[d].result(2)));
      end
      expect_result(d, 3, 1, "first error valid");
      expect_result(d, 5, ERR_REMOTE_ERROR, "first error code");
      expect_result(d, 6, ERR_SRC_SIDEBAND, "first error source");
      wait_irq(d, 1'b0, "after the interrupt service");
      // The partner refused the access: its sideband controller reported ERR_REMOTE_REJECT,
      // which its own interrupt service finds (and re-arms the capture for its own access).
      wait_irq(o, 1'b1, "remote access refused");
      sw[o].call(dnb_sw_host::SW_IRQ_SERVICE);
      if ((sw[o].result(2) & (1 << IRQ_FIRST_ERROR)) == 0) begin
        fail($sformatf(
             "die %s: dnb_irq_service found 0x%03h, without FIRST_ERROR",
             die[o].name,
             sw[o].result(
                 2
             )
             ));
      end
      expect_result(o, 3, 1, "first error valid at the refusing die");
      expect_result(o, 5, ERR_REMOTE_REJECT, "first error code at the refusing die");
      expect_result(o, 6, ERR_SRC_SIDEBAND, "first error source at the refusing die");
      wait_irq(o, 1'b0, "after the refusing die's interrupt service");
    end
    traffic(20, 20);
  endtask

endclass
