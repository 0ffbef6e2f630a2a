// f68_wr_bbdfe: F256 falling back to F68 on a Baseband-DFE pair. Die B offers Raw and F68 only
// (LINK_CFG.FORMAT_MASK without F256), so the parameter exchange must pick F68 on both dies,
// and F68 runs over the 256-byte RDI word (one F68 flit in units 0..7 of each FDI beat, PDS and
// zero fill to the next multiple of the 256-byte granule when the stream pauses). Traffic and
// checks as in f68_wr_rfctl: LINK_PARAMS.FORMAT F68 on both dies, the scoreboard, a clean link in
// the counters and CNT_FLIT_RX of each die equal to CNT_FLIT_TX of its partner.
class dnb_f68_wr_bbdfe_test extends dnb_f68_wr_rfctl_test;

  function new();
    super.new();
    test_name  = "f68_wr_bbdfe";
    offer_mask = '{-1, MASK_RAW | MASK_F68};
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

endclass
