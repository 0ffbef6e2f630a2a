// dnb_fdi_probe_db: what the FDI probes (dnb_fdi_probe, bound into every DUT top) record, for the
// latency measurements of the tests. Per die: the count of transmit FDI handshakes (lp_valid and
// pl_trdy) and of receive FDI beats (pl_valid) since the die's lclk reset, and, while enable is
// set, the time of each by its number. In F256 and F68 the adapter delivers every transmitted
// payload flit exactly once and in order (chapter "Die-to-die adapter"), so transmit flit n of one
// die is receive flit n of the other as long as the link has not gone down since both counts
// started; a test that relies on it checks that the two counts are equal at the end.
class dnb_fdi_probe_db;

  static bit enable = 1'b0;
  static longint tx_count[NUM_DIES] = '{default: 0};
  static longint rx_count[NUM_DIES] = '{default: 0};
  static realtime tx_time[NUM_DIES][longint];
  static realtime rx_time[NUM_DIES][longint];

  // Forget the recorded times (the counts go on).
  static function void clear();
    foreach (tx_time[d]) begin
      tx_time[d].delete();
      rx_time[d].delete();
    end
  endfunction

  static function void tx(int d);
    if (enable) tx_time[d][tx_count[d]] = $realtime;
    tx_count[d]++;
  endfunction

  static function void rx(int d);
    if (enable) rx_time[d][rx_count[d]] = $realtime;
    rx_count[d]++;
  endfunction

  static function void reset(int d);
    tx_count[d] = 0;
    rx_count[d] = 0;
  endfunction

endclass
