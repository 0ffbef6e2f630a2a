// train_mixed_repair: lane repair in a mixed pair (Baseband-DFE die A against RF-control die B,
// negotiated as in train_mixed: 4 GT/s, one module, Lb = 16, Sc = min(4, 2) = 2, die A at quarter
// width on lanes [0, 18) of its 64-lane module, die B at full width, F68). Toward die A lane 5
// stuck at 0, toward die B lane 10 stuck at 1. Each region [0, 18) holds one failure, at most Sc,
// so each receiving die replaces its lane by a spare (LANE_REPAIR.M0 = 1, REPAIR_MAP_M0 entry 0 =
// the lane). The protocol widths differ and are converted (chapter "Protocol layer", section
// "Data-width conversion"): LINK_STATUS.WIDTH_MISMATCH = 0 on both dies and every AXI4 write is
// forwarded and converted as the reference model predicts (scoreboard).
class dnb_train_mixed_repair_test extends dnb_train_test_base;

  virtual function string name();
    return "train_mixed_repair";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_RF_CONTROL,
              "a Baseband-DFE die A and an RF-control die B");
    if (exp_rate != RATE_GT4 || exp_modules != 1 || expect_lanes() != 16 || exp_width[DIE_A] !=
        WIDTH_QUARTER || exp_width[DIE_B] != WIDTH_FULL || exp_format != FORMAT_F68) begin
      fail("the negotiation rules of the test disagree with the requirements' mixed pair");
    end
    die[DIE_A].afe_rx.stuck[die[DIE_A].afe_rx.data_lane(0, 5)]  = die[DIE_A].afe_rx.STUCK_LOW;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 10)] = die[DIE_B].afe_rx.STUCK_HIGH;
    expect_repair(DIE_A, 0, 5);
    expect_repair(DIE_B, 0, 10);
  endtask

  virtual task body();
    foreach (die[i]) begin
      expect_field(die[i], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
    end
    super.body();
  endtask

endclass
