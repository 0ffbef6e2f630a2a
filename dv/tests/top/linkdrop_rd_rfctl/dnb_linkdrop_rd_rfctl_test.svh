// linkdrop_rd_rfctl: the test linkdrop_rd on a pair of RF-control dies: the link dropping with
// every read tag outstanding, in each direction (8 reads).
class dnb_linkdrop_rd_rfctl_test extends dnb_linkdrop_rd_test;

  virtual function string name();
    return "linkdrop_rd_rfctl";
  endfunction

endclass
