// wr_random_both: random AXI4 writes in both directions at once on a Baseband-DFE pair trained with
// lane skew. Each die's manager agent issues NUM_WRITES writes (half with an ID of 0..7 so that
// same-ID order is exercised, half with any ID; INCR and WRAP bursts of 1 to 16 beats, narrow and
// full-width sizes, random and partial strobes, random AW and W gaps, W offered before or after
// its AW, random BREADY). Both memories apply random AWREADY and WREADY backpressure, answer B
// out of order across IDs after a random latency, and answer some writes with SLVERR, DECERR or
// (exclusive writes) EXOKAY, which must come back unchanged. Checks (scoreboard, fed by the
// reference model): every write arrives exactly once at the partner with its attributes, data,
// strobes and WUSER, in order, with a unique tag as AWID; every write gets exactly one B with
// its ID, per-ID order and the partner memory's BRESP and BUSER; nothing is left at the drain.
class dnb_wr_random_both_test extends dnb_traffic_test_base;

  int num_writes = 300;  // per direction, plusarg +NUM_WRITES

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return "wr_random_both";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != dnb_pkg::CFG_BASEBAND_DFE ||
        die[DIE_B].cfg != dnb_pkg::CFG_BASEBAND_DFE) begin
      fail("this test needs two Baseband-DFE dies");
    end
    super.configure();
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 20;
      mst[d].aw_gap_max = 6;
      mst[d].w_gap_pct = 15;
      mst[d].w_gap_max = 4;
      mst[d].w_lead_pct = 50;
      mst[d].bready_pct = 80;
      mem[d].awready_pct = 70;
      mem[d].wready_pct = 70;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 40;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 4;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
    end
  endtask

  virtual task body();
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h4_0000,
                          16, dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30,
                          ($urandom_range(1, 0) == 0) ? 7 : -1, 25);
        mst[d].put(t);
      end
    end
    info($sformatf("%0d writes queued per direction", num_writes), 0);
    wait_masters_idle(longint'(num_writes) * 200 + 20_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
