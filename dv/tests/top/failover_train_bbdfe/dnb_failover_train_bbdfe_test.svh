// failover_train_bbdfe: module failover during training on a Baseband-DFE pair (chapter "Link
// training state machine", section "Module failover"). Toward die B lanes 2, 9, 17, 25 and 30 of
// module 0 stick at 0 (5 failures, 4 spares) and lane 50 of module 1. In MBINIT.REPAIRMB module
// 0's record has verdict WIDTH (unrepairable at full width) and module 1's REPAIR, so module 1 is
// a working module left: the verdict is FAILOVER instead of half width. The link trains on module
// 1 alone (LINK_PARAMS.MODULE_MASK 0x2, the striping over a subset that does not start at module
// 0, read strobe of module 1) at full width and 8 GT/s, F256, with die B's module 1 lane 50 on a
// spare (LANE_REPAIR.M1 = 1, REPAIR_MAP_M1 lane 50). After the traffic: FAILOVER_STATUS active
// 0x2, failed 0x1, negotiated 0x3 on both dies; FAILOVER_REASON.M0 LANES on die B and LANES found
// by the partner (0x9) on die A; CNT_MODULE_FAILOVER 1 and IRQ_STATUS.MODULE_FAILOVER set on both.
// Random AXI4 writes in both directions pass the scoreboard.
class dnb_failover_train_bbdfe_test extends dnb_train_test_base;

  localparam reg_addr_t REG_FAILOVER_STATUS = 16'h0A00;
  localparam reg_addr_t REG_FAILOVER_REASON = 16'h0A04;
  localparam int CNT_MODULE_FAILOVER = 24;
  localparam int IRQ_MODULE_FAILOVER = 15;

  virtual function string name();
    return "failover_train_bbdfe";
  endfunction

  virtual task inject();
    int lanes[5] = '{2, 9, 17, 25, 30};
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    foreach (lanes[i]) begin
      die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, lanes[i])] =
          die[DIE_B].afe_rx.STUCK_LOW;
    end
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(1, 50)] = die[DIE_B].afe_rx.STUCK_LOW;
    exp_module_mask = 'h2;
    expect_repair(DIE_B, 1, 50);
  endtask

  virtual task check_after();
    reg_data_t v;
    int n;
    int exp_reason[NUM_DIES] = '{'h9, 'h1};  // module 0: die A partner LANES, die B LANES
    foreach (die[d]) begin
      die[d].apb.read(REG_FAILOVER_STATUS, v);
      if (v[11:0] != 12'h312) begin
        fail($sformatf("die %s: FAILOVER_STATUS 0x%03h, expected 0x312", die[d].name, v));
      end
      die[d].apb.read(REG_FAILOVER_REASON, v);
      if (int'(v[3:0]) != exp_reason[d] || v[7:4] != 4'h0) begin
        fail(
            $sformatf(
            "die %s: FAILOVER_REASON 0x%04h, expected M0 0x%0h, M1 0", die[d].name, v, exp_reason[d]
            ));
      end
      read_counter(die[d], CNT_MODULE_FAILOVER, n);
      if (n != 1) fail($sformatf("die %s: CNT_MODULE_FAILOVER %0d, expected 1", die[d].name, n));
      die[d].apb.read(REG_IRQ_STATUS, v);
      if (!v[IRQ_MODULE_FAILOVER]) begin
        fail($sformatf("die %s: IRQ_STATUS.MODULE_FAILOVER not set", die[d].name));
      end
    end
    info("failover registers, counter and interrupt as expected", 0);
  endtask

endclass
