// failover_m4x16: four modules to two to one, with a lane repair in a surviving module, on a pair
// of four 16-lane modules with 2 spares each (test configuration dnb_tb_cfgs_pkg::cfg_m4x16),
// under AXI4 writes, reads and stream transfers in both directions (chapter "Link training state
// machine", section "Module failover"). In order:
// 1. the forwarded clock of module 1 toward die B stops and lane 5 of module 2 toward die B
//    sticks at 0: the retrain fails module 1 over; of the working modules 0, 2 and 3 the two
//    lowest carry the link (mask 0x5: a subset with a gap, module 3 idle, not failed), module 2
//    with lane 5 on a spare (die B LANE_REPAIR.M2 = 1, REPAIR_MAP_M2 lane 5); reasons of module 1:
//    CLOCK on die B, VALID found by the partner (0xA) on die A;
// 2. three lanes each of modules 0 and 3 toward die A stick at 0 (more than the 2 spares): the
//    replay escalation retrains the link, every negotiated module is tried again, modules 0 and 3
//    (lanes, die A) and 1 (clock, die B) are unrepairable and module 2 alone carries the link
//    (mask 0x4, gearbox 4), still with lane 5 repaired; reasons of modules 0 and 3: LANES on
//    die A, 0x9 on die B; module 1 again CLOCK on die B and 0xA on die A.
// After each step both dies are ACTIVE with the link never down, and the failover registers,
// CNT_MODULE_FAILOVER and IRQ_STATUS.MODULE_FAILOVER are checked as in failover_bbdfe; the
// scoreboard checks every byte across the failovers and on the one-module link.
class dnb_failover_m4x16_test extends dnb_failover_bbdfe_test;

  virtual function string name();
    return "failover_m4x16";
  endfunction

  virtual function void check_cfg();
    if (die[DIE_A].cfg != dnb_tb_cfgs_pkg::cfg_m4x16()) begin
      fail("this test needs two dies of four 16-lane modules (dv/tb/tb_m4x16.f)");
    end
  endfunction

  // Die B's repair of module 2 lane 5.
  task check_repair_m2();
    reg_data_t v;
    die[DIE_B].apb.read(REG_LANE_REPAIR, v);
    if (int'(v[16+:3]) != 1) fail($sformatf("die B: LANE_REPAIR.M2 = %0d, expected 1", v[16+:3]));
    die[DIE_B].apb.read(REG_REPAIR_MAP_M0 + reg_addr_t'(8), v);
    if (!v[7] || int'(v[6:0]) != 5) begin
      fail($sformatf("die B: REPAIR_MAP_M2 0x%08h, expected lane 5 in entry 0", v));
    end
  endtask

  virtual task steps();
    int lanes[$] = '{1, 6, 12};
    check_modules('hF, 0, 1'b0, "before the faults");
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 500)));
    // 1. Four to two, with a lane repair in module 2.
    die[DIE_B].afe_rx.fwd_lock_drop[1] = 1'b1;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(2, 5)] = die[DIE_B].afe_rx.STUCK_LOW;
    info(
        $sformatf(
        "toward die B: module 1 clock lost, module 2 lane 5 stuck at cycle %0d", die[DIE_A].cycles()
        ), 0);
    exp_reason[DIE_B][1] = REASON_CLOCK;
    exp_reason[DIE_A][1] = REASON_PARTNER | REASON_VALID;
    wait_failover(1, 'h5, 'h2, "four to two");
    check_repair_m2();
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 1000)));
    // 2. Two to one.
    stick_lanes(DIE_A, 0, lanes, 1'b1);
    stick_lanes(DIE_A, 3, lanes, 1'b1);
    info($sformatf(
         "toward die A: three lanes each of modules 0 and 3 stuck at cycle %0d", die[DIE_A].cycles()
         ), 0);
    exp_reason[DIE_A][0] = REASON_LANES;
    exp_reason[DIE_A][3] = REASON_LANES;
    exp_reason[DIE_B][0] = REASON_PARTNER | REASON_LANES;
    exp_reason[DIE_B][3] = REASON_PARTNER | REASON_LANES;
    wait_failover(2, 'h4, 'hB, "two to one");
    check_repair_m2();
  endtask

endclass
