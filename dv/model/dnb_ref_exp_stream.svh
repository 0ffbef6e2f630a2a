// dnb_ref_exp_stream: one AXI4-Stream transfer the reference model expects at the partner's
// m_axis for a transfer accepted on a die's s_axis (chapter "Protocol layer", section "AXI4-Stream
// mapping"): the same TDATA, TSTRB, TKEEP and TLAST, and TID, TDEST and TUSER truncated to the
// widths of both dies (S1, S2); transfers of one die arrive in acceptance order across every TID
// and TDEST (S3). at_risk: accepted while the link was changing, or in flight when it dropped: it
// may be discarded (S4), but if it arrives it arrives in its place, once. kept_only: a piece or a
// packed transfer of a mixed pair (section "Data-width conversion"), whose TDATA is compared on
// the bytes TKEEP marks only (null bytes carry nothing).
class dnb_ref_exp_stream;

  int src_die;
  int dst_die;
  longint seq;  // acceptance number at the source port, from 0
  bit at_risk = 1'b0;
  bit kept_only = 1'b0;
  dnb_axis_txn t;  // the expected fields
  realtime accept_time;  // time of the s_axis handshake

  function string text();
    return $sformatf(
        "stream #%0d %s->%s: %s",
        seq,
        dnb_ref_exp_write::die_name(
            src_die
        ),
        dnb_ref_exp_write::die_name(
            dst_die
        ),
        t.to_string()
    );
  endfunction

  // "" when the received transfer o equals the expected one, else the differences.
  function string diff(dnb_axis_txn o);
    string s;
    s = "";
    if (o.tdest !== t.tdest) s = {s, $sformatf(" tdest %0h/%0h", o.tdest, t.tdest)};
    if (o.tid !== t.tid) s = {s, $sformatf(" tid %0h/%0h", o.tid, t.tid)};
    if (o.tuser !== t.tuser) s = {s, $sformatf(" tuser %0h/%0h", o.tuser, t.tuser)};
    if (o.last !== t.last) s = {s, $sformatf(" tlast %0d/%0d", o.last, t.last)};
    if (o.keep !== t.keep) s = {s, $sformatf(" tkeep %0h/%0h", o.keep, t.keep)};
    if (o.strb !== t.strb) s = {s, $sformatf(" tstrb %0h/%0h", o.strb, t.strb)};
    if (kept_only) begin
      if (((o.data ^ t.data) & dnb_ref_exp_write::strobe_bits(t.keep)) != 0) begin
        s = {s, " tdata differs in kept bytes"};
      end
    end else if (o.data !== t.data) begin
      s = {s, " tdata differs"};
    end
    return s;
  endfunction

endclass
