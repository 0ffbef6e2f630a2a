// rd_random_both_rfctl: the test rd_random_both on a pair of RF-control dies (8 read tags, a
// 64-beat reorder buffer, F68 flits at 4 GT/s).
class dnb_rd_random_both_rfctl_test extends dnb_rd_random_both_test;

  virtual function string name();
    return "rd_random_both_rfctl";
  endfunction

endclass
