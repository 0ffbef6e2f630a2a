// dnb_sb_reads: the read half of the end-to-end scoreboard (chapter "Protocol layer", sections
// "Read path", "Per-ID order and tag release", "Completer side", "Link loss and epochs"), owned
// by dnb_scoreboard, which passes it the model's read predictions (expect_read()), link losses
// (link_lost()) and the reads completed on the subordinate ports (completed()). Checks:
//   - every forwarded read is issued exactly once on the partner's manager port, in the source's
//     acceptance order, with every AR attribute unchanged and an ARID below the source's read
//     tags that is not outstanding there; the partner's R beats of each tag are recorded;
//   - every accepted read gets exactly one R burst of ARLEN + 1 beats on its subordinate port
//     (RLAST on the last only: the manager agent), in acceptance order per ARID, each beat with
//     the RDATA, RRESP and RUSER that the partner's memory returned for that beat, never before
//     the partner returned it; a locally answered read returns SLVERR beats with RDATA 0; a read
//     at risk returns a prefix of the partner's beats, then SLVERR beats with RDATA and RUSER 0;
//   - R bursts of different IDs do not interleave on the subordinate port (rule R6: one burst
//     at a time);
//   - the handshake counts on the ports equal the counts that the agents and the model reported.
// On a mixed pair (section "Data-width conversion") a read of the wider die is expected as its
// pieces, each issued in order on the partner's manager port, and its R beats must be the pieces'
// beats packed back (check_split: per beat the data of its byte lanes and the worst RRESP); a
// read of the narrower die is one read whose R beats must carry the bytes of each beat's address
// from the wider die's memory (check_placed). Converted beats are compared on the beat's byte
// lanes only.
// The port checks sample the testbench interfaces (mon_cb), independently of the agents.
class dnb_sb_reads;

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MAX_TAGS = 1 << MAXI_ID_W;
  localparam int MAX_LISTED = 8;
  localparam int RESET_SETTLE = 1;

  string name;
  dnb_die die[NUM_DIES];
  string dn[NUM_DIES] = '{"A", "B"};

  // Forwarded reads per destination die, in the source's acceptance order, AR not yet seen.
  protected dnb_ref_exp_read exp_ar[NUM_DIES][$];
  // Reads at risk answered before their AR was seen: they may still be issued, once.
  protected dnb_ref_exp_read late_ok[NUM_DIES][$];
  // Reads outstanding on each die's subordinate port, in acceptance order.
  protected dnb_ref_exp_resp pend[NUM_DIES][$];
  // Reads issued on each manager port by tag (AR handshake to the last R beat); null when free.
  protected dnb_ref_exp_read issued[NUM_DIES][MAX_TAGS];
  protected bit issued_any[NUM_DIES][MAX_TAGS];

  // Counts
  longint requests[NUM_DIES] = '{default: 0};  // accepted reads (model)
  longint responses[NUM_DIES] = '{default: 0};  // R bursts reported by the manager agent
  longint slverr_beats[NUM_DIES] = '{default: 0};
  longint failed_reads[NUM_DIES] = '{default: 0};  // at risk, with at least one filler beat
  longint slverr_reads[NUM_DIES] = '{default: 0};  // bursts with at least one SLVERR beat
  longint late_reads = 0;
  bit port_was_reset[NUM_DIES] = '{default: 1'b0};
  longint s_ar[NUM_DIES] = '{default: 0};
  longint s_r[NUM_DIES] = '{default: 0};
  longint s_rlast[NUM_DIES] = '{default: 0};
  longint m_ar[NUM_DIES] = '{default: 0};
  longint m_r[NUM_DIES] = '{default: 0};
  longint m_rlast[NUM_DIES] = '{default: 0};

  function new(string name, dnb_die die_a, dnb_die die_b);
    this.name  = name;
    die[DIE_A] = die_a;
    die[DIE_B] = die_b;
  endfunction

  function void fail(string msg);
    dnb_tb_log::fail({name, ": ", msg});
  endfunction

  function void info(string msg, int lvl = 1);
    dnb_tb_log::info(name, msg, lvl);
  endfunction

  // -------------------------------------------------------------------------------------------
  // From the reference model
  // -------------------------------------------------------------------------------------------
  function void expect_read(dnb_ref_exp_resp r);
    dnb_ref_exp_read q[$];
    requests[r.die]++;
    pend[r.die].push_back(r);
    pieces_of(r, q);
    foreach (q[i]) exp_ar[q[i].dst_die].push_back(q[i]);
  endfunction

  // The reads at the partner's manager port for request r: its pieces, or its one read.
  static function void pieces_of(dnb_ref_exp_resp r, ref dnb_ref_exp_read q[$]);
    q.delete();
    if (r.conv == dnb_ref_exp_resp::CONV_SPLIT) q = r.rd_pieces;
    else if (r.rd != null) q.push_back(r.rd);
  endfunction

  function void link_lost();
    foreach (pend[d]) begin
      for (int i = 0; i < $size(pend[d]); i++) begin
        dnb_ref_exp_read q[$];
        pend[d][i].at_risk = 1'b1;
        pieces_of(pend[d][i], q);
        foreach (q[k]) q[k].at_risk = 1'b1;
      end
    end
  endfunction

  // Die d's aclk domain was reset: its outstanding reads get no response.
  function void port_reset(int d);
    port_was_reset[d] = 1'b1;
    for (int i = 0; i < $size(pend[d]); i++) begin
      dnb_ref_exp_read q[$];
      pieces_of(pend[d][i], q);
      foreach (q[k]) if (!q[k].ar_seen) drop_expected(q[k]);
    end
    pend[d].delete();
  endfunction

  // -------------------------------------------------------------------------------------------
  // From the manager agent of die d: a read completed on d's subordinate port (last R beat)
  // -------------------------------------------------------------------------------------------
  function void completed(int d, dnb_axi_txn t);
    dnb_ref_exp_resp r;
    int idx;
    bit any_slverr;
    responses[d]++;
    idx = -1;
    for (int i = 0; i < $size(pend[d]); i++) begin
      if (idx < 0 && pend[d][i].id == int'(t.id)) idx = i;
    end
    if (idx < 0) begin
      fail($sformatf("die %s: R burst with RID %0h and no read of that ID outstanding", dn[d], t.id
           ));
      return;
    end
    r = pend[d][idx];
    if (r.txn != t) begin
      fail($sformatf(
           "die %s: R burst for RID %0h completed a later read of that ID before %s",
           dn[d],
           t.id,
           r.text()
           ));
    end
    pend[d].delete(idx);
    if (t.data.size() != t.beats() || t.resp.size() != t.beats() ||
        t.ruser.size() != t.beats()) begin
      fail($sformatf("%s returned %0d beats for ARLEN %0d", r.text(), t.data.size(), t.len));
      return;
    end
    any_slverr = 1'b0;
    foreach (t.resp[i]) begin
      if (t.resp[i] == RESP_SLVERR) begin
        slverr_beats[d]++;
        any_slverr = 1'b1;
      end
    end
    if (any_slverr) slverr_reads[d]++;
    if (r.kind == dnb_ref_exp_resp::RSP_SLVERR) check_local(r, t);
    else if (r.conv == dnb_ref_exp_resp::CONV_SPLIT) check_split(r, t);
    else if (r.conv == dnb_ref_exp_resp::CONV_PLACE) check_placed(r, t);
    else check_forwarded(r, t);
    info($sformatf("R %s done", r.text()), 3);
  endfunction

  // A locally answered read: every beat SLVERR with RDATA 0 (section "AXI rule checks", E4).
  protected function void check_local(dnb_ref_exp_resp r, dnb_axi_txn t);
    foreach (t.data[i]) begin
      if (t.resp[i] != RESP_SLVERR || t.data[i] != '0) begin
        fail($sformatf(
             "%s: beat %0d RRESP %0d RDATA %s, expected SLVERR with RDATA 0",
             r.text(),
             i,
             t.resp[i],
             (t.data[i] == '0) ? "0" : "not 0"
             ));
        return;
      end
    end
  endfunction

  // A forwarded read: the partner's beats; at risk, a prefix of them and then filler beats.
  protected function void check_forwarded(dnb_ref_exp_resp r, dnb_axi_txn t);
    dnb_ref_exp_read e;
    bit filler;
    e = r.rd;
    filler = 1'b0;
    foreach (t.data[i]) begin
      string diff;
      diff = filler ? "filler" : e.beat_diff(i, t.data[i], t.resp[i], t.ruser[i]);
      if (diff == "") continue;
      if (!r.at_risk) begin
        fail($sformatf("%s: R beat %0d:%s", r.text(), i, diff));
        return;
      end
      // At risk: from here on every beat is SLVERR with RDATA and RUSER 0 (E3).
      filler = 1'b1;
      if (t.resp[i] != RESP_SLVERR || t.data[i] != '0 || t.ruser[i] != '0) begin
        fail($sformatf(
             "%s (at risk): R beat %0d neither the partner's beat nor SLVERR with RDATA and %s",
             r.text(),
             i,
             "RUSER 0"
             ));
        return;
      end
    end
    if (filler) begin
      failed_reads[r.die]++;
      if (!e.ar_seen) drop_expected(e);
    end
  endfunction

  // A read of the wider die split into pieces (DW14): beat k carries, in its byte lanes, the bytes
  // the partner's memory returned for its chunks, 0 outside its chunks, with the worst RRESP of
  // those narrow beats and the first one's RUSER, and no beat comes before the partner returned
  // all of its chunks. At risk of a link loss the beats are a prefix of such beats, then SLVERR
  // beats (a piece failed by the loss; their data are not compared).
  protected function void check_split(dnb_ref_exp_resp r, dnb_axi_txn t);
    logic [AXI_DATA_W-1:0] nb[$];
    logic [1:0] rs[$];
    logic [AXI_USER_W-1:0] nu[$];
    logic [AXI_DATA_W-1:0] exp_data[$];
    logic [AXI_DATA_W-1:0] exp_lanes[$];
    logic [1:0] exp_resp[$];
    logic [AXI_USER_W-1:0] exp_user[$];
    bit ok[$];
    bit any_lost;
    bit match;
    foreach (r.rd_pieces[i]) begin
      // A piece's beats count only up to its last; a piece cut short leaves the rest unreturned.
      foreach (r.rd_pieces[i].obs_data[k]) nb.push_back(r.rd_pieces[i].obs_data[k]);
      foreach (r.rd_pieces[i].obs_resp[k]) rs.push_back(r.rd_pieces[i].obs_resp[k]);
      foreach (r.rd_pieces[i].obs_ruser[k]) nu.push_back(r.rd_pieces[i].obs_ruser[k]);
      if (!r.rd_pieces[i].r_done) break;
    end
    void'(dnb_ref_wconv::merge_read_beats(
        r.txn, r.wide_bytes, r.narrow_bytes, nb, rs, nu, exp_data, exp_lanes, exp_resp, exp_user, ok
    ));
    any_lost = 1'b0;
    foreach (t.data[k]) begin
      logic [AXI_DATA_W-1:0] m;
      m = dnb_ref_wconv::lane_data_mask(t, k, r.wide_bytes);
      match = ok[k] && t.resp[k] == exp_resp[k] && ((t.data[k] ^ exp_data[k]) & m) == 0 &&
          (t.data[k] & ~exp_lanes[k]) == 0 && t.ruser[k] === exp_user[k];
      if (match && !any_lost) continue;
      if (r.at_risk) begin
        // From the first beat failed by the loss on, every beat is SLVERR.
        if (t.resp[k] == RESP_SLVERR) begin
          any_lost = 1'b1;
          continue;
        end
        if (any_lost) begin
          fail($sformatf(
               "%s (at risk): R beat %0d RRESP %0d after a beat failed by the link loss",
               r.text(),
               k,
               t.resp[k]
               ));
          return;
        end
      end
      if (!ok[k]) begin
        fail($sformatf("%s: R beat %0d returned before the partner returned its bytes", r.text(), k
             ));
      end else begin
        fail($sformatf(
             "%s: R beat %0d: RRESP %0d/%0d%s%s%s",
             r.text(),
             k,
             t.resp[k],
             exp_resp[k],
             (((t.data[k] ^ exp_data[k]) & m) != 0) ? ", RDATA differs in the beat's byte lanes" :
                 "",
             ((t.data[k] & ~exp_lanes[k]) != 0) ? ", RDATA not 0 outside the beat's chunks" : "",
             (t.ruser[k] !== exp_user[k]) ? ", RUSER not the first narrow beat's" : ""
             ));
      end
      return;
    end
    if (any_lost) begin
      failed_reads[r.die]++;
      foreach (r.rd_pieces[i]) if (!r.rd_pieces[i].ar_seen) drop_expected(r.rd_pieces[i]);
    end
  endfunction

  // A read of the narrower die: beat k carries, in its byte lanes, the bytes of the beat's address
  // from the wide beat the wider die's memory returned, with its RRESP and RUSER; at risk, a prefix
  // of such beats followed by SLVERR beats with RDATA and RUSER 0.
  protected function void check_placed(dnb_ref_exp_resp r, dnb_axi_txn t);
    dnb_ref_exp_read e;
    bit filler;
    e = r.rd;
    filler = 1'b0;
    foreach (t.data[k]) begin
      logic [AXI_DATA_W-1:0] m;
      logic [AXI_DATA_W-1:0] x;
      string diff;
      m = dnb_ref_wconv::lane_data_mask(t, k, r.narrow_bytes);
      diff = "";
      if (filler) begin
        diff = "filler";
      end else if (k >= e.obs_data.size()) begin
        diff = " beat not returned by the partner's memory";
      end else begin
        x = dnb_ref_wconv::place_read_beat(t, k, r.wide_bytes, r.narrow_bytes, e.obs_data[k]);
        if (t.resp[k] !== e.obs_resp[k])
          diff = {diff, $sformatf(" rresp %0d/%0d", t.resp[k], e.obs_resp[k])};
        if (t.ruser[k] !== e.obs_ruser[k]) diff = {diff, " ruser differs"};
        if (((t.data[k] ^ x) & m) != 0) diff = {diff, " rdata differs in the beat's byte lanes"};
      end
      if (diff == "") continue;
      if (!r.at_risk) begin
        fail($sformatf("%s: R beat %0d:%s", r.text(), k, diff));
        return;
      end
      filler = 1'b1;
      if (t.resp[k] != RESP_SLVERR || t.data[k] != '0 || t.ruser[k] != '0) begin
        fail($sformatf(
             "%s (at risk): R beat %0d neither the partner's beat nor SLVERR with RDATA and %s",
             r.text(),
             k,
             "RUSER 0"
             ));
        return;
      end
    end
    if (filler) begin
      failed_reads[r.die]++;
      if (!e.ar_seen) drop_expected(e);
    end
  endfunction

  // A read at risk answered before its AR was seen need not be issued; it may, once.
  protected function void drop_expected(dnb_ref_exp_read e);
    for (int i = 0; i < $size(exp_ar[e.dst_die]); i++) begin
      if (exp_ar[e.dst_die][i] == e) begin
        exp_ar[e.dst_die].delete(i);
        late_ok[e.dst_die].push_back(e);
        break;
      end
    end
  endfunction

  // -------------------------------------------------------------------------------------------
  // Port monitors
  // -------------------------------------------------------------------------------------------
  task run();
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        monitor_s_axi(dd);
        monitor_m_axi(dd);
      join_none
    end
  endtask

  // Die d's subordinate port: AR and R counts; R bursts one at a time (no interleaving by ID).
  protected task monitor_s_axi(int d);
    s_axi_vif_t vif;
    int up;
    int cur_id;
    vif = die[d].s_axi;
    up = 0;
    cur_id = -1;
    forever begin
      @(vif.mon_cb);
      up = (vif.rst_n === 1'b1) ? up + 1 : 0;
      if (up == 0) cur_id = -1;
      if (up > RESET_SETTLE) begin
        if (vif.mon_cb.arvalid === 1'b1 && vif.mon_cb.arready === 1'b1) s_ar[d]++;
        if (vif.mon_cb.rvalid === 1'b1 && vif.mon_cb.rready === 1'b1) begin
          s_r[d]++;
          if (cur_id >= 0 && int'(vif.mon_cb.rid) != cur_id) begin
            fail($sformatf(
                 "die %s subordinate port: R beat of RID %0h inside the burst of RID %0h %s",
                 dn[d],
                 vif.mon_cb.rid,
                 cur_id,
                 "(bursts interleave)"
                 ));
          end
          cur_id = int'(vif.mon_cb.rid);
          if (vif.mon_cb.rlast === 1'b1) begin
            s_rlast[d]++;
            cur_id = -1;
          end
        end
      end
    end
  endtask

  // Die d's manager port: AR order and attributes, tag range and uniqueness, the memory's R beats
  // for each issued read, handshake counts.
  protected task monitor_m_axi(int d);
    m_axi_vif_t vif;
    int limit;
    int tag;
    int up;
    vif = die[d].m_axi;
    limit = die[(d==DIE_A)?DIE_B : DIE_A].cfg.rd_tags;
    up = 0;
    forever begin
      @(vif.mon_cb);
      up = (vif.rst_n === 1'b1) ? up + 1 : 0;
      // A reset of the port forgets every read issued on it.
      if (up == 0) begin
        for (int k = 0; k < $size(issued_any[d]); k++) begin
          issued_any[d][k] = 1'b0;
          issued[d][k] = null;
        end
      end
      if (up > RESET_SETTLE) begin
        if (vif.mon_cb.rvalid === 1'b1 && vif.mon_cb.rready === 1'b1) begin
          m_r[d]++;
          tag = int'(vif.mon_cb.rid);
          if (!issued_any[d][tag]) begin
            fail($sformatf("die %s manager port: R for ID %0h, which is not outstanding", dn[d], tag
                 ));
          end else begin
            if (issued[d][tag] != null) begin
              issued[d][tag].obs_data.push_back(vif.mon_cb.rdata);
              issued[d][tag].obs_resp.push_back(vif.mon_cb.rresp);
              issued[d][tag].obs_ruser.push_back(vif.mon_cb.ruser);
              if (vif.mon_cb.rlast === 1'b1) issued[d][tag].r_done = 1'b1;
            end
            if (vif.mon_cb.rlast === 1'b1) begin
              m_rlast[d]++;
              issued[d][tag] = null;
              issued_any[d][tag] = 1'b0;
            end
          end
        end
        if (vif.mon_cb.arvalid === 1'b1 && vif.mon_cb.arready === 1'b1) begin
          m_ar[d]++;
          tag = int'(vif.mon_cb.arid);
          if (tag >= limit) begin
            fail($sformatf(
                 "die %s manager port: ARID %0h is not a read tag (below %0d)", dn[d], tag, limit));
          end
          if (issued_any[d][tag]) begin
            fail($sformatf(
                 "die %s manager port: ARID %0h issued again while outstanding", dn[d], tag));
          end
          issued_any[d][tag] = 1'b1;
          issued[d][tag] = next_ar(d, vif);
        end
      end
    end
  endtask

  // The AR just seen on die d's manager port must be the oldest forwarded read whose AR has not
  // been seen (reads at risk may have been discarded and are skipped). Returns it.
  protected function dnb_ref_exp_read next_ar(int d, m_axi_vif_t vif);
    string diff;
    while (exp_ar[d].size() > 0) begin
      dnb_ref_exp_read e;
      e = exp_ar[d][0];
      diff = e.ar_diff(
          vif.mon_cb.araddr,
          vif.mon_cb.arlen,
          vif.mon_cb.arsize,
          vif.mon_cb.arburst,
          vif.mon_cb.arlock,
          vif.mon_cb.arcache,
          vif.mon_cb.arprot,
          vif.mon_cb.arqos,
          vif.mon_cb.arregion,
          vif.mon_cb.aruser
      );
      if (diff == "") begin
        if (int'(vif.mon_cb.arid) >= e.tag_limit) begin
          fail($sformatf(
               "die %s manager port: ARID %0h of %s not below %0d",
               dn[d],
               vif.mon_cb.arid,
               e.text(),
               e.tag_limit
               ));
        end
        e.ar_seen = 1'b1;
        e.obs_id  = int'(vif.mon_cb.arid);
        void'(exp_ar[d].pop_front());
        return e;
      end
      if (!e.at_risk) begin
        fail($sformatf(
             "die %s manager port: AR (ID %0h) out of order or wrong: expected %s;%s",
             dn[d],
             vif.mon_cb.arid,
             e.text(),
             diff
             ));
        return null;
      end
      void'(exp_ar[d].pop_front());
    end
    for (int i = 0; i < $size(late_ok[d]); i++) begin
      if (late_ok[d][i].ar_diff(
              vif.mon_cb.araddr,
              vif.mon_cb.arlen,
              vif.mon_cb.arsize,
              vif.mon_cb.arburst,
              vif.mon_cb.arlock,
              vif.mon_cb.arcache,
              vif.mon_cb.arprot,
              vif.mon_cb.arqos,
              vif.mon_cb.arregion,
              vif.mon_cb.aruser
          ) == "") begin
        late_reads++;
        late_ok[d].delete(i);
        return null;
      end
    end
    fail($sformatf(
         "die %s manager port: AR (ID %0h addr 0x%0h) with no forwarded read expected",
         dn[d],
         vif.mon_cb.arid,
         vif.mon_cb.araddr
         ));
    return null;
  endfunction

  // -------------------------------------------------------------------------------------------
  // End of test
  // -------------------------------------------------------------------------------------------
  function bit busy();
    foreach (die[d]) begin
      if (pend[d].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function int pending_count();
    int n;
    n = 0;
    foreach (die[d]) n += pend[d].size();
    return n;
  endfunction

  function void list_pending();
    foreach (die[d]) begin
      for (int i = 0; i < $size(pend[d]); i++) begin
        if (i < MAX_LISTED) $display("%s: no R burst yet: %s", name, pend[d][i].text());
      end
    end
  endfunction

  function void report();
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      info($sformatf(
           "%s->%s: %0d reads accepted, %0d issued at %s (%0d R beats), %0d R bursts at %s %s",
           dn[d],
           dn[o],
           requests[d],
           m_ar[o],
           dn[o],
           m_r[o],
           responses[d],
           dn[d],
           $sformatf(
               "(%0d SLVERR beats, %0d failed by link loss)", slverr_beats[d], failed_reads[d]
           )
           ));
    end
    if (busy()) begin
      list_pending();
      fail("read responses missing at the end of the test");
    end
    foreach (die[d]) begin
      if (s_ar[d] != requests[d]) begin
        fail($sformatf(
             "die %s: %0d AR handshakes on s_axi, the model saw %0d reads",
             dn[d],
             s_ar[d],
             requests[d]
             ));
      end
      if (s_rlast[d] != responses[d]) begin
        fail($sformatf(
             "die %s: %0d R beats with RLAST on s_axi, the agent reported %0d bursts",
             dn[d],
             s_rlast[d],
             responses[d]
             ));
      end
      if (m_rlast[d] != m_ar[d] && !port_was_reset[d]) begin
        fail($sformatf(
             "die %s: %0d AR and %0d R beats with RLAST on m_axi", dn[d], m_ar[d], m_rlast[d]));
      end
      for (int i = 0; i < $size(exp_ar[d]); i++) begin
        if (!exp_ar[d][i].at_risk) begin
          fail($sformatf(
               "die %s: forwarded read never issued on m_axi: %s", dn[d], exp_ar[d][i].text()));
          break;
        end
      end
    end
  endfunction

endclass
