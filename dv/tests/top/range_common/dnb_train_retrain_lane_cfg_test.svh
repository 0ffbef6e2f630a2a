// train_retrain_lane_cfg: a data lane going bad in ACTIVE, on a pair of equal dies of the
// configuration the testbench is built for (the test configurations of the parameter range).
// With random AXI4 writes running in both directions, data lane 6 of the last module toward die B
// sticks at 0. Flits toward die B fail their CRC until the link retrains: RETRAIN,
// MBTRAIN.DATATRAIN at the current rate (lane 6 fails), MBTRAIN.REPAIR, DATATRAIN, LINKINIT,
// ACTIVE at the same rate. The outcome follows the repair verdicts of chapter "Link training
// state machine" for the configuration:
// - with spare lanes (REPAIR): full width, die B LANE_REPAIR of that module 1, REPAIR_MAP lane 6;
//   the time from die B leaving ACTIVE to its return is printed as "LATENCY retrain_repair
//   cycles=N target=4000" and the test fails when it is longer (the requirement's retrain target);
// - without spares, the module's record is unrepairable (the region [0, 16) holds a failure and
//   Sc = 0); with other modules working the verdict is a module failover (section "Module
//   failover"): the largest power-of-two count of the other modules, lowest first, carries the
//   link at full width (two modules: module 0 alone) and "LATENCY retrain_failover cycles=N" is
//   printed; with one module the verdict is WIDTH (the width is the base width, half of 16 lanes
//   is at least a quarter of 16, the gearbox 2 is at most 8, the upper half [8, 16) is clean and
//   one failure is at most Lb / 4): half width (8 active lanes), nothing repaired, "LATENCY
//   retrain_degrade cycles=N" is printed.
// The scoreboard checks that no write is lost or duplicated across the retrain; CNT_RETRAIN
// counts at least one retrain on both dies; the link checks of dnb_train_test_base run again
// after the traffic.
class dnb_train_retrain_lane_cfg_test extends dnb_train_test_base;

  localparam int TARGET = 4000;
  localparam int LANE = 6;

  function new();
    num_writes = 300;
  endfunction

  virtual function string name();
    return "train_retrain_lane_cfg";
  endfunction

  virtual task inject();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
  endtask

  virtual task stimulus();
    reg_data_t status;
    longint t_fault;
    longint t_left;
    longint t_back;
    longint deadline;
    int state;
    int m;
    bit repair;
    m = die[DIE_B].cfg.num_modules - 1;
    repair = die[DIE_B].cfg.spares > 0;
    die[DIE_A].wait_lclk(800);
    t_fault = die[DIE_A].cycles();
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(m, LANE)] = die[DIE_B].afe_rx.STUCK_LOW;
    info($sformatf("module %0d lane %0d toward die B stuck at 0 at cycle %0d", m, LANE, t_fault),
         0);
    deadline = t_fault + 40_000;
    state = LTSM_ACTIVE;
    while (state == LTSM_ACTIVE) begin
      die[DIE_B].apb.read(REG_LINK_STATUS, status);
      state = int'(status[LINK_STATUS_LTSM_LSB+:5]);
      if (die[DIE_A].cycles() > deadline) fail("die B did not leave ACTIVE after the lane fault");
    end
    t_left = die[DIE_A].cycles();
    info($sformatf("die B left ACTIVE (state %0d) at cycle %0d", state, t_left), 0);
    while (state != LTSM_ACTIVE) begin
      die[DIE_B].apb.read(REG_LINK_STATUS, status);
      state = int'(status[LINK_STATUS_LTSM_LSB+:5]);
      if (state == LTSM_TRAINERROR) begin
        dump_status(die[DIE_B]);
        fail("die B entered TRAINERROR in the retrain");
      end
      if (!status[LINK_STATUS_LINK_UP]) fail("the link went down in the retrain");
      if (die[DIE_A].cycles() > deadline) fail("die B did not return to ACTIVE");
    end
    t_back = die[DIE_A].cycles();
    if (repair) begin
      $display("LATENCY retrain_repair cycles=%0d target=%0d (lane fault to ACTIVE: %0d cycles)",
               t_back - t_left, TARGET, t_back - t_fault);
      if (t_back - t_left > TARGET) begin
        fail($sformatf("retrain took %0d cycles, target %0d", t_back - t_left, TARGET));
      end
      expect_repair(DIE_B, m, LANE);
    end else if (die[DIE_B].cfg.num_modules > 1) begin
      int others;
      others = (m >= 4) ? 4 : ((m >= 2) ? 2 : 1);  // power-of-two count of modules 0..m-1
      $display("LATENCY retrain_failover cycles=%0d (lane fault to ACTIVE: %0d cycles)",
               t_back - t_left, t_back - t_fault);
      exp_module_mask = (1 << others) - 1;
    end else begin
      $display("LATENCY retrain_degrade cycles=%0d (lane fault to ACTIVE: %0d cycles)",
               t_back - t_left, t_back - t_fault);
      foreach (die[i]) exp_width[i] = WIDTH_HALF;
    end
  endtask

  virtual task check_after();
    int n;
    foreach (die[i]) check_link(die[i]);
    foreach (die[i]) begin
      read_counter(die[i], CNT_RETRAIN, n);
      if (n < 1) fail($sformatf("die %s: CNT_RETRAIN = %0d after the retrain", die[i].name, n));
    end
  endtask

endclass
