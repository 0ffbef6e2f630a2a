// train_cmd_retrain_rfctl: a retrain requested by software. With random AXI4 writes running, die B
// gets LINK_CMD.RETRAIN. Chapter "Link training state machine" (ACTIVE) lists LINK_CMD.RETRAIN
// among the causes of RETRAIN: both dies go RETRAIN, DATATRAIN, LINKINIT and back to ACTIVE with
// the same rate, width and lane map; CNT_RETRAIN is 1 on both dies (one retrain, though the
// request reaches the LTSM and the adapter), and the scoreboard checks that no write is lost or
// duplicated.
class dnb_train_cmd_retrain_rfctl_test extends dnb_train_test_base;

  function new();
    num_writes = 200;
  endfunction

  virtual function string name();
    return "train_cmd_retrain_rfctl";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_RF_CONTROL, dnb_pkg::CFG_RF_CONTROL, "two RF-control dies");
  endtask

  virtual task stimulus();
    reg_data_t status;
    int n;
    longint deadline;
    die[DIE_A].wait_lclk(600);
    die[DIE_B].apb.write(REG_LINK_CMD, 32'd1 << LINK_CMD_RETRAIN);
    info("LINK_CMD.RETRAIN written on die B", 0);
    deadline = die[DIE_A].cycles() + 40_000;
    n = 0;
    while (n == 0) begin
      read_counter(die[DIE_B], CNT_RETRAIN, n);
      if (die[DIE_A].cycles() > deadline) fail("no retrain after LINK_CMD.RETRAIN");
    end
    do begin
      die[DIE_A].wait_lclk(50);
      die[DIE_B].apb.read(REG_LINK_STATUS, status);
      if (die[DIE_A].cycles() > deadline) fail("die B did not return to ACTIVE");
    end while (int'(status[LINK_STATUS_LTSM_LSB+:5]) != LTSM_ACTIVE);
  endtask

  virtual task check_after();
    int n;
    foreach (die[i]) check_link(die[i]);
    foreach (die[i]) begin
      read_counter(die[i], CNT_RETRAIN, n);
      if (n != 1) fail($sformatf("die %s: CNT_RETRAIN = %0d, expected 1", die[i].name, n));
    end
  endtask

endclass
