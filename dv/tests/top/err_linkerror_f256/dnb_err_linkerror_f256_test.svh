// err_linkerror_f256: the test err_linkerror_f68 (escalation past the limit to LINKERROR with
// SLVERR for every outstanding write) on a Baseband-DFE pair in F256, with its 64 write tags.
class dnb_err_linkerror_f256_test extends dnb_err_linkerror_f68_test;

  function new();
    super.new();
    test_name = "err_linkerror_f256";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
