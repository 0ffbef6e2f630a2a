// aclk_reset_traffic: reset of one die's aclk domain under traffic (Baseband-DFE;
// aclk_reset_traffic_rfctl runs it on RF-control). Both dies run random writes, reads and stream
// transfers in both directions; at a random time the test pulses a_rst_n of a random die R for 20
// aclk cycles. An aclk reset alone takes the link down (chapter "Protocol layer", E8; chapter
// "Clocks, resets and crossings"): R's own outstanding requests are forgotten with its port (no
// response is expected for them; its agents drop them), the partner's outstanding requests are at
// risk and must each get exactly one response (SLVERR or the real one) in per-ID order, stream
// transfers in flight may be lost but never duplicated or reordered. The link must train again by
// itself (LINK_EN stays 1); then NUM_AFTER requests and transfers per direction must complete
// exactly as the model predicts.
class dnb_aclk_reset_traffic_test extends dnb_traffic_test_base;

  int num_txns  = 300;  // AXI4 requests per direction before the reset, plusarg +NUM_TXNS
  int num_after = 100;  // AXI4 requests and stream transfers after it, plusarg +NUM_AFTER

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_AFTER=%d", num_after));
  endfunction

  virtual function string name();
    return "aclk_reset_traffic";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    foreach (die[d]) begin
      mst[d].allow_reset = 1'b1;
      mem[d].allow_reset = 1'b1;
      src[d].allow_reset = 1'b1;
      mst[d].aw_gap_pct = 20;
      mst[d].ar_gap_pct = 20;
      mem[d].r_interleave = 1'b1;
      src[d].gap_pct = 40;
      sink[d].ready_pct = 90;
    end
  endtask

  protected function void queue_traffic(int d, int n, int n_stream);
    for (int i = 0; i < n; i++) begin
      dnb_axi_txn t;
      bit [AXI_ADDR_W-1:0] base;
      t = new();
      base = 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
      if ($urandom_range(1, 0) == 0) begin
        t.randomize_write(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, 7, 25);
      end else begin
        t.randomize_read(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, 7);
      end
      mst[d].put(t);
    end
    for (int i = 0; i < n_stream; i++) src[d].put(random_stream(die[d], 20, 20));
  endfunction

  virtual task body();
    int r;
    int hold_ps;
    foreach (die[d]) queue_traffic(d, num_txns, num_txns);
    info($sformatf("%0d AXI4 requests and stream transfers queued per direction", num_txns), 0);
    // Within the first 1,500 cycles: on Baseband-DFE the queued traffic drains in about 2,500.
    die[DIE_A].wait_lclk(int'($urandom_range(1500, 500)));
    r = int'($urandom_range(1, 0));
    if (mst[r].pending() == 0) fail("traffic ended before the reset");
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    // At a falling aclk edge of die r, so that no handshake of that die is in progress.
    @(negedge die[r].clk.aclk);
    model.link_lost();
    sb.port_reset(r);
    hold_ps = 20 * die[r].clk.period_ps[die[r].clk.DOM_ACLK];
    info($sformatf(
         "die %s: aclk reset at cycle %0d with %0d requests pending",
         die[r].name,
         die[DIE_A].cycles(),
         mst[r].pending()
         ), 0);
    die[r].clk.pulse_reset(die[r].clk.DOM_ACLK, hold_ps);
    // The partner's requests all complete (SLVERR at the latest when it sees the link down).
    wait_masters_idle(longint'(num_txns) * 300 + 20_000);
    wait_streams_idle(longint'(num_txns) * 50 + 20_000);
    foreach (die[i]) wait_link_status(die[i], 1'b1, cfg.link_up_timeout);
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    info($sformatf(
         "link up again at cycle %0d; %0d requests of die %s dropped with the reset",
         die[DIE_A].cycles(),
         mst[r].abandoned,
         die[r].name
         ), 0);
    foreach (die[d]) queue_traffic(d, num_after, num_after);
    wait_masters_idle(longint'(num_after) * 300 + 20_000);
    wait_streams_idle(longint'(num_after) * 50 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
