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
// Link view: LINK_USABLE, LINK_NOT_USABLE, or LINK_CHANGING (a request or transfer accepted then
// is at risk: either outcome is legal). link_lost() tells the sinks that the link dropped.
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
  protected dnb_ref_sink sinks[$];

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

  // The link dropped: every outstanding request is at risk; later writes are answered locally
  // until the test sets the link usable again.
  function void link_lost();
    losses++;
    link_view = LINK_NOT_USABLE;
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
    if (r.rule == 0 && link_view != LINK_NOT_USABLE &&
        cfg[DIE_A].axi_data_w == cfg[DIE_B].axi_data_w) begin
      r.kind = dnb_ref_exp_resp::RSP_PARTNER;
      r.wr = expected_write(die, r.seq, t);
      r.wr.at_risk = r.at_risk;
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
    if (r.rule == 0 && link_view != LINK_NOT_USABLE &&
        cfg[DIE_A].axi_data_w == cfg[DIE_B].axi_data_w) begin
      r.kind = dnb_ref_exp_resp::RSP_PARTNER;
      r.rd = expected_read(die, r.seq, t);
      r.rd.at_risk = r.at_risk;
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
    dnb_ref_exp_stream e;
    int o;
    o = (die == DIE_A) ? DIE_B : DIE_A;
    streams_accepted[die]++;
    if (link_view == LINK_NOT_USABLE || cfg[DIE_A].axi_data_w != cfg[DIE_B].axi_data_w) begin
      streams_discarded[die]++;
      return;
    end
    e = new();
    e.src_die = die;
    e.dst_die = o;
    e.seq = streams_expected[die]++;
    e.at_risk = (link_view == LINK_CHANGING);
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
    r.dst_die = (die == DIE_A) ? DIE_B : DIE_A;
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
    w.dst_die = (die == DIE_A) ? DIE_B : DIE_A;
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
