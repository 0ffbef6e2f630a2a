// retrain_traffic: retrains under traffic (Baseband-DFE; retrain_traffic_rfctl runs it on
// RF-control). Both dies run random writes, reads and stream transfers in both directions (as
// mixed_both, without error responses from the memories); meanwhile the test requests NUM_RETRAINS
// retrains with LINK_CMD.RETRAIN, each on a random die at a random time, and waits for each to be
// counted in CNT_RETRAIN and for the adapter to be ACTIVE again. Until the last retrain is back in
// ACTIVE the test keeps at least FEED_TXNS requests and FEED_STREAM transfers queued on each die,
// so that every retrain happens under traffic whatever the link's speed. The link stays up through
// RETRAIN (chapter "Protocol layer", definition of link up), so the model keeps it usable: the
// scoreboard checks that nothing is lost, duplicated, reordered or answered with an error across
// the retrains, and that LINK_UP never reads 0. A retrain is no die reset: CNT_PARTNER_RESET
// (chapter "Link training state machine", "Partner reset") must read 0 on both dies at the end.
class dnb_retrain_traffic_test extends dnb_traffic_test_base;

  int num_txns = 400;  // AXI4 requests per direction, plusarg +NUM_TXNS
  int num_stream = 600;  // stream transfers per direction, plusarg +NUM_STREAM
  int num_retrains = 3;  // plusarg +NUM_RETRAINS
  localparam int FEED_TXNS = 32;  // requests kept queued per die while retraining
  localparam int FEED_STREAM = 32;  // stream transfers kept queued per die while retraining
  localparam int CNT_PARTNER_RESET_INDEX = 20;  // link counter of the register map
  protected bit feeding = 1'b0;

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
    void'($value$plusargs("NUM_RETRAINS=%d", num_retrains));
  endfunction

  virtual function string name();
    return "retrain_traffic";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 30;
      mst[d].ar_gap_pct = 30;
      mst[d].w_gap_pct = 10;
      mst[d].bready_pct = 90;
      mst[d].rready_pct = 90;
      mem[d].awready_pct = 90;
      mem[d].wready_pct = 90;
      mem[d].arready_pct = 90;
      mem[d].r_interleave = 1'b1;
      src[d].gap_pct = 50;
      src[d].gap_max = 6;
      sink[d].ready_pct = 90;
    end
  endtask

  // A random write or read of die d.
  protected function dnb_axi_txn random_txn(int d);
    dnb_axi_txn t;
    bit [AXI_ADDR_W-1:0] base;
    t = new();
    base = 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
    if ($urandom_range(1, 0) == 0) begin
      t.randomize_write(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, 7, 25);
    end else begin
      t.randomize_read(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, 7);
    end
    return t;
  endfunction

  // Keep die d's manager and stream source busy while feeding.
  protected task feed(int d);
    while (feeding) begin
      while (mst[d].pending() < FEED_TXNS) mst[d].put(random_txn(d));
      while (src[d].pending() < FEED_STREAM) src[d].put(random_stream(die[d], 20, 20));
      die[d].wait_lclk(8);
    end
  endtask

  virtual task body();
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
    info($sformatf(
         "%0d AXI4 requests and %0d stream transfers queued per direction", num_txns, num_stream),
         0);
    for (int r = 0; r < num_retrains; r++) begin
      die[DIE_A].wait_lclk(int'($urandom_range(3000, 500)));
      if (mst[DIE_A].pending() == 0 && mst[DIE_B].pending() == 0) begin
        fail($sformatf(
             "traffic ended before retrain %0d: the test no longer retrains under traffic", r));
      end
      retrain(die[$urandom_range(1, 0)]);
    end
    feeding = 1'b0;
    wait_masters_idle(longint'(num_txns) * 300 + 20_000);
    wait_streams_idle(longint'(num_stream) * 50 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
    foreach (die[d]) begin
      reg_data_t partner_resets;
      read_counter(die[d], CNT_PARTNER_RESET_INDEX, partner_resets);
      if (partner_resets != 0) begin
        fail($sformatf(
             "die %s: CNT_PARTNER_RESET %0d after %0d retrains, expected 0",
             die[d].name,
             partner_resets,
             num_retrains
             ));
      end
    end
  endtask

endclass
