// err_nop_idle_f256: the cases of err_nop_idle_f68 (a corrupted NOP and a corrupted last payload
// flit of a burst on an idle link, then ten nak timeouts without traffic and an L1 entry) on a
// Baseband-DFE pair in F256, where every NOP carries the transmitter's next sequence number in
// its sequence field (chapter "Die-to-die adapter", TF5). The expected counts and the NAK_SENT
// bound are those of err_nop_idle_f68.
class dnb_err_nop_idle_f256_test extends dnb_err_nop_idle_f68_test;

  function new();
    super.new();
    test_name = "err_nop_idle_f256";
    expected_format = FORMAT_F256;
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
