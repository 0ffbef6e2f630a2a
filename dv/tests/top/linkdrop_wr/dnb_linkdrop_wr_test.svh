// linkdrop_wr: the link drops with a full set of writes outstanding, in each direction (Baseband-
// DFE, 64 writes; linkdrop_wr_rfctl runs it on RF-control with its 8). For the sending die X = A,
// then X = B: the partner's memory withholds every B (a stalled completer), X's manager agent
// issues as many short writes (1 to 4 beats, random IDs, INCR) as X has write tags, and the test
// waits until the partner's memory holds all of them; then LINK_CMD.LINK_ERROR is written on die X
// or on the partner (chosen by seed) and the link goes down and trains again. Checks: every one of
// the outstanding writes gets exactly one B, with BRESP = SLVERR, in per-ID order (scoreboard), and
// X's CNT_LINKDOWN_SLVERR counts each of them once (chapter "Protocol layer", E3); after the link
// is up again the memory releases its withheld B (old-epoch responses, which the DUT must take and
// drop, E5 and M4), and NUM_AFTER random writes and reads in both directions then complete exactly
// as the model predicts (tags reused safely after link-up).
class dnb_linkdrop_wr_test extends dnb_traffic_test_base;

  int num_after = 60;  // requests per direction after each drop, plusarg +NUM_AFTER
  bit drop_on_partner;
  bit use_reads = 1'b0;  // linkdrop_rd: reads outstanding instead of writes

  function new();
    void'($value$plusargs("NUM_AFTER=%d", num_after));
  endfunction

  virtual function string name();
    return "linkdrop_wr";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != die[DIE_B].cfg) fail("this test needs two dies of one configuration");
    super.configure();
    drop_on_partner = 1'($urandom_range(1, 0));
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = die[d].cfg.wr_tags;
      mst[d].max_rd_outstanding = die[d].cfg.rd_tags;
      mem[d].b_lat_max = 10;
      mem[d].r_lat_max = 10;
    end
  endtask

  // Queue n short writes (1 to 4 beats) or reads from die d; returns them. Reads are short enough
  // that all n fit the reorder buffer at once (rule R2).
  protected function void queue_requests(int d, int n, ref dnb_axi_txn q[$]);
    int rd_beats;
    rd_beats = die[d].cfg.rob_beats / n;
    if (rd_beats > 8) rd_beats = 8;
    if (rd_beats < 1) rd_beats = 1;
    for (int i = 0; i < n; i++) begin
      dnb_axi_txn t;
      t = new();
      if (use_reads) begin
        t.randomize_read(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h1_0000,
                         rd_beats, dnb_axi_txn::ALLOW_INCR, 0, -1);
      end else begin
        t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h1_0000,
                          4, dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
      end
      mst[d].put(t);
      q.push_back(t);
    end
  endfunction

  // Requests of die x that the partner's memory has taken: complete writes (all W beats) or
  // accepted reads, since done_before.
  protected function longint taken(int o, longint done_before);
    if (use_reads) return longint'(mem[o].pending());
    return mem[o].writes - done_before;
  endfunction

  // Random writes and reads in both directions, all completed.
  protected task traffic_after();
    foreach (die[d]) begin
      for (int i = 0; i < num_after; i++) begin
        dnb_axi_txn t;
        t = new();
        if ($urandom_range(1, 0) == 0) begin
          t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h1_0000,
                            16);
        end else begin
          t.randomize_read(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h1_0000,
                           16);
        end
        mst[d].put(t);
      end
    end
    wait_masters_idle(longint'(num_after) * 300 + 20_000);
  endtask

  // Outstanding requests of die x with the partner's completer stalled, then the link drop.
  protected task drop_with_outstanding(int x);
    int o;
    int n;
    dnb_axi_txn q[$];
    longint deadline;
    reg_data_t cnt_before;
    reg_data_t cnt_after;
    longint done_before;
    string what;
    o = (x == DIE_A) ? DIE_B : DIE_A;
    n = use_reads ? die[x].cfg.rd_tags : die[x].cfg.wr_tags;
    what = use_reads ? "reads" : "writes";
    mem[o].hold_b = !use_reads;
    mem[o].hold_r = use_reads;
    done_before = mem[o].writes;
    read_counter(die[x], CNT_LINKDOWN_SLVERR_INDEX, cnt_before);
    queue_requests(x, n, q);
    deadline = die[DIE_A].cycles() + 50_000;
    while (taken(
        o, done_before
    ) < n) begin
      if (die[DIE_A].cycles() > deadline) begin
        fail($sformatf(
             "die %s: only %0d of %0d %s reached the partner's memory",
             die[x].name,
             taken(
                 o, done_before
             ),
             n,
             what
             ));
      end
      die[DIE_A].wait_lclk(16);
    end
    info($sformatf(
         "%0d %s from die %s outstanding, responses withheld by die %s's memory",
         n,
         what,
         die[x].name,
         die[o].name
         ), 0);
    drop_link(drop_on_partner ? die[o] : die[x]);
    wait_masters_idle(20_000);
    // Each one SLVERR; a read returns ARLEN + 1 beats (the agent checks RLAST), all SLVERR with
    // RDATA 0, since the partner returned none of its beats. (A write's data are its W beats.)
    foreach (q[i]) begin
      bit ok;
      ok = q[i].resp.size() == (use_reads ? q[i].beats() : 1);
      foreach (q[i].resp[k]) ok &= (q[i].resp[k] == dnb_axi_txn::RESP_SLVERR);
      if (use_reads) begin
        ok &= (q[i].data.size() == q[i].beats());
        foreach (q[i].data[k]) ok &= (q[i].data[k] == '0);
      end
      if (!ok) begin
        fail($sformatf(
             "outstanding request %0d of die %s not answered SLVERR: %s",
             i,
             die[x].name,
             q[i].to_string()
             ));
      end
    end
    read_counter(die[x], CNT_LINKDOWN_SLVERR_INDEX, cnt_after);
    if (cnt_after - cnt_before != reg_data_t'(n)) begin
      fail($sformatf(
           "die %s: CNT_LINKDOWN_SLVERR counted %0d failed requests, expected %0d",
           die[x].name,
           cnt_after - cnt_before,
           n
           ));
    end
    info($sformatf(
         "die %s: all %0d outstanding %s answered SLVERR, CNT_LINKDOWN_SLVERR +%0d",
         die[x].name,
         n,
         what,
         cnt_after - cnt_before
         ), 0);
    mem[o].hold_b = 1'b0;
    mem[o].hold_r = 1'b0;
    traffic_after();
  endtask

  virtual task body();
    drop_with_outstanding(DIE_A);
    drop_with_outstanding(DIE_B);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
