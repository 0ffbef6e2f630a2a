// wconv_wr_rd: random AXI4 writes and reads in both directions at once on the mixed pair of
// dv/tb/tb_mixed.f, a Baseband-DFE die A (1024-bit AXI) against an RF-control die B (256-bit AXI),
// whose data widths are converted on die A (chapter "Protocol layer", section "Data-width
// conversion"). Each die first writes random data to part of its window, then issues NUM_TXNS
// random writes and reads mixed: INCR, WRAP and FIXED bursts of every size up to its width (half
// of them narrower than its width), partial strobes on a third of the beats, IDs of 0..3 on half
// of the requests (same-ID order) and any ID on the rest, exclusive accesses; random AW, W and AR
// gaps and BREADY and RREADY backpressure on the requesters, random AWREADY, WREADY and ARREADY,
// out-of-order and interleaved responses with random latency, and OKAY, SLVERR and DECERR (EXOKAY
// for exclusive accesses) per write and per read beat from both memories.
// Checks (scoreboard, fed by the reference model): every request of die A reaches die B's manager
// port as the pieces the section gives (INCR one INCR burst of 32-byte beats, WRAP one WRAP burst
// or two INCR bursts, FIXED one INCR burst per beat, narrow requests unchanged), W beats compacted
// with their strobes; every request of die B reaches die A's manager port unchanged, its W beats
// placed by address; each original gets exactly one B (the worst BRESP of its pieces) or one R
// burst of ARLEN + 1 beats (packed or compacted, RRESP the worst of the bytes' beats), in per-ID
// order. The test also requires: no request answered locally (the pair is convertible), both dies'
// LINK_STATUS.WIDTH_MISMATCH 0, every class of conversion drawn at least once (split INCR, WRAP
// kept, WRAP as two INCR, split FIXED, narrow unsplit) and some SLVERR and DECERR responses seen.
class dnb_wconv_wr_rd_test extends dnb_traffic_test_base;

  localparam int KIND_NARROW = 0;  // within the partner's width: unsplit
  localparam int KIND_INCR = 1;
  localparam int KIND_WRAP_KEPT = 2;
  localparam int KIND_WRAP_TWO = 3;
  localparam int KIND_FIXED = 4;
  localparam int NUM_KINDS = 5;

  int num_txns = 400;  // requests per die, plusarg +NUM_TXNS
  int num_prefill = 30;  // writes per die before the mix, plusarg +NUM_PREFILL
  int kinds[NUM_KINDS] = '{default: 0};
  string kind_name[NUM_KINDS] = '{
      "narrow",
      "INCR split",
      "WRAP kept",
      "WRAP as two INCR",
      "FIXED split"
  };

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_PREFILL=%d", num_prefill));
  endfunction

  virtual function string name();
    return "wconv_wr_rd";
  endfunction

  function bit [AXI_ADDR_W-1:0] window(int d);
    return 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg.axi_data_w <= die[DIE_B].cfg.axi_data_w) begin
      fail("this test needs a die A wider than die B (dv/tb/tb_mixed.f)");
    end
    super.configure();
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 15;
      mst[d].w_gap_pct = 10;
      mst[d].ar_gap_pct = 15;
      mst[d].ar_gap_max = 6;
      mst[d].bready_pct = 80;
      mst[d].rready_pct = 70;
      mem[d].awready_pct = 70;
      mem[d].wready_pct = 80;
      mem[d].arready_pct = 70;
      mem[d].b_lat_max = 20;
      mem[d].r_lat_max = 30;
      mem[d].r_gap_pct = 10;
      mem[d].r_interleave = 1'b1;
      mem[d].r_resp_per_beat = 1'b1;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 3;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
    end
  endtask

  // The conversion class of a request of die A (from the section's rules, dnb_ref_wconv).
  function int kind_of(dnb_axi_txn t);
    logic [AXI_ADDR_W-1:0] p_addr[$];
    int p_chunks[$];
    logic [1:0] p_burst[$];
    int p_bytes;
    p_bytes = die[DIE_B].cfg.axi_data_w / 8;
    if (t.bytes_per_beat() <= p_bytes) return KIND_NARROW;
    dnb_ref_wconv::pieces(t, die[DIE_A].cfg.axi_data_w / 8, p_bytes, p_addr, p_chunks, p_burst);
    if (t.burst == dnb_axi_txn::BURST_FIXED) return KIND_FIXED;
    if (t.burst == dnb_axi_txn::BURST_WRAP) begin
      return (p_burst[0] == dnb_axi_txn::BURST_WRAP) ? KIND_WRAP_KEPT : KIND_WRAP_TWO;
    end
    return KIND_INCR;
  endfunction

  virtual task body();
    dnb_axi_txn sent[NUM_DIES][$];
    int n_slverr[NUM_DIES];
    int n_decerr[NUM_DIES];
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
    end
    foreach (die[d]) begin
      for (int i = 0; i < num_prefill; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_write(die[d].cfg, window(d), 64'h1_0000, 16, dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
        mst[d].put(t);
      end
    end
    wait_masters_idle(longint'(num_prefill) * 400 + 20_000);
    foreach (die[d]) begin
      for (int i = 0; i < num_txns; i++) begin
        dnb_axi_txn t;
        int id_max;
        t = new();
        id_max = ($urandom_range(1, 0) == 0) ? 3 : -1;
        if ($urandom_range(1, 0) == 0) begin
          t.randomize_write(die[d].cfg, window(d), 64'h2_0000, 16, dnb_axi_txn::ALLOW_ALL, 50,
                            id_max, 33);
        end else begin
          t.randomize_read(die[d].cfg, window(d), 64'h2_0000, 16, dnb_axi_txn::ALLOW_ALL, 50,
                           id_max);
        end
        if (d == DIE_A) kinds[kind_of(t)]++;
        mst[d].put(t);
        sent[d].push_back(t);
      end
    end
    info($sformatf(
         "%0d prefill writes, then %0d writes and reads queued per die", num_prefill, num_txns), 0);
    wait_masters_idle(longint'(num_txns) * 400 + 40_000);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
    foreach (kinds[k]) begin
      info($sformatf("die A requests %s: %0d", kind_name[k], kinds[k]), 0);
      if (kinds[k] == 0) fail($sformatf("no request of die A drawn as %s", kind_name[k]));
    end
    foreach (die[d]) begin
      if (model.answered_locally[d] != 0 || model.reads_local[d] != 0) begin
        fail($sformatf(
             "die %s: %0d writes and %0d reads predicted as answered locally, expected none",
             die[d].name,
             model.answered_locally[d],
             model.reads_local[d]
             ));
      end
      n_slverr[d] = 0;
      n_decerr[d] = 0;
      for (int i = 0; i < sent[d].size(); i++) begin
        dnb_axi_txn t;
        t = sent[d][i];
        foreach (t.resp[k]) begin
          if (t.resp[k] == dnb_axi_txn::RESP_SLVERR) n_slverr[d]++;
          if (t.resp[k] == dnb_axi_txn::RESP_DECERR) n_decerr[d]++;
        end
      end
      info($sformatf(
           "die %s: %0d converted pieces predicted, %0d SLVERR and %0d DECERR %s",
           die[d].name,
           model.pieces_expected[d],
           n_slverr[d],
           n_decerr[d],
           "responses and beats returned"
           ), 0);
      if (n_slverr[d] == 0 || n_decerr[d] == 0) begin
        fail($sformatf(
             "die %s: the memories' SLVERR and DECERR did not both reach the requester", die[d].name
             ));
      end
    end
    if (model.pieces_expected[DIE_A] <= model.forwarded[DIE_A] + model.reads_forwarded[DIE_A]) begin
      fail("die A's requests were not split into more pieces than requests");
    end
  endtask

endclass
