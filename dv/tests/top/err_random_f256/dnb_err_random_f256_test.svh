// err_random_f256: the test err_random_f68 on a Baseband-DFE pair in F256. A 256-byte RDI word is
// one F256 flit, so a corruption of any bits of any data lane in a data strobe hits exactly that
// flit: each corruption takes a random data lane of a random module and one to three random bits.
// Expected counters as in err_random_f68; in F256 every flit is checked (there is no RESYNC), so
// CNT_FLIT_RX of the receiving die equals CNT_FLIT_TX of its partner less the CRC errors.
class dnb_err_random_f256_test extends dnb_err_random_f68_test;

  function new();
    super.new();
    test_name = "err_random_f256";
  endfunction

  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_BASEBAND_DFE &&
        die[DIE_B].cfg == dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

  virtual function void pick_error(int d, output int lane, output logic [15:0] mask);
    int unsigned max_module;
    int unsigned max_lane;
    max_module = unsigned'(die[d].cfg.num_modules - 1);
    max_lane = unsigned'(die[d].cfg.lanes - 1);
    lane = die[d].afe_rx.data_lane(int'($urandom_range(max_module, 0)),
                                   int'($urandom_range(max_lane, 0)));
    mask = 16'(32'd1 << $urandom_range(15, 0));
    for (int k = 0; k < 2; k++) begin
      if ($urandom_range(1, 0) == 1) mask |= 16'(32'd1 << $urandom_range(15, 0));
    end
  endfunction

  virtual function void check_flit_counts(int p, int o);
    if (delta(p, C_FLIT_RX) != delta(o, C_FLIT_TX) - delta(p, C_CRC_ERR)) begin
      fail($sformatf(
           "die %s received %0d good flits, die %s sent %0d with %0d corrupted",
           die[p].name,
           delta(
               p, C_FLIT_RX
           ),
           die[o].name,
           delta(
               o, C_FLIT_TX
           ),
           delta(
               p, C_CRC_ERR
           )
           ));
    end
  endfunction

endclass
