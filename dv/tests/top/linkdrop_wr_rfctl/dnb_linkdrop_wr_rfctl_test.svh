// linkdrop_wr_rfctl: the test linkdrop_wr on a pair of RF-control dies: the link dropping with
// every write tag outstanding, in each direction (8 writes).
class dnb_linkdrop_wr_rfctl_test extends dnb_linkdrop_wr_test;

  virtual function string name();
    return "linkdrop_wr_rfctl";
  endfunction

endclass
