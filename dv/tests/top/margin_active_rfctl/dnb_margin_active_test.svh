// margin_active: margin sweeps in ACTIVE on the lanes that carry no data, under AXI4 write
// traffic (chapter "Logical PHY", "Margin engine"; chapter "Register map", "Margin region").
// Used by margin_active_rfctl (RF-control pair) and margin_active_bbdfe (Baseband-DFE pair).
//   1. Bring-up; die B sets MARGIN_CTRL.TX_PRBS of die A through the mailbox (remote access), so
//      die A's transmitter sends PAT_PRBS on its lanes without data. Each spare lane of the swept
//      module of die B's receiver gets a random eye (2 to 7 steps per direction, one direction
//      wider than the step limit), set in the channel model (knobs eye_*).
//   2. Writes from die A run without gaps against always-ready memories (the link limits the
//      rate); the W beats arriving at die B are counted over a window before the sweep.
//   3. Die B sweeps its spare lanes and one data lane (MARGIN_ACTIVE, module MODULE) while the
//      writes go on; the beats of the sweep's duration are counted the same way.
//   4. Checks: MARGIN_STATUS (DONE, REFUSED, not ABORTED), IRQ_STATUS.MARGIN_DONE, counter
//      MARGIN_SWEEP = 1; every spare's four summaries MEASURED with the margin within one step of
//      the eye (NO_EDGE and the step limit where the eye is wider), step counts 0 up to the
//      margin; the data lane's four summaries SKIPPED; no offset change on any data lane (channel
//      observation); no CRC error, replay or retrain; every write checked by the scoreboard; the
//      rate during the sweep within RATE_TOL_PCT of the rate before it (chapter "Logical PHY").
class dnb_margin_active_test extends dnb_regs_top_test_base;

  // Margin region (chapter "Register map")
  localparam reg_addr_t R_MARGIN_CTRL = 16'h0900;
  localparam reg_addr_t R_MARGIN_LANES0 = 16'h0904;
  localparam reg_addr_t R_MARGIN_CMD = 16'h0918;
  localparam reg_addr_t R_MARGIN_STATUS = 16'h091C;
  localparam reg_addr_t R_MARGIN_RES_SEL = 16'h0920;
  localparam reg_addr_t R_MARGIN_RES = 16'h0924;
  localparam int MCTRL_MODE_ACTIVE = 1 << 0;
  localparam int MCTRL_TX_PRBS = 1 << 1;
  localparam int MCTRL_MODULE_LSB = 2;
  localparam int MCTRL_PHASE_LSB = 8;
  localparam int MCTRL_VREF_LSB = 12;
  localparam int MCTRL_LIMIT_LSB = 16;
  localparam int MSTAT_BUSY = 0;
  localparam int MSTAT_DONE = 1;
  localparam int MSTAT_ABORTED = 2;
  localparam int MSTAT_REFUSED = 3;
  localparam int SUM_MEASURED = 15;
  localparam int SUM_NO_EDGE = 14;
  localparam int SUM_SKIPPED = 13;
  localparam int IRQ_MARGIN_DONE = 14;
  localparam int CNT_MARGIN_SWEEP = 28;
  localparam int STEPS = 8;  // PHASE_STEPS and VREF_STEPS of the sweep
  localparam int RATE_TOL_PCT = 5;  // chapter "Logical PHY", "Margin engine"

  int swept_module;
  int data_lane = 3;
  int spare_lanes[$];
  int eye[int][4];  // [lane][direction] in steps
  longint sweep_timeout = 400_000;

  function new();
  endfunction

  virtual function string name();
    return "margin_active";
  endfunction

  virtual task configure();
    super.configure();
    // Link-bound writes: no gaps at the manager, always-ready memories, no error responses
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = 32;
      mst[d].aw_gap_pct = 0;
      mst[d].w_gap_pct = 0;
      mst[d].bready_pct = 100;
      mem[d].awready_pct = 100;
      mem[d].wready_pct = 100;
      mem[d].b_lat_max = 4;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
    end
    swept_module = die[DIE_B].cfg.num_modules - 1;
    for (int s = 0; s < die[DIE_B].cfg.spares; s++) spare_lanes.push_back(die[DIE_B].cfg.lanes + s);
    // Random eyes of the spares of die B's swept module (receive side of direction A to B)
    foreach (spare_lanes[i]) begin
      int x;
      int wide;
      x = die[DIE_B].afe_rx.data_lane(swept_module, spare_lanes[i]);
      wide = int'($urandom_range(3, 0));
      for (int dir = 0; dir < 4; dir++) begin
        eye[spare_lanes[i]][dir] = (dir == wide) ? STEPS + 4 : int'($urandom_range(7, 2));
      end
      die[DIE_B].afe_rx.eye_left[x]  = eye[spare_lanes[i]][0];
      die[DIE_B].afe_rx.eye_right[x] = eye[spare_lanes[i]][1];
      die[DIE_B].afe_rx.eye_down[x]  = eye[spare_lanes[i]][2];
      die[DIE_B].afe_rx.eye_up[x]    = eye[spare_lanes[i]][3];
      info($sformatf(
           "spare lane %0d of module %0d: eye left %0d right %0d down %0d up %0d",
           spare_lanes[i],
           swept_module,
           eye[spare_lanes[i]][0],
           eye[spare_lanes[i]][1],
           eye[spare_lanes[i]][2],
           eye[spare_lanes[i]][3]
           ), 0);
    end
  endtask

  // Keep die A's manager fed with writes until stop is set.
  bit stop_feed = 1'b0;

  task feed();
    while (!stop_feed) begin
      if (mst[DIE_A].pending() < 24) writes(DIE_A, 8);
      die[DIE_A].wait_lclk(16);
    end
  endtask

  // W beats arriving at die B's memory per cycle over the next n cycles.
  task measure_rate(longint n, output real rate);
    longint b0;
    b0 = mem[DIE_B].w_beats;
    die[DIE_B].wait_lclk(int'(n));
    rate = real'(mem[DIE_B].w_beats - b0) / real'(n);
  endtask

  task read_result(int lane, int dir, int step, output reg_data_t v);
    die[DIE_B].apb.write(R_MARGIN_RES_SEL, reg_data_t'(lane | (dir << 8) | (step << 10)));
    die[DIE_B].apb.read(R_MARGIN_RES, v);
  endtask

  // The lane mask of the sweep in MARGIN_LANES0 - 2
  task write_mask(int lanes[$]);
    reg_data_t w[3];
    w = '{default: '0};
    foreach (lanes[i]) w[lanes[i]/32][lanes[i]%32] = 1'b1;
    for (int k = 0; k < 3; k++) die[DIE_B].apb.write(R_MARGIN_LANES0 + reg_addr_t'(4 * k), w[k]);
  endtask

  task check_lane(int lane, bit skipped);
    reg_data_t s;
    reg_data_t c;
    int margin;
    for (int dir = 0; dir < 4; dir++) begin
      read_result(lane, dir, 0, s);
      if (skipped) begin
        if (!s[SUM_SKIPPED] || s[SUM_MEASURED]) begin
          fail($sformatf("lane %0d direction %0d: summary %h, expected SKIPPED", lane, dir, s));
        end
        continue;
      end
      margin = int'(s[3:0]);
      if (!s[SUM_MEASURED] || s[SUM_SKIPPED]) begin
        fail($sformatf("lane %0d direction %0d: summary %h, expected MEASURED", lane, dir, s));
      end
      if (eye[lane][dir] >= STEPS) begin
        if (!s[SUM_NO_EDGE] || margin != STEPS) begin
          fail($sformatf(
               "lane %0d direction %0d: eye %0d wider than %0d steps, summary %h",
               lane,
               dir,
               eye[lane][dir],
               STEPS,
               s
               ));
        end
      end else
          if (margin < eye[lane][dir] - 1 || margin > eye[lane][dir] + 1 || s[SUM_NO_EDGE]) begin
        fail($sformatf(
             "lane %0d direction %0d: margin %0d, eye %0d (summary %h)",
             lane,
             dir,
             margin,
             eye[lane][dir],
             s
             ));
      end
      for (int step = 1; step <= margin; step++) begin
        read_result(lane, dir, step, c);
        if (c != 0)
          fail($sformatf(
               "lane %0d direction %0d step %0d: %0d errors, margin %0d", lane, dir, step, c, margin
               ));
      end
      info($sformatf(
           "lane %0d direction %0d: margin %0d (eye %0d)", lane, dir, margin, eye[lane][dir]), 0);
    end
  endtask

  virtual task body();
    reg_data_t st;
    reg_data_t ctrl;
    longint t0;
    longint sweep_cycles;
    longint crc_before[NUM_DIES];
    longint crc_after;
    longint sweeps;
    real rate_before;
    real rate_during;
    int lanes[$];
    int ofs_changes[int];  // per data lane of the swept module, before the sweep
    // 1. die A's idle-lane PRBS, set by die B through the mailbox
    expect_remote(DIE_B, 1'b1, R_MARGIN_CTRL, 32'h0000_8800 | MCTRL_TX_PRBS, MBOX_OK);
    foreach (die[d]) read_counter(d, CNT_CRC_ERR, crc_before[d]);
    // 2. rate before the sweep
    fork
      feed();
    join_none
    die[DIE_A].wait_lclk(3000);
    measure_rate(4000, rate_before);
    // 3. sweep of the spares and one data lane, under the same traffic
    lanes = spare_lanes;
    lanes.push_back(data_lane);
    // Offset changes so far (the offsets leave their power-up values at reset)
    for (int a = 0; a < die[DIE_B].cfg.lanes; a++) begin
      int x;
      x = die[DIE_B].afe_rx.data_lane(swept_module, a);
      ofs_changes[a] = die[DIE_B].afe_rx.eye_ofs_changes[x];
    end
    write_mask(lanes);
    ctrl = reg_data_t
        '(MCTRL_MODE_ACTIVE | (swept_module << MCTRL_MODULE_LSB) | (STEPS << MCTRL_PHASE_LSB) |
          (STEPS << MCTRL_VREF_LSB) | (0 << MCTRL_LIMIT_LSB));
    die[DIE_B].apb.write(R_MARGIN_CTRL, ctrl);
    die[DIE_B].apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_MARGIN_DONE);
    t0 = mem[DIE_B].w_beats;
    sweep_cycles = die[DIE_B].cycles();
    die[DIE_B].apb.write(R_MARGIN_CMD, 32'h1);
    forever begin
      die[DIE_B].wait_lclk(50);
      die[DIE_B].apb.read(R_MARGIN_STATUS, st);
      if (!st[MSTAT_BUSY]) break;
      if (die[DIE_B].cycles() - sweep_cycles > sweep_timeout) fail("sweep did not end");
    end
    sweep_cycles = die[DIE_B].cycles() - sweep_cycles;
    rate_during = real'(mem[DIE_B].w_beats - t0) / real'(sweep_cycles);
    stop_feed = 1'b1;
    wait_masters_idle(100_000);
    info($sformatf(
         "sweep of %0d lanes: %0d cycles; W beats per cycle %0.3f before, %0.3f during",
         lanes.size(),
         sweep_cycles,
         rate_before,
         rate_during
         ), 0);
    // 4. checks
    if (!st[MSTAT_DONE] || st[MSTAT_ABORTED] || !st[MSTAT_REFUSED]) begin
      fail($sformatf("MARGIN_STATUS %h: expected DONE and REFUSED (a data lane in the mask)", st));
    end
    expect_irq(DIE_B, IRQ_MARGIN_DONE, 1'b1, "MARGIN_DONE");
    read_counter(DIE_B, CNT_MARGIN_SWEEP, sweeps);
    if (sweeps != 1) fail($sformatf("counter MARGIN_SWEEP %0d, expected 1", sweeps));
    foreach (spare_lanes[i]) check_lane(spare_lanes[i], 1'b0);
    check_lane(data_lane, 1'b1);
    for (int a = 0; a < die[DIE_B].cfg.lanes; a++) begin
      int x;
      x = die[DIE_B].afe_rx.data_lane(swept_module, a);
      if (die[DIE_B].afe_rx.eye_ofs_changes[x] != ofs_changes[a]) begin
        fail($sformatf(
             "data lane %0d: receiver offsets changed %0d times during the sweep",
             a,
             die[DIE_B].afe_rx.eye_ofs_changes[x] - ofs_changes[a]
             ));
      end
    end
    foreach (die[d]) begin
      read_counter(d, CNT_CRC_ERR, crc_after);
      if (crc_after != crc_before[d]) begin
        fail($sformatf(
             "die %s: %0d CRC errors during the sweep", die[d].name, crc_after - crc_before[d]));
      end
    end
    if (rate_before <= 0.0) fail("no traffic before the sweep");
    if (rate_during < rate_before * (1.0 - RATE_TOL_PCT / 100.0) ||
        rate_during > rate_before * (1.0 + RATE_TOL_PCT / 100.0)) begin
      fail($sformatf(
           "traffic rate %0.3f during the sweep, %0.3f before (tolerance %0d %%)",
           rate_during,
           rate_before,
           RATE_TOL_PCT
           ));
    end
    expect_no_link_down("margin sweep in ACTIVE");
    info($sformatf(
         "margin_active: %0d writes from A, %0d from B checked",
         writes_sent[DIE_A],
         writes_sent[DIE_B]
         ), 0);
  endtask

endclass
