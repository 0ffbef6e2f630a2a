// train_reversal_rfctl: reversed wiring in both directions of an RF-control pair (transmit lane a
// reaches receive lane 17 - a). MBINIT.REVERSAL finds more lanes passing the mirror than the
// identity, so both dies show TRAIN_STATUS.REVERSED = 1 and mirror their transmit map; the link
// comes up at full width without repair, 4 GT/s, F68, and random AXI4 writes in both directions
// pass the scoreboard.
class dnb_train_reversal_rfctl_test extends dnb_train_test_base;

  virtual function string name();
    return "train_reversal_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
    die[DIE_A].afe_rx.reversed[0] = 1'b1;
    die[DIE_B].afe_rx.reversed[0] = 1'b1;
    exp_reversed[DIE_A] = 1;
    exp_reversed[DIE_B] = 1;
  endtask

endclass
