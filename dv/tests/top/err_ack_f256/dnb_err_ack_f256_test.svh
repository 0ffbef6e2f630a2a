// err_ack_f256: the cases of err_ack_f68 (a flit carrying an ack lost; a nak arriving during a
// replay) on a Baseband-DFE pair in F256, where every flit carries the ack field (TF3). The
// expected counts are those of err_ack_f68.
class dnb_err_ack_f256_test extends dnb_err_ack_f68_test;

  function new();
    super.new();
    test_name = "err_ack_f256";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
