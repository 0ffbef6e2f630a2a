// strm_tdest_rfctl: the test strm_tdest on a pair of RF-control dies: AXI4-Stream transfers by
// TDEST with sparse keep and m_axis backpressure.
class dnb_strm_tdest_rfctl_test extends dnb_strm_tdest_test;

  virtual function string name();
    return "strm_tdest_rfctl";
  endfunction

endclass
