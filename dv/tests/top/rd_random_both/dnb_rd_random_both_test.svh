// rd_random_both: random AXI4 reads in both directions at once on a pair of equal dies trained with
// lane skew (Baseband-DFE; rd_random_both_rfctl runs it on RF-control). Before the reads, each die
// writes random data to part of the address window so that reads return both written and never
// written bytes. Each die's manager agent then issues NUM_READS reads (half with an ID of 0..3 so
// that same-ID order is exercised, half with any ID; INCR, WRAP and FIXED bursts of 1 to 16 beats
// and some INCR bursts up to 64 beats, narrow and full-width sizes, random AR gaps, random RREADY).
// Both memories apply random ARREADY backpressure, answer reads out of order across tags after a
// random latency, interleave the beats of different tags on R, gap their R beats, and choose the
// response per beat (OKAY, SLVERR, DECERR; EXOKAY for exclusive reads). Checks (scoreboard, fed by
// the reference model): every read is issued once at the partner with its attributes and a unique
// tag as ARID; every read gets one R burst of ARLEN + 1 beats with RLAST on the last, in per-ID
// order, each beat with the RDATA, RRESP and RUSER the partner's memory returned; bursts do not
// interleave on the subordinate port; nothing is left at the drain.
class dnb_rd_random_both_test extends dnb_traffic_test_base;

  int num_reads  = 300;  // per direction, plusarg +NUM_READS
  int num_writes = 40;  // per direction, before the reads, plusarg +NUM_WRITES

  function new();
    void'($value$plusargs("NUM_READS=%d", num_reads));
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return "rd_random_both";
  endfunction

  // Address window of the traffic from die d (at the partner's memory).
  function bit [AXI_ADDR_W-1:0] window(int d);
    return 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    foreach (die[d]) begin
      mst[d].ar_gap_pct = 20;
      mst[d].ar_gap_max = 6;
      mst[d].rready_pct = 70;
      mst[d].bready_pct = 90;
      mem[d].arready_pct = 70;
      mem[d].r_lat_min = 0;
      mem[d].r_lat_max = 40;
      mem[d].r_gap_pct = 15;
      mem[d].r_gap_max = 3;
      mem[d].r_interleave = 1'b1;
      mem[d].r_resp_per_beat = 1'b1;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 3;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
    end
  endtask

  virtual task body();
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_write(die[d].cfg, window(d), 64'h1_0000, 16, dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
        mst[d].put(t);
      end
    end
    wait_masters_idle(longint'(num_writes) * 200 + 20_000);
    foreach (die[d]) begin
      for (int i = 0; i < num_reads; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_read(die[d].cfg, window(d), 64'h2_0000, ($urandom_range(9, 0) == 0) ? 64 : 16,
                         dnb_axi_txn::ALLOW_ALL, 30, ($urandom_range(1, 0) == 0) ? 3 : -1);
        mst[d].put(t);
      end
    end
    info($sformatf("%0d writes, then %0d reads queued per direction", num_writes, num_reads), 0);
    wait_masters_idle(longint'(num_reads) * 300 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
