// retrain_align_loss: loss of alignment as a retrain cause, under traffic (chapter "Link training
// state machine", ACTIVE: align_done falling, a deskew FIFO over- or underflow, ERR_DESKEW, goes to
// RETRAIN; chapter "Logical PHY", deskew: a FIFO over- or underflow after alignment clears
// align_done), Baseband-DFE pair (two modules: module 0's strobe is also the read strobe of every
// deskew FIFO, so a strobe loss on module 1 alone under- or overflows its FIFOs). Both dies run
// random writes, reads and stream transfers in both directions (as retrain_traffic); NUM_EVENTS
// times, toward a random die, the channel model loses STROBE_LOSS (20, more than the 16-word FIFO)
// receive strobes of module 1 while its forwarded clock stays locked. Checks per event: the
// strobes were lost; the receiving die captures ERR_DESKEW as its first error; CNT_RETRAIN rises
// by exactly one on both dies (the receiving die retrains, the partner follows its RETRAIN_REQ)
// and IRQ_STATUS.RETRAIN is set on both; both adapters are ACTIVE again with the link up, never
// down; and across all events nothing is lost, duplicated, reordered or answered with an error
// (scoreboard: the link stays up through RETRAIN, so the model keeps it usable).
class dnb_retrain_align_loss_test extends dnb_retrain_traffic_test;

  localparam int STROBE_LOSS = 20;
  localparam int MODULE_LOST = 1;
  localparam int ERR_DESKEW_CODE = 'h38;
  localparam int ERR_CODE_BITS = 8;
  localparam int FERR_STATUS_MORE = 1;
  int num_events = 2;  // plusarg +NUM_EVENTS

  function new();
    super.new();
    void'($value$plusargs("NUM_EVENTS=%d", num_events));
  endfunction

  virtual function string name();
    return "retrain_align_loss";
  endfunction

  virtual task configure();
    super.configure();
    if (die[DIE_A].cfg.num_modules < 2) fail("this test needs dies of two modules");
  endtask

  // Lose STROBE_LOSS receive strobes of module 1 toward die r; check the retrain it causes.
  task align_loss(int r);
    reg_data_t retrains0[NUM_DIES];
    reg_data_t retrains[NUM_DIES];
    reg_data_t v;
    reg_data_t code;
    longint deadline;
    longint start;
    bit done;
    foreach (die[d]) begin
      read_counter(die[d], CNT_RETRAIN_INDEX, retrains0[d]);
      die[d].apb.write(REG_FERR_STATUS,
                       (32'(1'b1) << FERR_STATUS_VALID) | (32'(1'b1) << FERR_STATUS_MORE));
      die[d].apb.write(REG_IRQ_STATUS, 32'(1'b1) << IRQ_RETRAIN);
    end
    if (mst[DIE_A].pending() == 0 && mst[DIE_B].pending() == 0) begin
      fail("traffic ended before the strobe loss: the test no longer retrains under traffic");
    end
    start = die[DIE_A].cycles();
    die[r].afe_rx.rx_strobe_drop[MODULE_LOST] = STROBE_LOSS;
    info($sformatf(
         "toward die %s: %0d strobes of module %0d lost at cycle %0d",
         die[r].name,
         STROBE_LOSS,
         MODULE_LOST,
         start
         ), 0);
    deadline = start + 40_000;
    done = 1'b0;
    while (!done) begin
      done = 1'b1;
      foreach (die[d]) begin
        read_counter(die[d], CNT_RETRAIN_INDEX, retrains[d]);
        die[d].apb.read(REG_LINK_STATUS, v);
        if (!v[LINK_STATUS_LINK_UP])
          fail($sformatf("die %s: link down after the strobe loss", die[d].name));
        if (retrains[d] == retrains0[d] || int'(v[LINK_STATUS_LSM_LSB+:3]) != LSM_ACTIVE)
          done = 1'b0;
      end
      if (!done && die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) dump_status(die[d]);
        fail("no retrain back to ACTIVE on both dies after the strobe loss");
      end
      if (!done) repeat (cfg.poll_interval) @(posedge die[DIE_A].clk.pclk);
    end
    if (die[r].afe_rx.rx_strobes_dropped[MODULE_LOST] == 0 ||
        die[r].afe_rx.rx_strobe_drop[MODULE_LOST] != 0) begin
      fail("the channel model did not lose the strobes");
    end
    info(
        $sformatf(
        "retrain back to ACTIVE about %0d cycles after the strobe loss", die[DIE_A].cycles() - start
        ), 0);
    foreach (die[d]) begin
      if (retrains[d] != retrains0[d] + 1) begin
        fail($sformatf(
             "die %s: CNT_RETRAIN rose by %0d, expected 1", die[d].name, retrains[d] - retrains0[d]
             ));
      end
      die[d].apb.read(REG_IRQ_STATUS, v);
      if (!v[IRQ_RETRAIN]) fail($sformatf("die %s: IRQ_STATUS.RETRAIN not set", die[d].name));
      if (v[IRQ_LINK_DOWN]) fail($sformatf("die %s: IRQ_STATUS.LINK_DOWN set", die[d].name));
    end
    die[r].apb.read(REG_FERR_STATUS, v);
    die[r].apb.read(REG_FERR_CODE, code);
    if (!v[FERR_STATUS_VALID] || int'(code[ERR_CODE_BITS-1:0]) != ERR_DESKEW_CODE) begin
      dump_status(die[r]);
      fail($sformatf(
           "die %s: first error %s code 0x%02h after the strobe loss, expected 0x%02h",
           die[r].name,
           v[FERR_STATUS_VALID] ? "valid," : "not valid,",
           code[ERR_CODE_BITS-1:0],
           ERR_DESKEW_CODE
           ));
    end
  endtask

  virtual task body();
    int first;
    foreach (die[d]) begin
      for (int i = 0; i < num_txns; i++) mst[d].put(random_txn(d));
      for (int i = 0; i < num_stream; i++) src[d].put(random_stream(die[d], 20, 20));
    end
    feeding = 1'b1;
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        feed(dd);
      join_none
    end
    first = int'($urandom_range(1, 0));
    // Toward each die in turn, the first one chosen at random.
    for (int e = 0; e < num_events; e++) begin
      die[DIE_A].wait_lclk(int'($urandom_range(3000, 500)));
      align_loss((first + e) % NUM_DIES);
    end
    feeding = 1'b0;
    wait_masters_idle(longint'(num_txns) * 300 + 20_000);
    wait_streams_idle(longint'(num_stream) * 50 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
