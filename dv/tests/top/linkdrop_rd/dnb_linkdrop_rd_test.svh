// linkdrop_rd: the test linkdrop_wr with reads outstanding instead of writes (Baseband-DFE, 64
// reads of 1 or 2 beats, which fit the 128-beat reorder buffer together; linkdrop_rd_rfctl runs it
// on RF-control with its 8 reads). The partner's memory withholds every R beat; at the link drop
// every outstanding read must return ARLEN + 1 beats with RRESP = SLVERR and RDATA = 0, RLAST on
// the last, in per-ID order, and count once in CNT_LINKDOWN_SLVERR; the withheld beats released
// after link-up are old-epoch responses that the DUT must drop.
class dnb_linkdrop_rd_test extends dnb_linkdrop_wr_test;

  function new();
    super.new();
    use_reads = 1'b1;
  endfunction

  virtual function string name();
    return "linkdrop_rd";
  endfunction

endclass
