// dnb_scoreboard: end-to-end checker of AXI4 writes and reads and AXI4-Stream transfers between
// the two dies (chapter "Protocol layer"), fed by the reference model (expect_request(),
// expect_stream(), link_lost()), by the memory agents' write listeners (observed_write(): a
// write's AW and W beats seen on a manager port, at its last beat), by the manager agents'
// completion listeners (completed(): a write's B or a read's last R beat on a subordinate port)
// and by the stream sinks' listeners (stream_received()). The read checks are in dnb_sb_reads
// (reads) and the stream checks in dnb_sb_stream (stream); this class checks the writes:
//   - every forwarded write arrives exactly once at the partner's manager port with the expected
//     attributes, data, strobes and WUSER; an observed write that matches no outstanding
//     expectation is an extra or duplicated write;
//   - AWs on each manager port come in the source's acceptance order, with AWID below the
//     source's write tags and unique among the writes outstanding on that port;
//   - every accepted write gets exactly one B with its AWID, in acceptance order per ID, with the
//     BRESP and BUSER that the partner's memory gave its replay, never before that B handshake;
//     or SLVERR where the model says so;
//   - the handshake counts on the ports equal the counts that the agents reported.
// On a mixed pair (section "Data-width conversion") a write of the wider die is expected as its
// pieces, each checked as a write of its own and in order on the partner's manager port, and its
// one B carries the worst BRESP of the pieces' B (check_merged_b); a write of the narrower die is
// one write whose beats are placed by address (data compared on the strobed bytes).
// The port checks sample the testbench interfaces (mon_cb), independently of the agents.
// drain() waits until nothing is pending; report() fails on anything missing or extra.
class dnb_scoreboard extends dnb_component implements dnb_ref_sink;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MAX_TAGS = 1 << MAXI_ID_W;
  localparam int MAX_LISTED = 8;
  // A handshake needs a valid raised after an edge with the reset released, so none happens at
  // the first such edge; counting starts after it.
  localparam int RESET_SETTLE = 1;

  dnb_die dies[NUM_DIES];
  string dn[NUM_DIES] = '{"A", "B"};  // die names, for messages

  // Forwarded writes per destination die, in the source's acceptance order: AW not yet seen on
  // the manager port (exp_aw); beats not yet reported by the memory (exp_wr).
  protected dnb_ref_exp_write exp_aw[NUM_DIES][$];
  protected dnb_ref_exp_write exp_wr[NUM_DIES][$];
  // Writes at risk answered before their replay was seen: they may still arrive, once.
  protected dnb_ref_exp_write late_ok[NUM_DIES][$];
  // Writes outstanding on each die's subordinate port, in acceptance order.
  protected dnb_ref_exp_resp pend[NUM_DIES][$];
  // Writes issued on each manager port by tag (AW handshake to B handshake); null when free.
  protected dnb_ref_exp_write issued[NUM_DIES][MAX_TAGS];
  protected bit issued_any[NUM_DIES][MAX_TAGS];

  // Counts from the model and the agents
  longint requests[NUM_DIES] = '{default: 0};  // accepted writes (model)
  longint writes_seen[NUM_DIES] = '{default: 0};  // writes reported by the memory
  longint responses[NUM_DIES] = '{default: 0};  // B reported by the manager agent
  longint slverr[NUM_DIES] = '{default: 0};
  longint late_writes = 0;
  // Counts of handshakes on the ports
  longint s_aw[NUM_DIES] = '{default: 0};
  longint s_b[NUM_DIES] = '{default: 0};
  longint m_aw[NUM_DIES] = '{default: 0};
  longint m_w[NUM_DIES] = '{default: 0};
  longint m_b[NUM_DIES] = '{default: 0};

  dnb_sb_reads reads;
  dnb_sb_stream stream;
  // The die's aclk domain was reset under traffic: its manager port's counts are not compared.
  bit port_was_reset[NUM_DIES] = '{default: 1'b0};

  function new(string name, dnb_die die_a, dnb_die die_b, int lclk_ps = 2000);
    super.new(name);
    dies[DIE_A] = die_a;
    dies[DIE_B] = die_b;
    reads = new({name, ".reads"}, die_a, die_b);
    stream = new({name, ".stream"}, die_a, die_b, lclk_ps);
  endfunction


  // -------------------------------------------------------------------------------------------
  // From the reference model
  // -------------------------------------------------------------------------------------------
  virtual function void expect_request(dnb_ref_exp_resp r);
    dnb_ref_exp_write q[$];
    if (r.is_read) begin
      reads.expect_read(r);
      return;
    end
    requests[r.die]++;
    pend[r.die].push_back(r);
    pieces_of(r, q);
    foreach (q[i]) begin
      exp_aw[q[i].dst_die].push_back(q[i]);
      exp_wr[q[i].dst_die].push_back(q[i]);
    end
  endfunction

  // The writes at the partner's manager port for request r: its pieces, or its one write.
  static function void pieces_of(dnb_ref_exp_resp r, ref dnb_ref_exp_write q[$]);
    q.delete();
    if (r.conv == dnb_ref_exp_resp::CONV_SPLIT) q = r.wr_pieces;
    else if (r.wr != null) q.push_back(r.wr);
  endfunction

  virtual function void expect_stream(dnb_ref_exp_stream s);
    stream.expect_stream(s);
  endfunction

  // From the stream sink of die d: a transfer received on d's m_axis.
  function void stream_received(int d, dnb_axis_txn t);
    stream.received(d, t);
  endfunction

  // Die d's aclk domain was reset (a reset under traffic, which takes the link down, E8): the
  // requests outstanding on d's subordinate port are forgotten by the port and get no response;
  // what the partner may still replay of them is at risk. The caller also reports the link loss.
  function void port_reset(int d);
    port_was_reset[d] = 1'b1;
    for (int i = 0; i < $size(pend[d]); i++) begin
      dnb_ref_exp_write q[$];
      pieces_of(pend[d][i], q);
      foreach (q[k]) drop_expected(q[k]);
    end
    pend[d].delete();
    reads.port_reset(d);
  endfunction

  virtual function void link_lost();
    reads.link_lost();
    stream.link_lost();
    foreach (pend[d]) begin
      for (int i = 0; i < $size(pend[d]); i++) begin
        dnb_ref_exp_write q[$];
        pend[d][i].at_risk = 1'b1;
        pieces_of(pend[d][i], q);
        foreach (q[k]) q[k].at_risk = 1'b1;
      end
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // From the memory agent of die d: a write seen on d's manager port, at its last W beat
  // -------------------------------------------------------------------------------------------
  function void observed_write(int d, dnb_axi_txn t);
    int found;
    int cand;
    string diff;
    writes_seen[d]++;
    found = -1;
    cand  = -1;
    for (int i = 0; i < $size(exp_wr[d]); i++) begin
      if (found < 0 && write_diff(exp_wr[d][i], t) == "") found = i;
      if (cand < 0 && exp_wr[d][i].addr === t.addr && exp_wr[d][i].len === t.len) cand = i;
    end
    if (found >= 0) begin
      exp_wr[d][found].seen = 1'b1;
      info($sformatf("seen %s as AWID %0h", exp_wr[d][found].text(), t.id), 3);
      exp_wr[d].delete(found);
      return;
    end
    for (int i = 0; i < $size(late_ok[d]); i++) begin
      if (found < 0 && write_diff(late_ok[d][i], t) == "") found = i;
    end
    if (found >= 0) begin
      info($sformatf("late write after link loss: %s", late_ok[d][found].text()), 2);
      late_ok[d].delete(found);
      late_writes++;
      return;
    end
    if (cand < 0 && exp_wr[d].size() > 0) cand = 0;
    if (cand < 0) diff = "no forwarded write outstanding";
    else diff = {"closest ", exp_wr[d][cand].text(), ":", write_diff(exp_wr[d][cand], t)};
    fail($sformatf(
         "die %s manager port: unexpected or duplicated write AWID %0h addr 0x%0h len %0d; %s",
         dn[d],
         t.id,
         t.addr,
         t.len,
         diff
         ));
  endfunction

  // "" when the observed write t is the expected write w, otherwise the differences.
  protected function string write_diff(dnb_ref_exp_write w, dnb_axi_txn t);
    string s;
    bit filler;
    s = w.aw_diff(t.addr, t.len, t.size, t.burst, t.lock, t.cache, t.prot, t.qos, t.region, t.user);
    if (int'(t.id) >= w.tag_limit) s = {s, $sformatf(" AWID %0h not below %0d", t.id, w.tag_limit)};
    if (t.data.size() != w.data.size() || t.strb.size() != w.strb.size() ||
        t.wuser.size() != w.wuser.size()) begin
      return {s, $sformatf(" %0d/%0d beats", t.data.size(), w.data.size())};
    end
    // A write at risk may end with beats issued in place of lost ones, all zero.
    filler = 1'b0;
    foreach (w.data[i]) begin
      string b;
      if (w.at_risk && (filler || dnb_ref_exp_write::is_filler(
              t.data[i], t.strb[i], t.wuser[i]
          ))) begin
        filler = dnb_ref_exp_write::is_filler(t.data[i], t.strb[i], t.wuser[i]);
        if (!filler) return {s, $sformatf(" beat %0d: real beat after a zero beat", i)};
        continue;
      end
      b = w.beat_diff(i, t.data[i], t.strb[i], t.wuser[i]);
      if (b != "") return {s, $sformatf(" beat %0d:%s", i, b)};
    end
    return s;
  endfunction

  // -------------------------------------------------------------------------------------------
  // From the manager agent of die d: the B of a write on d's subordinate port
  // -------------------------------------------------------------------------------------------
  function void completed(int d, dnb_axi_txn t);
    dnb_ref_exp_resp r;
    int idx;
    logic [1:0] resp;
    if (!t.is_write) begin
      reads.completed(d, t);
      return;
    end
    responses[d]++;
    idx = -1;
    for (int i = 0; i < $size(pend[d]); i++) begin
      if (idx < 0 && pend[d][i].id == int'(t.id)) idx = i;
    end
    if (idx < 0) begin
      fail($sformatf("die %s: B with BID %0h and no write of that ID outstanding", dn[d], t.id));
      return;
    end
    r = pend[d][idx];
    if (r.txn != t) begin
      fail($sformatf(
           "die %s: B for BID %0h completed a later write of that ID before %s",
           dn[d],
           t.id,
           r.text()
           ));
    end
    pend[d].delete(idx);
    if (t.resp.size() != 1) begin
      fail($sformatf("%s completed with %0d responses", r.text(), t.resp.size()));
    end
    resp = t.resp[0];
    if (resp == RESP_SLVERR) slverr[d]++;
    if (r.kind == dnb_ref_exp_resp::RSP_SLVERR) begin
      if (resp != RESP_SLVERR) fail($sformatf("%s: BRESP %0d, expected SLVERR", r.text(), resp));
    end else if (r.conv == dnb_ref_exp_resp::CONV_SPLIT) begin
      check_merged_b(r, resp, t.buser);
    end else if (r.wr.b_seen) begin
      if (resp != r.wr.obs_resp && !(r.at_risk && resp == RESP_SLVERR)) begin
        fail($sformatf(
             "%s: BRESP %0d, the partner's memory answered %0d", r.text(), resp, r.wr.obs_resp));
      end
      if (resp == r.wr.obs_resp && t.buser !== r.wr.obs_buser) begin
        fail($sformatf(
             "%s: BUSER %0h, the partner's memory answered %0h", r.text(), t.buser, r.wr.obs_buser
             ));
      end
    end else if (r.at_risk) begin
      if (resp != RESP_SLVERR) begin
        fail($sformatf("%s: BRESP %0d without the partner's answer, expected SLVERR", r.text(), resp
             ));
      end
      drop_expected(r.wr);
    end else begin
      fail($sformatf(
           "%s: B (BRESP %0d) returned before the partner's memory answered the write",
           r.text(),
           resp
           ));
    end
    info($sformatf("B %s BRESP %0d", r.text(), resp), 3);
  endfunction

  // The B of a write split into pieces: the worst BRESP of the pieces' B (DECERR > SLVERR > OKAY,
  // EXOKAY only if every piece gave EXOKAY) and the first piece's BUSER (DW14), never before every
  // piece was answered. At risk of a
  // link loss, a piece without its B counts as SLVERR, and so may a piece whose B was lost with
  // the link: the merged BRESP is then SLVERR, or DECERR when a piece was answered DECERR, or the
  // merge of all pieces when every one was answered.
  protected function void check_merged_b(dnb_ref_exp_resp r, logic [1:0] resp,
                                         logic [AXI_USER_W-1:0] buser);
    logic [1:0] seen[$];
    bit all_seen;
    bit any_decerr;
    logic [1:0] merged;
    all_seen   = 1'b1;
    any_decerr = 1'b0;
    foreach (r.wr_pieces[i]) begin
      if (r.wr_pieces[i].b_seen) begin
        seen.push_back(r.wr_pieces[i].obs_resp);
        if (r.wr_pieces[i].obs_resp == dnb_ref_wconv::RESP_DECERR) any_decerr = 1'b1;
      end else begin
        all_seen = 1'b0;
      end
    end
    merged = dnb_ref_wconv::worst_resp(seen);
    if (!r.at_risk) begin
      if (!all_seen) begin
        fail($sformatf(
             "%s: B (BRESP %0d) before the partner's memory answered every piece (%0d of %0d)",
             r.text(),
             resp,
             seen.size(),
             r.wr_pieces.size()
             ));
      end else if (resp != merged) begin
        fail($sformatf(
             "%s: BRESP %0d, the worst of the pieces' BRESP is %0d", r.text(), resp, merged));
      end else if (buser !== r.wr_pieces[0].obs_buser) begin
        fail($sformatf(
             "%s: BUSER %0h, the first piece's is %0h", r.text(), buser, r.wr_pieces[0].obs_buser));
      end
      return;
    end
    if (!(resp == RESP_SLVERR || (all_seen && resp == merged) ||
          (any_decerr && resp == dnb_ref_wconv::RESP_DECERR))) begin
      fail($sformatf(
           "%s (at risk): BRESP %0d, expected SLVERR%s",
           r.text(),
           resp,
           all_seen ? $sformatf(
               " or the merged %0d", merged
           ) : ""
           ));
    end
    foreach (r.wr_pieces[i]) if (!r.wr_pieces[i].b_seen) drop_expected(r.wr_pieces[i]);
  endfunction

  // A write at risk answered before its replay was seen need not arrive; it may, once.
  protected function void drop_expected(dnb_ref_exp_write w);
    for (int i = 0; i < $size(exp_wr[w.dst_die]); i++) begin
      if (exp_wr[w.dst_die][i] == w) begin
        exp_wr[w.dst_die].delete(i);
        late_ok[w.dst_die].push_back(w);
        break;
      end
    end
    for (int i = 0; i < $size(exp_aw[w.dst_die]); i++) begin
      if (exp_aw[w.dst_die][i] == w) begin
        exp_aw[w.dst_die].delete(i);
        break;
      end
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Port monitors
  // -------------------------------------------------------------------------------------------
  virtual task run();
    reads.run();
    foreach (dies[d]) begin
      automatic int dd = d;
      fork
        monitor_s_axi(dd);
        monitor_m_axi(dd);
      join_none
    end
  endtask

  // Handshake counts on die d's subordinate port.
  protected task monitor_s_axi(int d);
    s_axi_vif_t vif;
    int up;
    vif = dies[d].s_axi;
    up  = 0;
    forever begin
      @(vif.mon_cb);
      up = (vif.rst_n === 1'b1) ? up + 1 : 0;
      if (up > RESET_SETTLE) begin
        if (vif.mon_cb.awvalid === 1'b1 && vif.mon_cb.awready === 1'b1) s_aw[d]++;
        if (vif.mon_cb.bvalid === 1'b1 && vif.mon_cb.bready === 1'b1) s_b[d]++;
      end
    end
  endtask

  // Die d's manager port: AW order and attributes, tag range and uniqueness, the memory's B for
  // each issued write, handshake counts.
  protected task monitor_m_axi(int d);
    m_axi_vif_t vif;
    int limit;
    int tag;
    int up;
    vif = dies[d].m_axi;
    limit = dies[(d==DIE_A)?DIE_B : DIE_A].cfg.wr_tags;
    up = 0;
    forever begin
      @(vif.mon_cb);
      up = (vif.rst_n === 1'b1) ? up + 1 : 0;
      // A reset of the port forgets every write issued on it.
      if (up == 0) begin
        for (int k = 0; k < $size(issued_any[d]); k++) begin
          issued_any[d][k] = 1'b0;
          issued[d][k] = null;
        end
      end
      if (up > RESET_SETTLE) begin
        if (vif.mon_cb.bvalid === 1'b1 && vif.mon_cb.bready === 1'b1) begin
          m_b[d]++;
          tag = int'(vif.mon_cb.bid);
          if (!issued_any[d][tag]) begin
            fail($sformatf("die %s manager port: B for ID %0h, which is not outstanding", dn[d], tag
                 ));
          end
          if (issued[d][tag] != null) begin
            issued[d][tag].b_seen = 1'b1;
            issued[d][tag].b_time = $realtime;
            issued[d][tag].obs_resp = vif.mon_cb.bresp;
            issued[d][tag].obs_buser = vif.mon_cb.buser;
          end
          issued[d][tag] = null;
          issued_any[d][tag] = 1'b0;
        end
        if (vif.mon_cb.wvalid === 1'b1 && vif.mon_cb.wready === 1'b1) m_w[d]++;
        if (vif.mon_cb.awvalid === 1'b1 && vif.mon_cb.awready === 1'b1) begin
          m_aw[d]++;
          tag = int'(vif.mon_cb.awid);
          if (tag >= limit) begin
            fail($sformatf(
                 "die %s manager port: AWID %0h is not a tag (below %0d)", dn[d], tag, limit));
          end
          if (issued_any[d][tag]) begin
            fail($sformatf(
                 "die %s manager port: AWID %0h issued again while outstanding", dn[d], tag));
          end
          issued_any[d][tag] = 1'b1;
          issued[d][tag] = next_aw(d, vif);
        end
      end
    end
  endtask

  // The AW just seen on die d's manager port must be the oldest forwarded write whose AW has not
  // been seen (writes at risk may have been discarded and are skipped). Returns it.
  protected function dnb_ref_exp_write next_aw(int d, m_axi_vif_t vif);
    string diff;
    while (exp_aw[d].size() > 0) begin
      dnb_ref_exp_write w;
      w = exp_aw[d][0];
      diff = w.aw_diff(
          vif.mon_cb.awaddr,
          vif.mon_cb.awlen,
          vif.mon_cb.awsize,
          vif.mon_cb.awburst,
          vif.mon_cb.awlock,
          vif.mon_cb.awcache,
          vif.mon_cb.awprot,
          vif.mon_cb.awqos,
          vif.mon_cb.awregion,
          vif.mon_cb.awuser
      );
      if (diff == "") begin
        w.aw_seen = 1'b1;
        w.obs_id  = int'(vif.mon_cb.awid);
        void'(exp_aw[d].pop_front());
        return w;
      end
      if (!w.at_risk) begin
        fail($sformatf(
             "die %s manager port: AW (ID %0h) out of order or wrong: expected %s;%s",
             dn[d],
             vif.mon_cb.awid,
             w.text(),
             diff
             ));
        return null;
      end
      void'(exp_aw[d].pop_front());
    end
    // A write at risk answered before its replay may still be issued.
    for (int i = 0; i < $size(late_ok[d]); i++) begin
      if (late_ok[d][i].aw_diff(
              vif.mon_cb.awaddr,
              vif.mon_cb.awlen,
              vif.mon_cb.awsize,
              vif.mon_cb.awburst,
              vif.mon_cb.awlock,
              vif.mon_cb.awcache,
              vif.mon_cb.awprot,
              vif.mon_cb.awqos,
              vif.mon_cb.awregion,
              vif.mon_cb.awuser
          ) == "") begin
        return null;
      end
    end
    fail($sformatf(
         "die %s manager port: AW (ID %0h addr 0x%0h) with no forwarded write expected",
         dn[d],
         vif.mon_cb.awid,
         vif.mon_cb.awaddr
         ));
    return null;
  endfunction

  // -------------------------------------------------------------------------------------------
  // End of test
  // -------------------------------------------------------------------------------------------
  function bit busy();
    foreach (dies[d]) begin
      if (pend[d].size() != 0 || exp_wr[d].size() != 0) return 1'b1;
    end
    return reads.busy() || stream.busy();
  endfunction

  // Writes and responses still expected, for messages.
  function int pending_count();
    int n;
    n = 0;
    foreach (dies[d]) n += pend[d].size() + exp_wr[d].size();
    return n + reads.pending_count() + stream.pending_count();
  endfunction

  virtual task drain(int max_cycles);
    for (int i = 0; i < max_cycles && busy(); i++) @(posedge dies[DIE_A].clk.aclk);
    // Let the port monitors count the last handshakes.
    repeat (4) @(posedge dies[DIE_A].clk.aclk);
    if (busy()) begin
      list_pending();
      fail($sformatf("not drained within %0d cycles", max_cycles));
    end
  endtask

  protected function void list_pending();
    reads.list_pending();
    stream.list_pending();
    foreach (dies[d]) begin
      for (int i = 0; i < $size(pend[d]); i++) begin
        if (i < MAX_LISTED) $display("%s: no response yet: %s", name, pend[d][i].text());
      end
      for (int i = 0; i < $size(exp_wr[d]); i++) begin
        if (i < MAX_LISTED) $display("%s: not arrived yet: %s", name, exp_wr[d][i].text());
      end
    end
  endfunction

  virtual function void report();
    foreach (dies[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      info($sformatf(
           "%s->%s: %0d writes accepted, %0d complete at %s (%0d W beats), %s",
           dn[d],
           dn[o],
           requests[d],
           writes_seen[o],
           dn[o],
           m_w[o],
           $sformatf(
               "%0d B at %s (%0d SLVERR)", responses[d], dn[d], slverr[d]
           )
           ));
    end
    reads.report();
    stream.report();
    if (busy()) begin
      list_pending();
      fail("writes or responses missing at the end of the test");
    end
    foreach (dies[d]) begin
      if (s_aw[d] != requests[d]) begin
        fail($sformatf(
             "die %s: %0d AW handshakes on s_axi, the model saw %0d writes",
             dn[d],
             s_aw[d],
             requests[d]
             ));
      end
      if (s_b[d] != responses[d]) begin
        fail(
            $sformatf(
            "die %s: %0d B handshakes on s_axi, the agent reported %0d", dn[d], s_b[d], responses[d]
            ));
      end
      if (port_was_reset[d]) continue;
      if (m_aw[d] != writes_seen[d]) begin
        fail($sformatf(
             "die %s: %0d AW handshakes on m_axi, the memory reported %0d writes",
             dn[d],
             m_aw[d],
             writes_seen[d]
             ));
      end
      if (m_b[d] != m_aw[d]) begin
        fail($sformatf("die %s: %0d AW and %0d B handshakes on m_axi", dn[d], m_aw[d], m_b[d]));
      end
      if (exp_aw[d].size() != 0) begin
        fail($sformatf("die %s: %0d forwarded writes never issued on m_axi", dn[d], exp_aw[d].size()
             ));
      end
    end
  endfunction

endclass
