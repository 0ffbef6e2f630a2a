// train_mixed_degrade: a failure beyond the spares in a mixed pair (Baseband-DFE die A against
// RF-control die B, as train_mixed: 4 GT/s, Lb = 16, Sc = 2, die A at quarter width, which is its
// base width). Toward die A lanes 2, 7 and 11 flip a bit in 30 % of their words while die B's
// transmit PLL runs at 4 GT/s (clean at 2 GT/s). In MBTRAIN.DATATRAIN the region [0, 18) holds 3
// failures, more than Sc, and no narrower width is eligible (rule 4: Lb / 2 = 8 is below
// max(64, 16) / 4 = 16), so the verdict is SPEED: MBTRAIN.SPEEDDEGRADE to 2 GT/s, where the lanes
// are clean and the failures seen only at speed are forgotten. Expected: 2 GT/s, die A quarter
// width, die B full width, nothing repaired, two relocks per die, F68, WIDTH_MISMATCH 0 on both
// dies (the widths are converted, chapter "Protocol layer", section "Data-width conversion") and
// every AXI4 write forwarded and converted as the reference model predicts.
class dnb_train_mixed_degrade_test extends dnb_train_test_base;

  virtual function string name();
    return "train_mixed_degrade";
  endfunction

  virtual task inject();
    int lanes[3] = '{2, 7, 11};
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_RF_CONTROL,
              "a Baseband-DFE die A and an RF-control die B");
    if (exp_rate != RATE_GT4 || exp_width[DIE_A] != WIDTH_QUARTER ||
        exp_width[DIE_B] != WIDTH_FULL) begin
      fail("the negotiation rules of the test disagree with the requirements' mixed pair");
    end
    foreach (lanes[i]) begin
      die[DIE_A].afe_rx.fast_err_ppm[die[DIE_A].afe_rx.data_lane(0, lanes[i])] = 300_000;
    end
    die[DIE_A].afe_rx.fast_err_rate = RATE_GT4;
    exp_rate = RATE_GT2;
    foreach (die[i]) exp_relocks_min[i] = 2;
  endtask

  virtual task body();
    foreach (die[i]) begin
      expect_field(die[i], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
    end
    super.body();
  endtask

endclass
