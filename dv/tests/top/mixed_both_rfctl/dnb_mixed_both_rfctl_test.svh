// mixed_both_rfctl: the test mixed_both on a pair of RF-control dies: AXI4 writes, reads and
// AXI4-Stream transfers mixed in both directions.
class dnb_mixed_both_rfctl_test extends dnb_mixed_both_test;

  virtual function string name();
    return "mixed_both_rfctl";
  endfunction

endclass
