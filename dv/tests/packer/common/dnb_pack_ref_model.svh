// dnb_pack_ref_model: reference model of the message unit stream and the packing rules,
// written from the specification chapters "Flit and message formats" (message unit stream,
// packing rules) and "Protocol layer" (section "Packing and unpacking", arbitration and stream
// order).
// Stream: the messages taken by the packer, in handshake order; of two taken in one cycle either
//   order (the order of the places: first place, then second place). Each flit taken on the
//   FDI is re-parsed from unit 0 with the message in progress carried across flits (lengths from
//   the header unit), and every message is compared whole with the message that was taken.
// Per flit: units outside the payload zero; at most 4 headers, 2 ends per class, 1 credit return;
//   no reserved type; a PAD unit only at a header position with the rest of the flit zero; no
//   empty flit.
// Per cycle: at most two messages taken; none while the link is down; a waiting credit return
//   passed over in fewer than CRED_WAIT_MAX cycles that take a message (its wait bound).
// Work conservation: a flit that ends in PAD with fewer than 4 headers is legal only if (a) no
//   input was valid from the cycle after its last message was taken until the partial timeout
//   had passed (then it must not leave before the timeout, nor be held once the FDI is ready), or
//   (b) at the handshake of the next message no waiting message could have been placed in it
//   within 2 ends per class and 1 credit return (a credit return kept out has priority).
// Arbitration: in cycles where every class of stat_mask waits, the first message of the cycle in
//   the stream took the first place (the weighted grant, or the place passed on); the counts per
//   class are compared with the programmed weights by the test, overall and per window.
class dnb_pack_ref_model;

  typedef logic [dnb_pack_tb_defs_pkg::FDIU*64-1:0] beat_t;

  // One cycle of packer inputs as seen by the test bench.
  typedef struct packed {
    logic [3:0]      valid;
    logic [3:0]      taken;
    logic [3:0][4:0] len;
    logic            trdy;
    logic            xfer;
    logic            stats;
    logic            run;
  } hist_t;

  // A transferred flit that ends in PAD with fewer than 4 headers, waiting for its check of work
  // conservation.
  typedef struct {
    longint     flit_no;
    longint     xfer;
    int         off;
    int         hdrs;
    int         ends[4];
    bit         cred;
    longint     t_last;
    logic [3:0] last_mask;
    int         timeout;
    bit         have_next;
    longint     t_next;
    int         next_cls;
    int         next_len;
  } pad_flit_t;

  dnb_pack_cfg        cfg;
  hist_t              hist                                                                 [$];
  dnb_pack_msg        pend                                                                 [$];
  pad_flit_t          pad_q                                                                [$];
  dnb_pack_msg        cur;
  logic        [63:0] cur_units                                                            [$];
  int                 cur_need;
  bit                 broken;
  bit                 last_flit_pad;
  longint             flit_no;
  longint             need_next_flit;
  longint             last_stat_cycle;
  longint             stat_grants                                                          [4];
  logic        [ 3:0] stat_mask;
  longint             stat_cycles;
  int                 cred_wait;
  int                 cred_wait_max;
  longint             cred_taken;
  longint             cred_at_bound;
  longint             cred_second;  // credit returns that took the second place of a cycle
  // Windows of win_len counted first places (0: none), the counts per class of each.
  typedef int win_t[4];
  int     win_len;
  int     win_n;
  win_t   win_cnt;
  win_t   win_q          [$];
  longint full_flits;
  longint pad_flits;
  longint hdr_limit_pads;
  longint timeout_pads;
  longint forced_pads;
  longint cross_msgs;
  longint parsed;

  function new(dnb_pack_cfg test_cfg);
    cfg             = test_cfg;
    cur             = null;
    cur_need        = 0;
    broken          = 1'b0;
    last_flit_pad   = 1'b0;
    flit_no         = 0;
    need_next_flit  = -1;
    last_stat_cycle = -1;
    stat_grants     = '{0, 0, 0, 0};
    stat_mask       = 4'b0111;
    stat_cycles     = 0;
    cred_wait       = 0;
    cred_wait_max   = 0;
    cred_taken      = 0;
    cred_at_bound   = 0;
    cred_second     = 0;
    win_len         = 0;
    win_n           = 0;
    win_cnt         = '{0, 0, 0, 0};
    full_flits      = 0;
    pad_flits       = 0;
    hdr_limit_pads  = 0;
    timeout_pads    = 0;
    forced_pads     = 0;
    cross_msgs      = 0;
    parsed          = 0;
    hist.push_back(hist_t'(0));  // cycle 0
  endfunction

  function bit idle();
    return pend.size() == 0 && cur == null;
  endfunction

  function void clear_stats();
    stat_grants   = '{0, 0, 0, 0};
    stat_cycles   = 0;
    cred_wait_max = 0;
    cred_taken    = 0;
    cred_at_bound = 0;
    cred_second   = 0;
    win_n         = 0;
    win_cnt       = '{0, 0, 0, 0};
    win_q.delete();
  endfunction

  function void win_note(int cls);
    win_cnt[cls]++;
    win_n++;
    if (win_n == win_len) begin
      win_q.push_back(win_cnt);
      win_cnt = '{0, 0, 0, 0};
      win_n   = 0;
    end
  endfunction

  function void accept(dnb_pack_msg m);
    pend.push_back(m);
  endfunction

  // Link down: the stream restarts empty (the test only takes the link down when it is idle).
  function void reset_stream();
    if (!idle()) dnb_pack_log::error("model: link down with messages in the stream");
    pend.delete();
    cur            = null;
    need_next_flit = -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-cycle checks of the packer inputs
  // ---------------------------------------------------------------------------------------------

  function void add_cycle(longint cycle, hist_t h);
    int n;
    if (longint'(hist.size()) != cycle) dnb_pack_log::error("model: history out of step");
    hist.push_back(h);
    n = 0;
    for (int c = 0; c < 4; c++) n += int'(h.taken[c]);
    if (n > 2) dnb_pack_log::error($sformatf("packer took %0d messages in one cycle", n));
    if (!h.run && h.taken != 4'b0) dnb_pack_log::error("packer took a message while link down");
    if (h.stats && (h.valid & stat_mask) == stat_mask) stat_cycles++;
    check_cred_wait(h);
  endfunction

  // Wait of a credit return in cycles that take a message: passed over in at most
  // CRED_WAIT_MAX - 1 of them. The wait of a return taken counts the cycle that took it.
  function void check_cred_wait(hist_t h);
    if (!h.valid[3]) begin
      cred_wait = 0;
      return;
    end
    if (h.taken == 4'b0) return;
    cred_wait++;
    if (h.taken[3]) begin
      if (cred_wait > cred_wait_max) cred_wait_max = cred_wait;
      if (cred_wait == dnb_pack_cfg::CRED_WAIT_MAX) cred_at_bound++;
      cred_taken++;
      cred_wait = 0;
    end else if (cred_wait >= dnb_pack_cfg::CRED_WAIT_MAX) begin
      dnb_pack_log::error($sformatf(
                          "credit return passed over in %0d cycles that took a message (bound %0d)",
                          cred_wait,
                          dnb_pack_cfg::CRED_WAIT_MAX - 1
                          ), "arbitration");
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stream re-parse
  // ---------------------------------------------------------------------------------------------

  function dnb_pack_msg match(int cls, logic [63:0] hdr);
    longint      gc;
    int          idx;
    dnb_pack_msg m;
    hist_t       hh;
    if (pend.size() == 0) begin
      dnb_pack_log::error($sformatf("stream: header %h but no message waits to be sent", hdr));
      return null;
    end
    gc  = pend[0].accept_cycle;
    idx = -1;
    for (int i = 0; i < pend.size() && pend[i].accept_cycle == gc; i++) begin
      if (pend[i].cls == cls) idx = i;
    end
    if (idx < 0) begin
      dnb_pack_log::error($sformatf(
                          "stream: header %h (%s) but next to send is %s",
                          hdr,
                          dnb_pack_cfg::class_name(
                              cls
                          ),
                          pend[0].describe()
                          ));
      return null;
    end
    m = pend[idx];
    pend.delete(idx);
    if (m.unit_q[0] !== hdr) begin
      dnb_pack_log::error($sformatf("stream: header %h, expected %s", hdr, m.describe()));
    end
    if (gc != last_stat_cycle) begin
      // First message of its cycle: the first place.
      last_stat_cycle = gc;
      hh              = hist[gc];
      if (hh.stats && (hh.valid & stat_mask) == stat_mask && stat_mask[cls]) begin
        stat_grants[cls]++;
        if (win_len > 0) win_note(cls);
      end
    end else if (cls == dnb_pack_cfg::CLS_CRED) begin
      cred_second++;
    end
    return m;
  endfunction

  function void finish(dnb_pack_msg m, longint plc);
    parsed++;
    m.pl_cycle = plc;
    if (cur_units.size() != m.len()) begin
      dnb_pack_log::error($sformatf(
                          "stream: %0d units parsed for %s", cur_units.size(), m.describe()));
      return;
    end
    for (int k = 0; k < m.len(); k++) begin
      if (cur_units[k] !== m.unit_q[k]) begin
        dnb_pack_log::error(
            $sformatf(
            "stream: unit %0d is %h, expected %h, in %s", k, cur_units[k], m.unit_q[k], m.describe()
            ));
        return;
      end
    end
  endfunction

  function void parse_flit(longint x, beat_t d);
    int                 p;
    int                 u;
    int                 n;
    int                 hdrs;
    int                 ends   [4];
    int                 pad_at;
    int                 len;
    int                 cls;
    bit                 any;
    logic        [63:0] h;
    dnb_pack_msg        m;
    dnb_pack_msg        last;
    dnb_pack_msg        in_flit[$];
    longint             plc;
    pad_flit_t          e;
    last_flit_pad = 1'b0;
    if (broken) return;
    flit_no++;
    p      = cfg.payload_units;
    plc    = x + longint'(cfg.pl_latency);
    u      = 0;
    hdrs   = 0;
    ends   = '{0, 0, 0, 0};
    pad_at = -1;
    any    = 1'b0;
    last   = null;
    for (int k = p; k < cfg.fdi_units; k++) begin
      if (d[64*k+:64] !== 64'd0) begin
        dnb_pack_log::error(
            $sformatf(
            "flit %0d: unit %0d outside the %s payload is %h", flit_no, k, cfg.fmt_name, d[64*k+:64]
            ));
      end
    end
    // Continuation of the message in progress
    if (cur != null) begin
      n = (cur_need < p) ? cur_need : p;
      for (int k = 0; k < n; k++) cur_units.push_back(d[64*k+:64]);
      u = n;
      cur_need -= n;
      any = 1'b1;
      if (cur_need == 0) begin
        finish(cur, plc);
        ends[cur.cls]++;
        last = cur;
        in_flit.push_back(cur);
        cur = null;
      end
    end
    // Headers
    while (u < p) begin
      h = d[64*u+:64];
      if (h[3:0] == 4'd0) begin
        pad_at = u;
        for (int k = u; k < p; k++) begin
          if (d[64*k+:64] !== 64'd0) begin
            dnb_pack_log::error(
                $sformatf("flit %0d: PAD at unit %0d but unit %0d is %h", flit_no, u, k, d[64*k+:64]
                ));
            break;
          end
        end
        break;
      end
      if (h[3] == 1'b1) begin
        dnb_pack_log::error($sformatf("flit %0d: reserved type at unit %0d: %h", flit_no, u, h));
        broken = 1'b1;
        return;
      end
      hdrs++;
      if (hdrs > 4) begin
        dnb_pack_log::error($sformatf(
                            "flit %0d: fifth header at unit %0d (at most 4 headers)", flit_no, u));
      end
      cls = cfg.msg_class(h[3:0]);
      len = cfg.msg_len(h);
      m   = match(cls, h);
      if (m == null) begin
        broken = 1'b1;
        return;
      end
      note_next(m);
      any = 1'b1;
      n   = (len < p - u) ? len : p - u;
      cur_units.delete();
      for (int k = 0; k < n; k++) cur_units.push_back(d[64*(u+k)+:64]);
      u += n;
      if (n == len) begin
        finish(m, plc);
        ends[cls]++;
        last = m;
        in_flit.push_back(m);
      end else begin
        cur      = m;
        cur_need = len - n;
        cross_msgs++;
      end
    end
    if (!any) dnb_pack_log::error($sformatf("flit %0d: empty flit (PAD at unit 0)", flit_no));
    for (int c = 0; c < 3; c++) begin
      if (ends[c] > 2) begin
        dnb_pack_log::error($sformatf(
                            "flit %0d: %0d %s messages end in it (at most 2)",
                            flit_no,
                            ends[c],
                            dnb_pack_cfg::class_name(
                                c
                            )
                            ));
      end
    end
    if (ends[3] > 1) begin
      dnb_pack_log::error($sformatf("flit %0d: %0d credit returns (at most 1)", flit_no, ends[3]));
    end
    if (pad_at < 0) begin
      full_flits++;
      return;
    end
    pad_flits++;
    last_flit_pad = 1'b1;
    if (hdrs >= 4 || last == null) begin
      hdr_limit_pads++;
      return;
    end
    e.flit_no   = flit_no;
    e.xfer      = x;
    e.off       = pad_at;
    e.hdrs      = hdrs;
    e.ends      = ends;
    e.cred      = (ends[3] > 0);
    e.t_last    = last.accept_cycle;
    e.last_mask = 4'b0;
    foreach (in_flit[i]) begin
      if (in_flit[i].accept_cycle == last.accept_cycle) e.last_mask[in_flit[i].cls] = 1'b1;
    end
    e.timeout   = cfg.partial_timeout;
    e.have_next = 1'b0;
    e.t_next    = -1;
    e.next_cls  = -1;
    e.next_len  = 0;
    pad_q.push_back(e);
    need_next_flit = flit_no;
  endfunction

  // The first message after a flit that ended in PAD: its handshake is when the flit was closed
  // unless the partial timeout closed it earlier.
  function void note_next(dnb_pack_msg m);
    if (need_next_flit < 0) return;
    foreach (pad_q[i]) begin
      if (pad_q[i].flit_no == need_next_flit) begin
        pad_q[i].have_next = 1'b1;
        pad_q[i].t_next    = m.accept_cycle;
        pad_q[i].next_cls  = m.cls;
        pad_q[i].next_len  = m.len();
      end
    end
    need_next_flit = -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Work conservation
  // ---------------------------------------------------------------------------------------------

  function bit eligible(pad_flit_t e, int cls, int len);
    if (e.hdrs >= 4) return 1'b0;
    if (cls == dnb_pack_cfg::CLS_CRED) return !e.cred;
    if (e.ends[cls] >= 2 && e.off + len <= cfg.payload_units) return 1'b0;
    return 1'b1;
  endfunction

  function string flit_text(pad_flit_t e);
    return {
      $sformatf(
          "flit %0d (sent cycle %0d, PAD from unit %0d, %0d headers, ",
          e.flit_no,
          e.xfer,
          e.off,
          e.hdrs
      ),
      $sformatf("ends %0d/%0d/%0d/%0d, ", e.ends[0], e.ends[1], e.ends[2], e.ends[3]),
      $sformatf("last message taken cycle %0d, timeout %0d)", e.t_last, e.timeout)
    };
  endfunction

  // Returns 1 when the entry is resolved (checked); final: the test is over.
  function bit check_pad(pad_flit_t e, longint cycle, bit at_end);
    longint win_end;
    longint t_v;
    string  msg;
    string  cname;
    string  nname;
    hist_t  hn;
    win_end = e.t_last + 1 + longint'(e.timeout);
    if (!at_end && cycle <= win_end) return 1'b0;
    t_v = -1;
    for (longint c = e.t_last + 1; c <= win_end && c < longint'(hist.size()); c++) begin
      if (hist[c].valid != 4'b0) begin
        t_v = c;
        break;
      end
    end
    if (t_v < 0 && !(e.have_next && e.t_next == e.t_last)) begin
      // Closed by the partial-flit timeout: nothing waited.
      timeout_pads++;
      if (e.timeout > 0 && e.xfer < e.t_last + longint'(e.timeout) + 1) begin
        dnb_pack_log::error({"sent before the partial-flit timeout: ", flit_text(e)}, "timeout");
      end
      // From 3 cycles after the timeout on, a cycle with the FDI ready and no flit sent means
      // the closed flit was held back.
      for (longint c = e.t_last + longint'(e.timeout) + 3; c < e.xfer; c++) begin
        if (hist[c].trdy && !hist[c].xfer) begin
          msg = $sformatf("partial flit held past the timeout (FDI ready, no flit in cycle %0d): ",
                          c);
          dnb_pack_log::error({msg, flit_text(e)}, "timeout");
          break;
        end
      end
      return 1'b1;
    end
    if (!e.have_next) begin
      if (at_end) begin
        dnb_pack_log::error({"flit ended in PAD while a message waited: ", flit_text(e)},
                            "partial flit");
      end
      return at_end;
    end
    if (cycle <= e.t_next) return 1'b0;
    forced_pads++;
    if (e.next_cls == dnb_pack_cfg::CLS_CRED && !eligible(e, e.next_cls, e.next_len)) begin
      return 1'b1;
    end
    hn = hist[e.t_next];
    for (int c = 0; c < 4; c++) begin
      if (hn.valid[c] && !(e.t_next == e.t_last && e.last_mask[c])) begin
        if (eligible(e, c, int'(hn.len[c]))) begin
          cname = dnb_pack_cfg::class_name(c);
          nname = dnb_pack_cfg::class_name(e.next_cls);
          msg =
              $sformatf("flit closed with PAD while %s had a %0d-unit message ", cname, hn.len[c]);
          msg = {
            msg,
            $sformatf(
                "waiting that fits (cycle %0d, next message %s, %0d units): ",
                e.t_next,
                nname,
                e.next_len
            )
          };
          dnb_pack_log::error({msg, flit_text(e)}, "partial flit");
          break;
        end
      end
    end
    return 1'b1;
  endfunction

  function void tick(longint cycle);
    while (pad_q.size() > 0 && check_pad(pad_q[0], cycle, 1'b0)) void'(pad_q.pop_front());
  endfunction

  function void final_check();
    while (pad_q.size() > 0) begin
      void'(check_pad(pad_q[0], longint'(hist.size()), 1'b1));
      void'(pad_q.pop_front());
    end
    if (pend.size() != 0) begin
      dnb_pack_log::error(
          $sformatf("%0d messages taken but never sent, first %s", pend.size(), pend[0].describe()
          ));
    end
    if (cur != null) dnb_pack_log::error({"message never completed: ", cur.describe()});
  endfunction

  function string summary();
    return {
      $sformatf(
          "flits %0d full, %0d ending in PAD (%0d by 4 headers, ",
          full_flits,
          pad_flits,
          hdr_limit_pads
      ),
      $sformatf(
          "%0d timeout, %0d end or credit limit); %0d messages parsed, ",
          timeout_pads,
          forced_pads,
          parsed
      ),
      $sformatf("%0d crossing a flit end", cross_msgs)
    };
  endfunction

endclass
