// aclk_reset_traffic_rfctl: the test aclk_reset_traffic on a pair of RF-control dies: reset of one
// die's aclk domain under traffic.
class dnb_aclk_reset_traffic_rfctl_test extends dnb_aclk_reset_traffic_test;

  virtual function string name();
    return "aclk_reset_traffic_rfctl";
  endfunction

endclass
