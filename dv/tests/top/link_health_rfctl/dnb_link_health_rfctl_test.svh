// link_health_rfctl: link-health monitoring in ACTIVE on an RF-control pair (chapter "Logical
// PHY", "Link health"; chapter "Register map", "Margin region"), under AXI4 write traffic.
//   1. Bring-up; die B sets MARGIN_CTRL.TX_PRBS of die A through the mailbox; die B enables the
//      error-rate windows (HEALTH_CTRL.EN, AUTO_RETRAIN, MIN_MARGIN 2; test-length window).
//   2. Raised error rate: spare lane 16 of die B's receiver gets random bit errors (channel
//      knob err_ppm). Expected: HEALTH_STATUS.DEGRADED with module 0, lane 16; IRQ_STATUS
//      LINK_HEALTH; counters HEALTH_DEGRADE and HEALTH_RETRAIN; the retrain the block asks for
//      (CNT_RETRAIN + 1) with the link up throughout; the spare carries no data, so that retrain
//      keeps the map (REPAIR_MAP_M0 empty) and only adds lane 16 to the failed lanes F.
//   3. Narrow eye: the error rate of lane 16 is removed, HEALTH_STATUS cleared, AUTO_RETRAIN off;
//      spare lane 17 gets an eye of 1 step on the left; a sweep of lane 17 measures a margin of
//      1 < MIN_MARGIN: HEALTH_STATUS names lane 17, LINK_HEALTH and MARGIN_DONE are set, and no
//      retrain follows (CNT_RETRAIN unchanged over 20,000 cycles).
//   4. The marks are cleared and data lane 5 gets random errors; a retrain asked by software
//      repairs lane 5 onto spare 17 and around lane 16 (REPAIR_MAP_M0 lists 5 and 16): the
//      degrading lane of step 2 stayed failed and is not used as a spare.
//   Every write is checked by the scoreboard; the link never goes down.
class dnb_link_health_rfctl_test extends dnb_regs_top_test_base;

  localparam reg_addr_t R_MARGIN_CTRL = 16'h0900;
  localparam reg_addr_t R_MARGIN_LANES0 = 16'h0904;
  localparam reg_addr_t R_MARGIN_CMD = 16'h0918;
  localparam reg_addr_t R_MARGIN_STATUS = 16'h091C;
  localparam reg_addr_t R_MARGIN_RES_SEL = 16'h0920;
  localparam reg_addr_t R_MARGIN_RES = 16'h0924;
  localparam reg_addr_t R_HEALTH_CTRL = 16'h0930;
  localparam reg_addr_t R_HEALTH_THRESHOLD = 16'h0938;
  localparam reg_addr_t R_HEALTH_STATUS = 16'h0940;
  localparam reg_addr_t R_REPAIR_MAP_M0 = 16'h0310;
  localparam int IRQ_LINK_HEALTH = 13;
  localparam int IRQ_MARGIN_DONE = 14;
  localparam int CNT_HEALTH_DEGRADE = 30;
  localparam int CNT_HEALTH_RETRAIN = 31;
  localparam int HCTRL_EN = 1 << 0;
  localparam int HCTRL_AUTO_RETRAIN = 1 << 1;
  localparam int MIN_MARGIN = 2;
  localparam int LANE_A = 16;  // spare lanes of module 0
  localparam int LANE_B = 17;
  localparam int DATA_LANE = 5;

  bit stop_feed = 1'b0;

  function new();
  endfunction

  virtual function string name();
    return "link_health_rfctl";
  endfunction

  task feed();
    while (!stop_feed) begin
      if (mst[DIE_A].pending() < 8) writes(DIE_A, 4);
      if (mst[DIE_B].pending() < 8) writes(DIE_B, 4);
      die[DIE_A].wait_lclk(64);
    end
  endtask

  // Poll HEALTH_STATUS of die B until DEGRADED; check the lane named.
  task wait_degraded(int lane, longint max_cycles, string what);
    reg_data_t s;
    longint deadline;
    deadline = die[DIE_B].cycles() + max_cycles;
    forever begin
      die[DIE_B].apb.read(R_HEALTH_STATUS, s);
      if (s[0]) break;
      if (die[DIE_B].cycles() > deadline) fail($sformatf("%s: no lane marked degrading", what));
      die[DIE_B].wait_lclk(100);
    end
    if (int'(s[9:8]) != 0 || int'(s[22:16]) != lane) begin
      fail($sformatf(
           "%s: HEALTH_STATUS %h names module %0d lane %0d, expected module 0 lane %0d",
           what,
           s,
           s[9:8],
           s[22:16],
           lane
           ));
    end
    info($sformatf("%s: lane %0d marked degrading at cycle %0d", what, lane, die[DIE_B].cycles()),
         0);
  endtask

  // Wait until CNT_RETRAIN of die B passes cnt_before and die B's LSM and LTSM are ACTIVE again.
  task wait_retrained(longint cnt_before, longint max_cycles, string what);
    longint now;
    int lsm;
    int ltsm;
    bit up;
    longint deadline;
    deadline = die[DIE_B].cycles() + max_cycles;
    forever begin
      read_counter(DIE_B, CNT_RETRAIN, now);
      read_lsm(DIE_B, lsm, ltsm, up);
      if (!up) fail($sformatf("%s: link down", what));
      // The count shows the LTSM's entry into RETRAIN; the LTSM is back in ACTIVE after training.
      if (now > cnt_before && lsm == LSM_ACTIVE && ltsm == LTSM_ACTIVE) break;
      if (die[DIE_B].cycles() > deadline) fail($sformatf("%s: no retrain", what));
      die[DIE_B].wait_lclk(100);
    end
  endtask

  // REPAIR_MAP_M0 of die B must list exactly the lanes given (ascending).
  task expect_repair_map(int lanes[$], string what);
    reg_data_t m;
    die[DIE_B].apb.read(R_REPAIR_MAP_M0, m);
    for (int k = 0; k < 4; k++) begin
      bit valid;
      int lane;
      valid = m[8*k+7];
      lane  = int'(m[8*k+:7]);
      if (k < lanes.size()) begin
        if (!valid || lane != lanes[k]) begin
          fail($sformatf("%s: REPAIR_MAP_M0 %h, entry %0d should be lane %0d", what, m, k, lanes[k]
               ));
        end
      end else if (valid) begin
        fail($sformatf("%s: REPAIR_MAP_M0 %h, entry %0d (lane %0d) not expected", what, m, k, lane
             ));
      end
    end
  endtask

  virtual task body();
    longint retrains;
    longint retrains2;
    longint n;
    reg_data_t st;
    int xa;
    int xb;
    int x5;
    int none[$];
    int repaired[$];
    xa   = die[DIE_B].afe_rx.data_lane(0, LANE_A);
    xb   = die[DIE_B].afe_rx.data_lane(0, LANE_B);
    x5   = die[DIE_B].afe_rx.data_lane(0, DATA_LANE);
    none = {};
    // 1.
    expect_remote(DIE_B, 1'b1, R_MARGIN_CTRL, 32'h0000_8802, MBOX_OK);
    die[DIE_B].apb.write(R_HEALTH_THRESHOLD, 32'd16);
    read_counter(DIE_B, CNT_RETRAIN, retrains);
    die[DIE_B].apb.write(REG_IRQ_STATUS, (32'(1) << IRQ_LINK_HEALTH) | (32'(1) << IRQ_MARGIN_DONE));
    fork
      feed();
    join_none
    die[DIE_B].apb.write(R_HEALTH_CTRL,
                         reg_data_t'(HCTRL_EN | HCTRL_AUTO_RETRAIN | (MIN_MARGIN << 8)));
    // Clean windows first: nothing may be marked.
    die[DIE_B].wait_lclk(5000);
    die[DIE_B].apb.read(R_HEALTH_STATUS, st);
    if (st[0]) fail($sformatf("a lane marked degrading on a clean channel (HEALTH_STATUS %h)", st));
    // 2. raised error rate on lane 16
    die[DIE_B].afe_rx.err_ppm[xa] = 50_000;
    wait_degraded(LANE_A, 50_000, "error rate");
    expect_irq(DIE_B, IRQ_LINK_HEALTH, 1'b1, "LINK_HEALTH");
    wait_retrained(retrains, 60_000, "retrain asked by AUTO_RETRAIN");
    read_counter(DIE_B, CNT_HEALTH_DEGRADE, n);
    if (n < 1) fail("counter HEALTH_DEGRADE not counted");
    read_counter(DIE_B, CNT_HEALTH_RETRAIN, n);
    if (n < 1) fail("counter HEALTH_RETRAIN not counted");
    // A spare carries no logical lane: the retrain's verdict is PASS and the map stays (chapter
    // "Link training state machine", verdict rule 2); lane 16 is now in F.
    expect_repair_map(none, "after the retrain for lane 16");
    // 3. narrow eye on lane 17, no automatic retrain
    die[DIE_B].afe_rx.err_ppm[xa] = 0;
    die[DIE_B].apb.write(R_HEALTH_CTRL, reg_data_t'(HCTRL_EN | (MIN_MARGIN << 8)));
    die[DIE_B].wait_lclk(3000);
    die[DIE_B].apb.write(R_HEALTH_STATUS, 32'h1);
    die[DIE_B].apb.write(REG_IRQ_STATUS, (32'(1) << IRQ_LINK_HEALTH) | (32'(1) << IRQ_MARGIN_DONE));
    die[DIE_B].apb.read(R_HEALTH_STATUS, st);
    if (st[0]) fail($sformatf("HEALTH_STATUS %h after the clear", st));
    read_counter(DIE_B, CNT_RETRAIN, retrains);
    die[DIE_B].afe_rx.eye_left[xb] = 1;
    die[DIE_B].apb.write(R_MARGIN_LANES0, 32'(1) << LANE_B);
    die[DIE_B].apb.write(R_MARGIN_CTRL, 32'h0000_8801);  // MARGIN_ACTIVE, module 0, 8 steps
    die[DIE_B].apb.write(R_MARGIN_CMD, 32'h1);
    wait_degraded(LANE_B, 100_000, "narrow eye");
    forever begin
      die[DIE_B].apb.read(R_MARGIN_STATUS, st);
      if (!st[0]) break;
      die[DIE_B].wait_lclk(100);
    end
    if (!st[1]) fail($sformatf("MARGIN_STATUS %h: sweep not DONE", st));
    die[DIE_B].apb.write(R_MARGIN_RES_SEL, reg_data_t'(LANE_B));
    die[DIE_B].apb.read(R_MARGIN_RES, st);
    if (!st[15] || int'(st[3:0]) != 1) fail($sformatf("lane 17 left summary %h, margin 1", st));
    expect_irq(DIE_B, IRQ_LINK_HEALTH, 1'b1, "LINK_HEALTH (narrow eye)");
    expect_irq(DIE_B, IRQ_MARGIN_DONE, 1'b1, "MARGIN_DONE");
    die[DIE_B].wait_lclk(20_000);
    read_counter(DIE_B, CNT_RETRAIN, retrains2);
    if (retrains2 != retrains) fail("a retrain without AUTO_RETRAIN");
    // 4. a data lane fails: the repair maps around lane 5 and around lane 16, which the first
    // retrain put in F (its own error rate is gone), onto spare 17 (its mark cleared)
    die[DIE_B].apb.write(R_HEALTH_STATUS, 32'h1);
    die[DIE_B].afe_rx.err_ppm[x5] = 50_000;
    die[DIE_B].apb.write(REG_LINK_CMD, 32'(1) << LINK_CMD_RETRAIN);
    wait_retrained(retrains, 60_000, "retrain asked by software");
    die[DIE_B].afe_rx.err_ppm[x5] = 0;
    repaired.push_back(DATA_LANE);
    repaired.push_back(LANE_A);
    expect_repair_map(repaired, "after the retrain with data lane 5 failing");
    stop_feed = 1'b1;
    wait_masters_idle(100_000);
    expect_no_link_down("link health");
    info($sformatf(
         "link_health_rfctl: %0d writes from A, %0d from B checked",
         writes_sent[DIE_A],
         writes_sent[DIE_B]
         ), 0);
  endtask

endclass
