// raw_wr_rfctl: random AXI4 writes in both directions at once on an RF-control pair in Raw format:
// both dies offer only Raw (LINK_CFG.FORMAT_MASK), so the adapter adds no header, CRC, sequence
// number or retry (chapter "Die-to-die adapter", Raw bypass) and the 64-byte FDI beats cross as two
// 32-byte RDI words. Traffic and checks as in f68_wr_rfctl: LINK_PARAMS.FORMAT Raw on both dies,
// the scoreboard, no CRC error, nak, replay or credit error on the clean link, and the beats each
// die received (CNT_FLIT_RX) equal to the beats its partner sent (CNT_FLIT_TX).
class dnb_raw_wr_rfctl_test extends dnb_f68_wr_rfctl_test;

  function new();
    super.new();
    test_name  = "raw_wr_rfctl";
    offer_mask = '{MASK_RAW, MASK_RAW};
  endfunction

endclass
