// train_reversal_m4x16: module-level reversal on a pair of four 16-lane modules with 2 spares
// (test configuration dnb_tb_cfgs_pkg::cfg_m4x16): toward die A modules 1 and 3 are wired
// reversed, toward die B modules 0 and 2, with faults in reversed and straight modules at once
// (receive numbering, after the mirror): toward die B module 2 lane 4 stuck at 0 and module 3
// lane 13 stuck at 1, toward die A module 3 lane 10 noisy (30 % of its words). Expected (chapter
// "Logical PHY", lane map; chapter "Link training state machine", MBINIT.REVERSAL and repair):
// die A TRAIN_STATUS.REVERSED = 0b1010, die B 0b0101, each die detecting and each transmitter
// mirroring per module; the failed lanes repaired onto spares; full width, 8 GT/s, F256; lane
// skew as in the bring-up tests; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_reversal_m4x16_test extends dnb_train_test_base;

  virtual function string name();
    return "train_reversal_m4x16";
  endfunction

  virtual task inject();
    need_pair(dnb_tb_cfgs_pkg::cfg_m4x16(), dnb_tb_cfgs_pkg::cfg_m4x16(),
              "two dies of four 16-lane modules (dv/tb/tb_m4x16.f)");
    die[DIE_A].afe_rx.reversed[1] = 1'b1;
    die[DIE_A].afe_rx.reversed[3] = 1'b1;
    die[DIE_B].afe_rx.reversed[0] = 1'b1;
    die[DIE_B].afe_rx.reversed[2] = 1'b1;
    exp_reversed[DIE_A] = 4'b1010;
    exp_reversed[DIE_B] = 4'b0101;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(2, 4)] = die[DIE_B].afe_rx.STUCK_LOW;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(3, 13)] = die[DIE_B].afe_rx.STUCK_HIGH;
    die[DIE_A].afe_rx.err_ppm[die[DIE_A].afe_rx.data_lane(3, 10)] = 300_000;
    expect_repair(DIE_B, 2, 4);
    expect_repair(DIE_B, 3, 13);
    expect_repair(DIE_A, 3, 10);
  endtask

endclass
