// train_retrain_repair_rfctl: a lane going bad in ACTIVE. With random AXI4 writes running in both
// directions, data lane 6 toward die B sticks at 0. Flits toward die B fail their CRC until the
// link retrains: RETRAIN, MBTRAIN.DATATRAIN at the current rate (lane 6 fails), MBTRAIN.REPAIR
// onto a spare, DATATRAIN, LINKINIT, ACTIVE, with the same rate and full width and die B showing
// LANE_REPAIR.M0 = 1, REPAIR_MAP_M0 lane 6. The scoreboard checks that no write is lost or
// duplicated across the retrain. The time from die B leaving ACTIVE to its return (polled over
// APB, so up to about 30 cycles late) is printed as "LATENCY retrain_repair cycles=N
// target=4000" (requirement: within 4,000 cycles with test-length timers) and the test fails
// when it is missed; CNT_RETRAIN counts at least one retrain on both dies.
class dnb_train_retrain_repair_rfctl_test extends dnb_train_test_base;

  localparam int TARGET = 4000;
  localparam int LANE = 6;

  function new();
    num_writes = 300;
  endfunction

  virtual function string name();
    return "train_retrain_repair_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
  endtask

  virtual task stimulus();
    reg_data_t status;
    longint t_fault;
    longint t_left;
    longint t_back;
    longint deadline;
    int state;
    die[DIE_A].wait_lclk(800);
    t_fault = die[DIE_A].cycles();
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, LANE)] = die[DIE_B].afe_rx.STUCK_LOW;
    info($sformatf("lane %0d toward die B stuck at 0 at cycle %0d", LANE, t_fault), 0);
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
    $display("LATENCY retrain_repair cycles=%0d target=%0d (lane fault to ACTIVE: %0d cycles)",
             t_back - t_left, TARGET, t_back - t_fault);
    if (t_back - t_left > TARGET) begin
      fail($sformatf("retrain took %0d cycles, target %0d", t_back - t_left, TARGET));
    end
    expect_repair(DIE_B, 0, LANE);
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
