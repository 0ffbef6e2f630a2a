// err_directed_f256: the directed cases of err_directed_f68 (the flit carrying a nak lost, so the
// replay timer fires; the first replayed flit lost) on a Baseband-DFE pair in F256. A 256-byte RDI
// word is one F256 flit, so every corrupted data strobe is one flit error; the expected counts are
// those of err_directed_f68 with that difference (see there).
class dnb_err_directed_f256_test extends dnb_err_directed_f68_test;

  function new();
    super.new();
    test_name = "err_directed_f256";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
