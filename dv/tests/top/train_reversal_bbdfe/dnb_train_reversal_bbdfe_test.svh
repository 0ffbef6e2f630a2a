// train_reversal_bbdfe: reversed wiring per module on a Baseband-DFE pair: toward die A only module
// 1 is reversed, toward die B only module 0, with lane 20 of module 0 toward die B stuck at 0 after
// the mirror (receive numbering). Expected: die A REVERSED = 0b10, die B 0b01 (each die detects
// and mirrors per module), die B repairs lane 20 of module 0; full width, 8 GT/s, F256; then
// random AXI4 writes in both directions pass the scoreboard.
class dnb_train_reversal_bbdfe_test extends dnb_train_test_base;

  virtual function string name();
    return "train_reversal_bbdfe";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_BASEBAND_DFE, "two Baseband-DFE dies");
    die[DIE_A].afe_rx.reversed[1] = 1'b1;
    die[DIE_B].afe_rx.reversed[0] = 1'b1;
    die[DIE_B].afe_rx.stuck[die[DIE_B].afe_rx.data_lane(0, 20)] = die[DIE_B].afe_rx.STUCK_LOW;
    exp_reversed[DIE_A] = 2;
    exp_reversed[DIE_B] = 1;
    expect_repair(DIE_B, 0, 20);
  endtask

endclass
