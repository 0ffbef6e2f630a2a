// wconv_linkdrop: the link drops with converted writes and reads outstanding in both directions
// on the mixed pair of dv/tb/tb_mixed.f (a Baseband-DFE die A, 1024-bit AXI, against an RF-control
// die B, 256-bit; conversion on die A, chapter "Protocol layer", section "Data-width
// conversion"). Both memories withhold every B and R (stalled completers). Die A issues writes
// and reads of full 128-byte beats (INCR, WRAP and FIXED of 1 to 4 beats, so each is split into
// one or several pieces at die B) until their pieces fill the tags it may use toward die B
// (DW15: below the partner's RSP_HDR pool, 8), die B as many writes as it has write tags and
// reads for half its read tags (its requests placed by address at die A); the test waits until
// each memory holds every piece the section gives for them (counted with the model's conversion
// rules), then LINK_CMD.LINK_ERROR is written on die A or die B (by seed) and the link goes down
// and trains again. Checks: every original request gets exactly one response in per-ID order
// (scoreboard), a write one B with BRESP SLVERR, a read ARLEN + 1 beats all RRESP SLVERR (however
// many pieces it had, none of them answered); per die, CNT_LINKDOWN_SLVERR counts the originals
// once each (DW14). After the link is up again the memories release
// their withheld responses (old-epoch, to be dropped), and NUM_AFTER random converted writes and
// reads per die then complete exactly as the model predicts.
class dnb_wconv_linkdrop_test extends dnb_traffic_test_base;

  int num_after  = 60;  // requests per die after the drop, plusarg +NUM_AFTER
  bit drop_on_b;

  function new();
    void'($value$plusargs("NUM_AFTER=%d", num_after));
  endfunction

  virtual function string name();
    return "wconv_linkdrop";
  endfunction

  function bit [AXI_ADDR_W-1:0] window(int d);
    return 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg.axi_data_w <= die[DIE_B].cfg.axi_data_w) begin
      fail("this test needs a die A wider than die B (dv/tb/tb_mixed.f)");
    end
    super.configure();
    drop_on_b = 1'($urandom_range(1, 0));
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = die[d].cfg.wr_tags;
      mst[d].max_rd_outstanding = die[d].cfg.rd_tags;
      mem[d].b_lat_max = 10;
      mem[d].r_lat_max = 10;
    end
  endtask

  // Pieces of request t of die d at the partner (the section's rules).
  function int pieces(int d, dnb_axi_txn t);
    logic [AXI_ADDR_W-1:0] p_addr[$];
    int p_chunks[$];
    logic [1:0] p_burst[$];
    int o;
    o = (d == DIE_A) ? DIE_B : DIE_A;
    if (die[d].cfg.axi_data_w <= die[o].cfg.axi_data_w) return 1;
    dnb_ref_wconv::pieces(t, die[d].cfg.axi_data_w / 8, die[o].cfg.axi_data_w / 8, p_addr, p_chunks,
                          p_burst);
    return p_addr.size();
  endfunction

  // Tags die d may use toward its partner for writes or reads (DW15).
  function int tag_limit(int d, bit write);
    int o;
    int tags;
    o = (d == DIE_A) ? DIE_B : DIE_A;
    tags = write ? die[d].cfg.wr_tags : die[d].cfg.rd_tags;
    if (die[d].cfg.axi_data_w > die[o].cfg.axi_data_w && die[o].cfg.pool_rsp_hdr < tags) begin
      tags = die[o].cfg.pool_rsp_hdr;
    end
    return tags;
  endfunction

  // A request of die d of full-width beats (die A: 128 bytes; die B: 32 bytes), 1 to 4 beats.
  function dnb_axi_txn request(int d, bit write);
    dnb_axi_txn t;
    t = new();
    if (write) begin
      t.randomize_write(die[d].cfg, window(d), 64'h1_0000, 4, dnb_axi_txn::ALLOW_ALL, 0, -1, 20);
    end else begin
      t.randomize_read(die[d].cfg, window(d), 64'h1_0000, 4, dnb_axi_txn::ALLOW_ALL, 0, -1);
    end
    t.lock = 1'b0;
    return t;
  endfunction

  virtual task body();
    dnb_axi_txn q[NUM_DIES][$];
    int n_wr[NUM_DIES];
    int n_rd[NUM_DIES];
    int wr_pieces[NUM_DIES];
    int rd_pieces[NUM_DIES];
    longint writes_before[NUM_DIES];
    reg_data_t cnt_before[NUM_DIES];
    reg_data_t cnt_after[NUM_DIES];
    longint deadline;
    bit held;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
      mem[d].hold_b = 1'b1;
      mem[d].hold_r = 1'b1;
      writes_before[d] = mem[d].writes;
      read_counter(die[d], CNT_LINKDOWN_SLVERR_INDEX, cnt_before[d]);
    end
    foreach (die[d]) begin
      wr_pieces[d] = 0;
      rd_pieces[d] = 0;
      n_wr[d] = 0;
      n_rd[d] = 0;
      // Requests until their pieces fill the tags (writes) or half of them (reads).
      for (int i = 0; i < 200 && wr_pieces[d] < tag_limit(d, 1'b1); i++) begin
        dnb_axi_txn t;
        t = request(d, 1'b1);
        if (wr_pieces[d] + pieces(d, t) > tag_limit(d, 1'b1)) continue;
        wr_pieces[d] += pieces(d, t);
        n_wr[d]++;
        mst[d].put(t);
        q[d].push_back(t);
      end
      for (int i = 0; i < 200 && rd_pieces[d] < tag_limit(d, 1'b0) / 2; i++) begin
        dnb_axi_txn t;
        t = request(d, 1'b0);
        if (rd_pieces[d] + pieces(d, t) > tag_limit(d, 1'b0) / 2) continue;
        rd_pieces[d] += pieces(d, t);
        n_rd[d]++;
        mst[d].put(t);
        q[d].push_back(t);
      end
      info($sformatf(
           "die %s: %0d writes (%0d pieces) and %0d reads (%0d pieces) queued",
           die[d].name,
           n_wr[d],
           wr_pieces[d],
           n_rd[d],
           rd_pieces[d]
           ), 0);
      if (n_wr[d] == 0 || n_rd[d] == 0) fail($sformatf("die %s: no request queued", die[d].name));
    end
    // Every piece at the partner's memory, its response withheld.
    deadline = die[DIE_A].cycles() + 60_000;
    held = 1'b0;
    while (!held) begin
      held = 1'b1;
      foreach (die[d]) begin
        int o;
        o = (d == DIE_A) ? DIE_B : DIE_A;
        if (mem[o].writes - writes_before[o] < longint'(wr_pieces[d]) || longint
            '(mem[o].pending()) - (mem[o].writes - writes_before[o]) < longint'(rd_pieces[d])) begin
          held = 1'b0;
        end
      end
      if (!held && die[DIE_A].cycles() > deadline) begin
        foreach (die[d]) begin
          int o;
          o = (d == DIE_A) ? DIE_B : DIE_A;
          info($sformatf(
               "die %s's memory: %0d writes complete, %0d requests pending",
               die[o].name,
               mem[o].writes - writes_before[o],
               mem[o].pending()
               ), 0);
        end
        fail("the pieces did not all reach the partners' memories");
      end
      die[DIE_A].wait_lclk(16);
    end
    info("every piece outstanding at the partners, responses withheld", 0);
    drop_link(drop_on_b ? die[DIE_B] : die[DIE_A]);
    wait_masters_idle(40_000);
    // Counter events cross to the register clock: let them settle.
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) begin
      for (int i = 0; i < q[d].size(); i++) begin
        dnb_axi_txn t;
        bit ok;
        t  = q[d][i];
        ok = t.resp.size() == (t.is_write ? 1 : t.beats());
        foreach (t.resp[k]) ok &= (t.resp[k] == dnb_axi_txn::RESP_SLVERR);
        if (!ok) begin
          fail($sformatf(
               "outstanding request %0d of die %s not answered SLVERR on every beat: %s",
               i,
               die[d].name,
               t.to_string()
               ));
        end
      end
      read_counter(die[d], CNT_LINKDOWN_SLVERR_INDEX, cnt_after[d]);
      info($sformatf(
           "die %s: all %0d outstanding requests answered SLVERR, CNT_LINKDOWN_SLVERR +%0d",
           die[d].name,
           q[d].size(),
           cnt_after[d] - cnt_before[d]
           ), 0);
      if (cnt_after[d] - cnt_before[d] != reg_data_t'(q[d].size())) begin
        fail($sformatf(
             "die %s: CNT_LINKDOWN_SLVERR counted %0d, expected %0d originals",
             die[d].name,
             cnt_after[d] - cnt_before[d],
             q[d].size()
             ));
      end
    end
    foreach (die[d]) begin
      mem[d].hold_b = 1'b0;
      mem[d].hold_r = 1'b0;
    end
    foreach (die[d]) begin
      for (int i = 0; i < num_after; i++) begin
        dnb_axi_txn t;
        t = new();
        if ($urandom_range(1, 0) == 0) begin
          t.randomize_write(die[d].cfg, window(d), 64'h1_0000, 16, dnb_axi_txn::ALLOW_ALL, 40);
        end else begin
          t.randomize_read(die[d].cfg, window(d), 64'h1_0000, 16, dnb_axi_txn::ALLOW_ALL, 40);
        end
        mst[d].put(t);
      end
    end
    wait_masters_idle(longint'(num_after) * 400 + 20_000);
    info($sformatf("traffic after the drop complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
