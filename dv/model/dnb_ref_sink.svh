// dnb_ref_sink: what the reference model tells the checker that consumes its predictions (the
// scoreboard). expect_request() is called once per accepted request, at its acceptance on the
// subordinate port and in acceptance order per die, with the expected response and, for a
// forwarded write or read, the expected request at the partner's manager port. expect_stream() is
// called once per stream transfer that the model expects at the partner's m_axis, in acceptance
// order. link_lost() is called when the link drops: every request outstanding and every stream
// transfer in flight at that moment becomes at risk ("Link loss and epochs").
// The formatter does not lay out interface classes; the declaration below is kept as written.
// verilog_format: off
interface class dnb_ref_sink;
  pure virtual function void expect_request(dnb_ref_exp_resp r);
  pure virtual function void expect_stream(dnb_ref_exp_stream s);
  pure virtual function void link_lost();
endclass
// verilog_format: on
