// dnb_ref_model: transaction-level reference model of the whole link for AXI4 writes and reads and
// AXI4-Stream transfers, written from the chapter "Protocol layer". For each write or read accepted
// on die X's subordinate port (reported by the manager agent at the AW or AR handshake,
// write_accepted(), read_accepted()) it predicts:
//   - whether the request is forwarded: yes when the link is usable at acceptance (link view set
//     by the test, and equal axi_data_w on both dies) and no AXI rule is broken (section "AXI
//     rule checks"); otherwise it is answered locally with SLVERR;
//   - for a forwarded write, the write at die Y's manager port: every AW attribute and every beat
//     (data, strobes, WUSER) unchanged (strobe compression is lossless), AWID a tag below X's
//     wr_tags; for a forwarded read, the read at Y's manager port with every AR attribute
//     unchanged and ARID a tag below X's rd_tags;
//   - the response at X: one B with the original AWID, BRESP from Y's memory or SLVERR; or one R
//     burst of ARLEN + 1 beats with the original ARID, RLAST on the last, each beat's RDATA, RRESP
//     and RUSER as Y's memory returned it, or SLVERR with RDATA 0.
// For each stream transfer accepted on X's s_axis (stream_accepted()) it predicts, while the link
// is usable, the same transfer at Y's m_axis (TID, TDEST, TUSER truncated to both dies' widths),
// in acceptance order; while it is not usable, nothing (the transfer is discarded, S4).
// Predictions go to the connected sinks (the scoreboard) in acceptance order per die. The model
// predicts no tag values, no order across IDs and no timing ("Reference model notes").
// Mixed pair (section "Data-width conversion"): when the two data widths differ and can be
// converted, a request is forwarded as on an equal pair, converted on the wider die
// (dnb_ref_wconv): a request of the wider die reaches the partner as its pieces, in compact form,
// with one merged B or the packed R beats for the original; a request of the narrower die reaches
// the wider die's manager port with its attributes unchanged and its data placed by address. A
// stream transfer of the wider die reaches the partner as its pieces of the partner's width (empty
// pieces not sent, TLAST on the last piece sent); transfers of the narrower die are packed into
// full-width transfers per TID and TDEST (pack state per source die). Widths that cannot be
// converted answer every request SLVERR and discard every stream transfer.
// Link view: LINK_USABLE, LINK_NOT_USABLE, or LINK_CHANGING (a request or transfer accepted then
// is at risk: either outcome is legal). link_lost() tells the sinks that the link dropped.
// Near-end loopback (chapter "Logical PHY", "Loopback"; set_loopback()): a looped die is its own
// partner, so its requests and transfers are expected at its own manager port and m_axis.
class dnb_ref_model extends dnb_component;

  typedef enum int {
    LINK_USABLE,
    LINK_NOT_USABLE,
    LINK_CHANGING
  } link_view_e;

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] BURST_RSVD = 2'd3;
  localparam int BOUNDARY_4K = 4096;

  dnb_pkg::cfg_t cfg[NUM_DIES];
  string dn[NUM_DIES] = '{"A", "B"};  // die names, for messages
  link_view_e link_view = LINK_NOT_USABLE;
  bit looped[NUM_DIES] = '{default: 1'b0};  // die in near-end loopback: its own partner
  longint accepted[NUM_DIES] = '{default: 0};
  longint forwarded[NUM_DIES] = '{default: 0};
  longint answered_locally[NUM_DIES] = '{default: 0};
  longint reads_accepted[NUM_DIES] = '{default: 0};
  longint reads_forwarded[NUM_DIES] = '{default: 0};
  longint reads_local[NUM_DIES] = '{default: 0};
  longint streams_accepted[NUM_DIES] = '{default: 0};
  longint streams_expected[NUM_DIES] = '{default: 0};
  longint streams_discarded[NUM_DIES] = '{default: 0};
  longint losses = 0;
  longint pieces_expected[NUM_DIES] = '{default: 0};  // AXI4 pieces predicted at the partner
  longint stream_pieces[NUM_DIES] = '{default: 0};  // stream pieces predicted at the partner
  protected dnb_ref_sink sinks[$];
  // Stream packing of transfers from a narrower die: the partial transfer per source die.
  protected dnb_axis_txn pack_acc[NUM_DIES];
  protected int pack_count[NUM_DIES] = '{default: 0};
  protected bit pack_at_risk[NUM_DIES] = '{default: 1'b0};

  function new(string name, dnb_pkg::cfg_t cfg_a, dnb_pkg::cfg_t cfg_b);
    super.new(name);
    cfg[DIE_A] = cfg_a;
    cfg[DIE_B] = cfg_b;
  endfunction

  function void connect(dnb_ref_sink s);
    sinks.push_back(s);
  endfunction

  // The test's view of the link (both directions share one link state).
  function void set_link_view(link_view_e v);
    link_view = v;
    info($sformatf("link view %s", v.name()), 2);
  endfunction

  // Near-end loopback of die (LINK_CTRL.LOOPBACK) on or off.
  function void set_loopback(int die, bit on);
    looped[die] = on;
    info($sformatf("die %s loopback %0d", dn[die], on), 2);
  endfunction

  // The die that receives what die sends: the other die, or die itself in loopback.
  function int partner(int die);
    if (looped[die]) return die;
    return (die == DIE_A) ? DIE_B : DIE_A;
  endfunction

  // The link dropped: every outstanding request is at risk; later writes are answered locally
  // until the test sets the link usable again.
  function void link_lost();
    losses++;
    link_view = LINK_NOT_USABLE;
    // A partial packed transfer may be delivered as it stands (TLAST 0) or lost: at risk.
    foreach (pack_acc[d]) begin
      if (pack_acc[d] != null) emit_stream(d, pack_acc[d], 1'b1, 1'b1);
      pack_acc[d] = null;
    end
    foreach (sinks[i]) sinks[i].link_lost();
  endfunction

  // AXI rule broken by a request on a port of data_w bits (section "AXI rule checks"), 0 if none.
  static function int axi_rule(logic [1:0] burst, logic [7:0] len, logic [2:0] size,
                               logic [AXI_ADDR_W-1:0] addr, int data_w);
    int bytes;
    logic [11:0] offset;
    longint span;
    bytes = 1 << size;
    if (burst == BURST_RSVD) return 1;
    if (burst == BURST_WRAP && (!(len inside {8'd1, 8'd3, 8'd7, 8'd15}) ||
                                (addr & unsigned'(AXI_ADDR_W'(bytes - 1))) != 0)) begin
      return 2;
    end
    if ((burst == BURST_FIXED || burst == BURST_WRAP) && len > 8'd15) return 3;
    if (bytes > data_w / 8) return 4;
    if (burst == BURST_INCR) begin
      offset = addr[11:0] & ~unsigned'(12'(bytes - 1));
      span   = longint'(offset) + (longint'(len) + 1) * longint'(bytes);
      if (span > longint'(BOUNDARY_4K)) return 5;
    end
    return 0;
  endfunction

  // A write accepted on die's subordinate port (AW handshake).
  function void write_accepted(int die, dnb_axi_txn t);
    dnb_ref_exp_resp r;
    r = new();
    r.die = die;
    r.id = int'(t.id);
    r.seq = accepted[die]++;
    r.txn = t;
    r.accept_time = $realtime;
    r.rule = axi_rule(t.burst, t.len, t.size, t.addr, cfg[die].axi_data_w);
    r.at_risk = (link_view == LINK_CHANGING);
    if (t.data.size() != int'(t.len) + 1 || t.strb.size() != int'(t.len) + 1 ||
        t.wuser.size() != int'(t.len) + 1) begin
      fail($sformatf(
           "die %s write AWID %0h: %0d data, %0d strobe, %0d WUSER beats for AWLEN %0d",
           dn[die],
           t.id,
           t.data.size(),
           t.strb.size(),
           t.wuser.size(),
           t.len
           ));
    end
    if (r.rule == 0 && link_view != LINK_NOT_USABLE && route_usable(die)) begin
      r.kind = dnb_ref_exp_resp::RSP_PARTNER;
      r.wr = expected_write(die, r.seq, t);
      r.wr.at_risk = r.at_risk;
      convert_write(r, t);
      forwarded[die]++;
    end else begin
      r.kind = dnb_ref_exp_resp::RSP_SLVERR;
      r.wr   = null;
      answered_locally[die]++;
    end
    info({"accepted ", r.text()}, 3);
    foreach (sinks[i]) sinks[i].expect_request(r);
  endfunction

  // A read accepted on die's subordinate port (AR handshake).
  function void read_accepted(int die, dnb_axi_txn t);
    dnb_ref_exp_resp r;
    r = new();
    r.die = die;
    r.is_read = 1'b1;
    r.id = int'(t.id);
    r.seq = reads_accepted[die]++;
    r.txn = t;
    r.accept_time = $realtime;
    r.rule = axi_rule(t.burst, t.len, t.size, t.addr, cfg[die].axi_data_w);
    r.at_risk = (link_view == LINK_CHANGING);
    r.wr = null;
    if (r.rule == 0 && link_view != LINK_NOT_USABLE && route_usable(die)) begin
      r.kind = dnb_ref_exp_resp::RSP_PARTNER;
      r.rd = expected_read(die, r.seq, t);
      r.rd.at_risk = r.at_risk;
      convert_read(r, t);
      reads_forwarded[die]++;
    end else begin
      r.kind = dnb_ref_exp_resp::RSP_SLVERR;
      r.rd   = null;
      reads_local[die]++;
    end
    info({"accepted ", r.text()}, 3);
    foreach (sinks[i]) sinks[i].expect_request(r);
  endfunction

  // A stream transfer accepted on die's s_axis.
  function void stream_accepted(int die, dnb_axis_txn t);
    int o;
    o = partner(die);
    streams_accepted[die]++;
    if (link_view == LINK_NOT_USABLE || !route_usable(die)) begin
      streams_discarded[die]++;
      pack_acc[die] = null;
      return;
    end
    if (cfg[die].axi_data_w > cfg[o].axi_data_w) begin
      split_stream(die, t);
      return;
    end
    if (cfg[die].axi_data_w < cfg[o].axi_data_w) begin
      pack_stream(die, t);
      return;
    end
    emit_stream(die, t, link_view == LINK_CHANGING, 1'b0);
  endfunction

  // Expect transfer t at the partner of die (header fields truncated to both dies' widths).
  protected function void emit_stream(int die, dnb_axis_txn t, bit at_risk, bit kept_only);
    dnb_ref_exp_stream e;
    int o;
    o = partner(die);
    e = new();
    e.src_die = die;
    e.dst_die = o;
    e.seq = streams_expected[die]++;
    e.at_risk = at_risk;
    e.kept_only = kept_only;
    e.accept_time = $realtime;
    e.t = t.copy();
    // Header fields: low bits of the sender's ports, truncated to the receiver's (S1, S2).
    e.t.tid = t.tid & AXIS_ID_W'(field_mask(min_int(cfg[die].axis_id_w, cfg[o].axis_id_w)));
    e.t.tdest = t.tdest &
        AXIS_DEST_W'(field_mask(min_int(cfg[die].axis_dest_w, cfg[o].axis_dest_w)));
    e.t.tuser = t.tuser &
        AXIS_USER_W'(field_mask(min_int(cfg[die].axis_user_w, cfg[o].axis_user_w)));
    foreach (sinks[i]) sinks[i].expect_stream(e);
  endfunction

  // A transfer of the wider die: its pieces of the partner's width, byte lanes [k*P, (k+1)*P),
  // TKEEP and TSTRB per piece, TID, TDEST and TUSER on each; a piece with no byte kept is not sent,
  // TLAST goes on the last piece sent, and a TLAST transfer with no byte kept sends its last piece
  // with TKEEP 0 to carry TLAST.
  protected function void split_stream(int die, dnb_axis_txn t);
    int o;
    int p;
    int n;
    int last_sent;
    dnb_axis_txn q[$];
    o = partner(die);
    p = cfg[o].axi_data_w / 8;
    n = cfg[die].axi_data_w / cfg[o].axi_data_w;
    last_sent = -1;
    for (int k = 0; k < n; k++) begin
      dnb_axis_txn x;
      x = t.copy();
      x.data = (t.data >> (8 * p * k)) & dnb_ref_wconv::narrow_data_mask(p);
      x.keep = (t.keep >> (p * k)) & dnb_ref_wconv::narrow_strb_mask(p);
      x.strb = (t.strb >> (p * k)) & dnb_ref_wconv::narrow_strb_mask(p);
      x.last = 1'b0;
      if (x.keep != 0) q.push_back(x);
      else if (k == n - 1 && t.last && q.size() == 0) q.push_back(x);
    end
    if (q.size() == 0) return;
    q[$].last = t.last;
    foreach (q[i]) begin
      stream_pieces[die]++;
      emit_stream(die, q[i], link_view == LINK_CHANGING, 1'b1);
    end
  endfunction

  // A transfer of the narrower die: packed with the earlier ones of its TID and TDEST into a
  // full-width transfer (piece k in byte lanes [k*P, (k+1)*P)), sent at TLAST or when full; a
  // transfer of another TID or TDEST first sends the partial transfer (TKEEP of the filled pieces
  // only, TLAST 0). TUSER is that of the first piece.
  protected function void pack_stream(int die, dnb_axis_txn t);
    int o;
    int p;
    int n;
    o = partner(die);
    p = cfg[die].axi_data_w / 8;
    n = cfg[o].axi_data_w / cfg[die].axi_data_w;
    if (pack_acc[die] != null &&
        (pack_acc[die].tid != t.tid || pack_acc[die].tdest != t.tdest)) begin
      emit_stream(die, pack_acc[die], pack_at_risk[die], 1'b1);
      pack_acc[die] = null;
    end
    if (pack_acc[die] == null) begin
      pack_acc[die] = t.copy();
      pack_acc[die].data = '0;
      pack_acc[die].keep = '0;
      pack_acc[die].strb = '0;
      pack_acc[die].last = 1'b0;
      pack_count[die] = 0;
      pack_at_risk[die] = 1'b0;
    end
    pack_acc[die].data |= (t.data & dnb_ref_wconv::narrow_data_mask(
        p
    )) << (8 * p * pack_count[die]);
    pack_acc[die].keep |= (t.keep & dnb_ref_wconv::narrow_strb_mask(p)) << (p * pack_count[die]);
    pack_acc[die].strb |= (t.strb & dnb_ref_wconv::narrow_strb_mask(p)) << (p * pack_count[die]);
    pack_count[die]++;
    pack_at_risk[die] |= (link_view == LINK_CHANGING);
    if (t.last || pack_count[die] == n) begin
      pack_acc[die].last = t.last;
      emit_stream(die, pack_acc[die], pack_at_risk[die], 1'b1);
      pack_acc[die] = null;
    end
  endfunction

  // Whether die's traffic can reach its partner (the other die, or die itself in loopback): equal
  // or convertible data widths.
  function bit route_usable(int die);
    return dnb_ref_wconv::convertible(cfg[die].axi_data_w, cfg[partner(die)].axi_data_w);
  endfunction

  // Partial packed transfers the model still holds (the packing waits for more pieces).
  function int pack_pending();
    int n;
    n = 0;
    foreach (pack_acc[d]) if (pack_acc[d] != null) n++;
    return n;
  endfunction

  // A forwarded write on a mixed pair: its pieces (wider requester) or its placed beats.
  protected function void convert_write(dnb_ref_exp_resp r, dnb_axi_txn t);
    int o;
    int src_b;
    int dst_b;
    o = partner(r.die);
    src_b = cfg[r.die].axi_data_w / 8;
    dst_b = cfg[o].axi_data_w / 8;
    if (src_b == dst_b) return;
    r.wide_bytes   = (src_b > dst_b) ? src_b : dst_b;
    r.narrow_bytes = (src_b > dst_b) ? dst_b : src_b;
    if (src_b < dst_b) begin
      r.conv = dnb_ref_exp_resp::CONV_PLACE;
      dnb_ref_wconv::place_write(t, dst_b, src_b, r.wr);
      return;
    end
    r.conv = dnb_ref_exp_resp::CONV_SPLIT;
    dnb_ref_wconv::split_write(t, src_b, dst_b, r.wr_pieces);
    foreach (r.wr_pieces[i]) begin
      r.wr_pieces[i].src_die = r.wr.src_die;
      r.wr_pieces[i].dst_die = r.wr.dst_die;
      r.wr_pieces[i].seq = r.wr.seq;
      r.wr_pieces[i].src_id = r.wr.src_id;
      // Toward a narrower partner only tags below the partner's RSP_HDR pool (DW15).
      r.wr_pieces[i].tag_limit = min_int(cfg[r.die].wr_tags, cfg[o].pool_rsp_hdr);
      r.wr_pieces[i].at_risk = r.wr.at_risk;
      pieces_expected[r.die]++;
    end
    r.wr = r.wr_pieces[0];
  endfunction

  // A forwarded read on a mixed pair: its pieces (wider requester), or unchanged (narrower).
  protected function void convert_read(dnb_ref_exp_resp r, dnb_axi_txn t);
    int o;
    int src_b;
    int dst_b;
    o = partner(r.die);
    src_b = cfg[r.die].axi_data_w / 8;
    dst_b = cfg[o].axi_data_w / 8;
    if (src_b == dst_b) return;
    r.wide_bytes   = (src_b > dst_b) ? src_b : dst_b;
    r.narrow_bytes = (src_b > dst_b) ? dst_b : src_b;
    if (src_b < dst_b) begin
      r.conv = dnb_ref_exp_resp::CONV_PLACE;
      return;
    end
    r.conv = dnb_ref_exp_resp::CONV_SPLIT;
    dnb_ref_wconv::split_read(t, src_b, dst_b, r.rd_pieces);
    foreach (r.rd_pieces[i]) begin
      r.rd_pieces[i].src_die = r.rd.src_die;
      r.rd_pieces[i].dst_die = r.rd.dst_die;
      r.rd_pieces[i].seq = r.rd.seq;
      r.rd_pieces[i].src_id = r.rd.src_id;
      r.rd_pieces[i].tag_limit = min_int(cfg[r.die].rd_tags, cfg[o].pool_rsp_hdr);
      r.rd_pieces[i].at_risk = r.rd.at_risk;
      pieces_expected[r.die]++;
    end
    r.rd = r.rd_pieces[0];
  endfunction

  static function longint unsigned field_mask(int bits);
    return (bits >= 64) ? '1 : ((64'(1) << bits) - 1);
  endfunction

  static function int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // The read the partner's manager port must issue for a forwarded read.
  protected function dnb_ref_exp_read expected_read(int die, longint seq, dnb_axi_txn t);
    dnb_ref_exp_read r;
    r = new();
    r.src_die = die;
    r.dst_die = partner(die);
    r.seq = seq;
    r.src_id = int'(t.id);
    r.tag_limit = cfg[die].rd_tags;
    r.addr = t.addr;
    r.len = t.len;
    r.size = t.size;
    r.burst = t.burst;
    r.lock = t.lock;
    r.cache = t.cache;
    r.prot = t.prot;
    r.qos = t.qos;
    r.region = t.region;
    r.user = t.user;
    return r;
  endfunction

  // The write the partner's manager port must issue for a forwarded write.
  protected function dnb_ref_exp_write expected_write(int die, longint seq, dnb_axi_txn t);
    dnb_ref_exp_write w;
    w = new();
    w.src_die = die;
    w.dst_die = partner(die);
    w.seq = seq;
    w.src_id = int'(t.id);
    w.tag_limit = cfg[die].wr_tags;
    w.addr = t.addr;
    w.len = t.len;
    w.size = t.size;
    w.burst = t.burst;
    w.lock = t.lock;
    w.cache = t.cache;
    w.prot = t.prot;
    w.qos = t.qos;
    w.region = t.region;
    w.user = t.user;
    foreach (t.data[i]) w.data.push_back(t.data[i]);
    foreach (t.strb[i]) w.strb.push_back(t.strb[i]);
    foreach (t.wuser[i]) w.wuser.push_back(t.wuser[i]);
    return w;
  endfunction

  virtual function void report();
    foreach (accepted[d]) begin
      info($sformatf(
           "die %s: %0d writes accepted, %0d forwarded, %0d answered locally",
           dn[d],
           accepted[d],
           forwarded[d],
           answered_locally[d]
           ));
      info($sformatf(
           "die %s: %0d reads accepted, %0d forwarded, %0d answered locally; %0d stream %s",
           dn[d],
           reads_accepted[d],
           reads_forwarded[d],
           reads_local[d],
           streams_accepted[d],
           $sformatf(
               "transfers accepted, %0d expected at the partner, %0d discarded",
               streams_expected[d],
               streams_discarded[d]
           )
           ));
    end
  endfunction

endclass
