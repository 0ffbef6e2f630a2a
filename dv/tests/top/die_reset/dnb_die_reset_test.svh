// die_reset: reset of one whole die under traffic in both directions, RF-control pair (chapter
// "Clocks, resets and crossings", "Reset of one domain alone": with l_rst_n the link goes down,
// the registers return to their reset values with LINK_EN = 0, and the partner sees its PHY leave
// ACTIVE and goes to LINKERROR, answering its own outstanding requests; chapter "Protocol layer",
// "Link loss and epochs"; chapter "Link training state machine", "Partner reset": the reset die
// sends the reset notice and the partner takes the link down within PARTNER_RESET_BOUND
// link-clock cycles). Both dies run random writes, reads and stream transfers; at a random
// time the test asserts all four resets of a random die R (l_rst_n, a_rst_n, p_rst_n and
// sb_rst_n) for RESET_HOLD_NS and releases them together. R's own outstanding requests are
// forgotten with its ports (its agents drop them); every outstanding request of the partner P is
// at risk and must get exactly one response (the real one or SLVERR) in per-ID order
// (scoreboard). Checks: P's interrupt output rises within PARTNER_RESET_BOUND link-clock cycles
// of the release (the figure is printed) with IRQ_STATUS.LINK_DOWN set; CNT_PARTNER_RESET of P
// rose by exactly 1; P answered at least one request with SLVERR, and
// CNT_LINKDOWN_SLVERR of P rose by exactly the number of P's writes answered SLVERR plus its read
// bursts with SLVERR beats (the memories answer no SLVERR here, so every one is the link's);
// R reads its registers' reset values (LINK_CTRL 0, link down) and is programmed again (VERSION,
// interrupts, LINK_EN); both dies train again; then NUM_AFTER requests and transfers per direction
// complete exactly as the model predicts. Front end (chapter "Integration", "Front end and
// channel"): R's transmit PLL model was reset once and so restarted at 2 GT/s; after the training
// both dies' PLLs are locked at the pair's best common rate, R's reached through a relock
// requested after the reset when that rate is above 2 GT/s (the end checks of every test add
// that no PLL was locked at a rate other than afe_rate).
class dnb_die_reset_test extends dnb_traffic_test_base;

  localparam int RESET_HOLD_NS = 400;  // at least 4 cycles of the slowest clock (pclk, 10 ns)
  // Chapter "Link training state machine", "Partner reset": from the release of the partner's
  // resets to the interrupt of the link going down, in link-clock cycles.
  localparam int PARTNER_RESET_BOUND = 300;
  localparam int CNT_PARTNER_RESET_INDEX = 20;
  int num_txns  = 300;  // AXI4 requests per direction before the reset, plusarg +NUM_TXNS
  int num_after = 100;  // AXI4 requests and stream transfers after it, plusarg +NUM_AFTER

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_AFTER=%d", num_after));
  endfunction

  virtual function string name();
    return "die_reset";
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
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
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

  // Assert every reset of die r, release them together after RESET_HOLD_NS.
  task reset_die(int r);
    for (int dom = 0; dom < die[r].clk.NUM_DOMAINS; dom++) die[r].clk.set_reset(dom, 1'b0);
    #(RESET_HOLD_NS * 1000);
    for (int dom = 0; dom < die[r].clk.NUM_DOMAINS; dom++) die[r].clk.set_reset(dom, 1'b1);
  endtask

  // The transmit PLL models after the retraining that follows the reset of die r.
  function void check_pll_after_reset(int r, int pll_resets0, int relocks0);
    if (die[r].afe_tx.pll_resets - pll_resets0 != 1) begin
      fail($sformatf(
           "die %s: the transmit PLL took %0d link resets, expected 1",
           die[r].name,
           die[r].afe_tx.pll_resets - pll_resets0
           ));
    end
    foreach (die[i]) begin
      if (int'(die[i].afe_tx.pll_rate) != expect_rate() || !die[i].afe_tx.pll_locked) begin
        fail($sformatf(
             "die %s: transmit PLL at rate %0d, locked %0d after the retraining; expected rate %0d",
             die[i].name,
             die[i].afe_tx.pll_rate,
             die[i].afe_tx.pll_locked,
             expect_rate()
             ));
      end
    end
    if (expect_rate() != RATE_GT2 && die[r].afe_tx.relock_requests == relocks0) begin
      fail($sformatf(
           "die %s: rate %0d reached after the reset without a relock", die[r].name, expect_rate()
           ));
    end
    info($sformatf(
         "die %s: transmit PLL reset, %0d relock requests since, locked at rate %0d",
         die[r].name,
         die[r].afe_tx.relock_requests - relocks0,
         die[r].afe_tx.pll_rate
         ), 0);
  endfunction

  virtual task body();
    int r;
    int p;
    reg_data_t v;
    reg_data_t slverr0;
    reg_data_t slverr1;
    reg_data_t preset0;
    reg_data_t preset1;
    longint released;
    longint seen;
    longint wr_slverr0;
    longint rd_failed0;
    longint answered;
    longint deadline;
    int pll_resets0;
    int relocks0;
    foreach (die[d]) queue_traffic(d, num_txns, num_txns);
    info($sformatf("%0d AXI4 requests and stream transfers queued per direction", num_txns), 0);
    die[DIE_A].wait_lclk(int'($urandom_range(3000, 1000)));
    r = int'($urandom_range(1, 0));
    p = 1 - r;
    if (mst[r].pending() == 0 || mst[p].pending() == 0) fail("traffic ended before the reset");
    // P's interrupt output shows LINK_DOWN alone until the measurement is done.
    die[p].apb.write(REG_IRQ_ENABLE, 32'd1 << IRQ_LINK_DOWN);
    die[p].apb.write(REG_IRQ_STATUS, (32'd1 << IRQ_CAUSES) - 1);
    read_counter(die[p], CNT_LINKDOWN_SLVERR_INDEX, slverr0);
    read_counter(die[p], CNT_PARTNER_RESET_INDEX, preset0);
    if (die[p].apb_vif.irq !== 1'b0)
      fail($sformatf("die %s: interrupt pending before the reset", die[p].name));
    wr_slverr0 = sb.slverr[p];
    rd_failed0 = sb.reads.slverr_reads[p];
    pll_resets0 = die[r].afe_tx.pll_resets;
    relocks0 = die[r].afe_tx.relock_requests;
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    // At a falling aclk edge of die r, so that no handshake of that die is in progress.
    @(negedge die[r].clk.aclk);
    model.link_lost();
    sb.port_reset(r);
    info($sformatf(
         "die %s: reset of every domain at cycle %0d with %0d and %0d requests pending on %s and %s"
             ,
         die[r].name,
         die[DIE_A].cycles(),
         mst[r].pending(),
         mst[p].pending(),
         die[r].name,
         die[p].name
         ), 0);
    reset_die(r);
    // The partner's interrupt (LINK_DOWN) within the bound of the partner reset rule.
    released = die[p].cycles();
    while (die[p].apb_vif.irq !== 1'b1 && die[p].cycles() < released + 40_000) die[p].wait_lclk(1);
    seen = die[p].cycles();
    info($sformatf(
         "die %s: interrupt %0d link-clock cycles after the release of die %s (bound %0d)",
         die[p].name,
         seen - released,
         die[r].name,
         PARTNER_RESET_BOUND
         ), 0);
    if (die[p].apb_vif.irq !== 1'b1) begin
      dump_status(die[p]);
      fail($sformatf("die %s: no interrupt after the partner's reset", die[p].name));
    end
    if (seen - released > PARTNER_RESET_BOUND) begin
      fail($sformatf(
           "die %s: link down %0d cycles after the partner's reset, bound %0d",
           die[p].name,
           seen - released,
           PARTNER_RESET_BOUND
           ));
    end
    die[p].apb.write(
        REG_IRQ_ENABLE,
        (32'd1 << IRQ_LINK_UP) | (32'd1 << IRQ_LINK_DOWN) | (32'd1 << IRQ_TRAIN_ERROR));
    // The registers of die r are at their reset values: LINK_EN = 0, link down.
    die[r].wait_lclk(100);
    die[r].apb.read(REG_LINK_CTRL, v);
    if (v != '0)
      fail($sformatf("die %s: LINK_CTRL 0x%08h after the reset, expected 0", die[r].name, v));
    die[r].apb.read(REG_LINK_STATUS, v);
    if (v[LINK_STATUS_LINK_UP]) fail($sformatf("die %s: LINK_UP after the reset", die[r].name));
    // The partner sees the link go down.
    deadline = die[DIE_A].cycles() + 40_000;
    forever begin
      die[p].apb.read(REG_IRQ_STATUS, v);
      if (v[IRQ_LINK_DOWN]) break;
      if (die[DIE_A].cycles() > deadline) begin
        dump_status(die[p]);
        fail($sformatf("die %s: no LINK_DOWN after the partner's reset", die[p].name));
      end
      die[DIE_A].wait_lclk(50);
    end
    info($sformatf("die %s: LINK_DOWN at cycle %0d", die[p].name, die[DIE_A].cycles()), 0);
    read_counter(die[p], CNT_PARTNER_RESET_INDEX, preset1);
    if (preset1 - preset0 != 1) begin
      fail($sformatf(
           "die %s: CNT_PARTNER_RESET rose by %0d, expected 1", die[p].name, preset1 - preset0));
    end
    program_die(die[r]);
    enable_link(die[r]);
    // The partner's requests all complete (SLVERR at the latest when it sees the link down).
    wait_masters_idle(longint'(num_txns) * 300 + 40_000);
    wait_streams_idle(longint'(num_txns) * 50 + 40_000);
    foreach (die[i]) wait_link_status(die[i], 1'b1, cfg.link_up_timeout);
    check_pll_after_reset(r, pll_resets0, relocks0);
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    read_counter(die[p], CNT_LINKDOWN_SLVERR_INDEX, slverr1);
    answered = (sb.slverr[p] - wr_slverr0) + (sb.reads.slverr_reads[p] - rd_failed0);
    info($sformatf(
         "die %s: %0d requests answered SLVERR, CNT_LINKDOWN_SLVERR +%0d; link up again at %0d",
         die[p].name,
         answered,
         slverr1 - slverr0,
         die[DIE_A].cycles()
         ), 0);
    if (answered == 0) fail($sformatf("die %s: no request answered SLVERR", die[p].name));
    if (longint'(slverr1 - slverr0) != answered) begin
      fail($sformatf(
           "die %s: CNT_LINKDOWN_SLVERR rose by %0d, %0d requests were answered SLVERR",
           die[p].name,
           slverr1 - slverr0,
           answered
           ));
    end
    foreach (die[d]) queue_traffic(d, num_after, num_after);
    wait_masters_idle(longint'(num_after) * 300 + 20_000);
    wait_streams_idle(longint'(num_after) * 50 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
