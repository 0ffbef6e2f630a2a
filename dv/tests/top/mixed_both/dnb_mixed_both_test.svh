// mixed_both: AXI4 writes, AXI4 reads and AXI4-Stream transfers mixed in both directions at once on
// a pair of equal dies trained with lane skew (Baseband-DFE; mixed_both_rfctl runs it on
// RF-control). Each die's manager agent issues NUM_TXNS requests, a random mix of writes and reads
// (INCR, WRAP and FIXED bursts of 1 to 16 beats, narrow sizes, partial strobes, IDs 0..7 for
// half of them, random gaps and response readiness), while its stream source sends NUM_STREAM
// transfers (random TDEST, TID, TUSER, TLAST, sparse TKEEP and TSTRB) with random gaps. Both
// memories apply random backpressure, answer out of order, interleave R beats across tags and
// return some SLVERR and DECERR; both stream sinks apply random TREADY backpressure. Checks
// (scoreboard, fed by the reference model): every write and read arrives once at the partner,
// every request gets one response in per-ID order with the partner's data and response codes,
// and every stream transfer arrives once, in order, unchanged.
class dnb_mixed_both_test extends dnb_traffic_test_base;

  int num_txns   = 300;  // AXI4 requests per direction, plusarg +NUM_TXNS
  int num_stream = 400;  // stream transfers per direction, plusarg +NUM_STREAM

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
  endfunction

  virtual function string name();
    return "mixed_both";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 20;
      mst[d].w_gap_pct = 10;
      mst[d].ar_gap_pct = 20;
      mst[d].w_lead_pct = 50;
      mst[d].bready_pct = 80;
      mst[d].rready_pct = 80;
      mem[d].awready_pct = 80;
      mem[d].wready_pct = 80;
      mem[d].arready_pct = 80;
      mem[d].b_lat_max = 30;
      mem[d].r_lat_max = 30;
      mem[d].r_gap_pct = 10;
      mem[d].r_interleave = 1'b1;
      mem[d].r_resp_per_beat = 1'b1;
      mem[d].slverr_pct = 3;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
      src[d].gap_pct = 30;
      src[d].gap_max = 4;
      sink[d].ready_pct = 75;
    end
  endtask

  virtual task body();
    foreach (die[d]) begin
      for (int i = 0; i < num_txns; i++) begin
        dnb_axi_txn t;
        bit [AXI_ADDR_W-1:0] base;
        t = new();
        base = 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
        if ($urandom_range(1, 0) == 0) begin
          t.randomize_write(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30,
                            ($urandom_range(1, 0) == 0) ? 7 : -1, 25);
        end else begin
          t.randomize_read(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30,
                           ($urandom_range(1, 0) == 0) ? 7 : -1);
        end
        mst[d].put(t);
      end
      for (int i = 0; i < num_stream; i++) src[d].put(random_stream(die[d], 20, 20));
    end
    info($sformatf(
         "%0d AXI4 requests and %0d stream transfers queued per direction", num_txns, num_stream),
         0);
    wait_masters_idle(longint'(num_txns) * 300 + 20_000);
    wait_streams_idle(longint'(num_stream) * 50 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
