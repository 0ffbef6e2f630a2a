// sw_margin: the shipped C driver's margin and link-health functions (sw/dnb_drv.c, run through
// DPI-C by dnb_sw_host) on an RF-control pair in ACTIVE, under AXI4 write traffic.
//   1. Bring-up by the driver; dnb_margin_tx_prbs(1) on die A; random eyes (2 to 7 steps) on the
//      spare lanes of die B's receiver (channel knobs eye_*).
//   2. dnb_health_config on die B (windows on, no automatic retrain, MIN_MARGIN 1): HEALTH_STATUS
//      read back through the driver shows no degrading lane on the clean channel.
//   3. dnb_margin_sweep on die B over the spares and data lane 0: return code DNB_OK, status DONE
//      and REFUSED; dnb_margin_read_lane gives each spare's four margins within one step of the
//      eye (MEASURED), the data lane's four summaries SKIPPED.
//   4. The sweep and the windows ran while writes went on in both directions: the scoreboard
//      checks every write; the link never went down; the counters read by the driver show one
//      sweep (MARGIN_SWEEP) and no CRC error.
class dnb_sw_margin_test extends dnb_regs_top_test_base;

  localparam int STEPS = 8;
  localparam int CNT_MARGIN_SWEEP = 28;
  int eye[int][4];
  int spare_lanes[$];

  function new();
  endfunction

  virtual function string name();
    return "sw_margin";
  endfunction

  virtual task configure();
    super.configure();
    for (int s = 0; s < die[DIE_B].cfg.spares; s++) spare_lanes.push_back(die[DIE_B].cfg.lanes + s);
    foreach (spare_lanes[i]) begin
      int x;
      x = die[DIE_B].afe_rx.data_lane(0, spare_lanes[i]);
      for (int dir = 0; dir < 4; dir++) eye[spare_lanes[i]][dir] = int'($urandom_range(7, 2));
      die[DIE_B].afe_rx.eye_left[x]  = eye[spare_lanes[i]][0];
      die[DIE_B].afe_rx.eye_right[x] = eye[spare_lanes[i]][1];
      die[DIE_B].afe_rx.eye_down[x]  = eye[spare_lanes[i]][2];
      die[DIE_B].afe_rx.eye_up[x]    = eye[spare_lanes[i]][3];
    end
  endtask

  virtual task body();
    int mask;
    int k;
    int status;
    int crc;
    writes(DIE_A, 60);
    writes(DIE_B, 60);
    sw[DIE_A].call(dnb_sw_host::SW_MARGIN_TX_PRBS, 1);
    if (sw[DIE_A].result(0) != dnb_sw_host::DNB_OK) fail("dnb_margin_tx_prbs failed");
    sw[DIE_B].call(dnb_sw_host::SW_HEALTH, 1 | (1 << 8), 16);
    die[DIE_B].wait_lclk(4000);
    sw[DIE_B].call(dnb_sw_host::SW_HEALTH, 1 | (1 << 8), 16);
    if (sw[DIE_B].result(1) != 0) begin
      fail($sformatf("lane %0d marked degrading on a clean channel", sw[DIE_B].result(3)));
    end
    mask = 1;  // data lane 0
    foreach (spare_lanes[i]) mask |= 1 << spare_lanes[i];
    writes(DIE_A, 60);
    writes(DIE_B, 60);
    sw[DIE_B].call(dnb_sw_host::SW_MARGIN_SWEEP, (STEPS << 8) | (STEPS << 12), mask);
    status = sw[DIE_B].result(1);
    if (sw[DIE_B].result(0) != dnb_sw_host::DNB_OK) begin
      fail($sformatf("dnb_margin_sweep returned %0d (status %h)", sw[DIE_B].result(0), status));
    end
    if ((status & 2) == 0 || (status & 8) == 0) begin
      fail($sformatf("MARGIN_STATUS %h: expected DONE and REFUSED", status));
    end
    // Summaries in ascending lane order: lane 0, then the spares
    k = 2;
    for (int dir = 0; dir < 4; dir++) begin
      int w;
      w = sw[DIE_B].result(k + dir);
      if ((w & 32'sh2000) == 0 || (w & 32'sh8000) != 0) begin
        fail($sformatf("data lane 0 direction %0d: summary %h, expected SKIPPED", dir, w));
      end
    end
    k += 4;
    foreach (spare_lanes[i]) begin
      for (int dir = 0; dir < 4; dir++) begin
        int w;
        int m;
        w = sw[DIE_B].result(k + dir);
        m = w & 15;
        if ((w & 32'sh8000) == 0 || m < eye[spare_lanes[i]][dir] - 1 ||
            m > eye[spare_lanes[i]][dir] + 1) begin
          fail($sformatf(
               "lane %0d direction %0d: summary %h, eye %0d",
               spare_lanes[i],
               dir,
               w,
               eye[spare_lanes[i]][dir]
               ));
        end
        info($sformatf(
             "driver: lane %0d direction %0d margin %0d (eye %0d)",
             spare_lanes[i],
             dir,
             m,
             eye[spare_lanes[i]][dir]
             ), 0);
      end
      k += 4;
    end
    wait_masters_idle(100_000);
    sw[DIE_B].call(dnb_sw_host::SW_COUNTERS);
    if (sw[DIE_B].result(1 + CNT_MARGIN_SWEEP) != 1) begin
      fail($sformatf(
           "MARGIN_SWEEP counter %0d read by the driver, expected 1",
           sw[DIE_B].result(
               1 + CNT_MARGIN_SWEEP
           )
           ));
    end
    crc = sw[DIE_B].result(1 + CNT_CRC_ERR);
    if (crc != 0) fail($sformatf("%0d CRC errors at die B", crc));
    expect_no_link_down("driver margin sweep");
  endtask

endclass
