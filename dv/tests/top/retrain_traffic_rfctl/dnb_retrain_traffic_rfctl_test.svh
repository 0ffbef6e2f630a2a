// retrain_traffic_rfctl: the test retrain_traffic on a pair of RF-control dies: retrains under
// traffic with nothing lost or duplicated.
class dnb_retrain_traffic_rfctl_test extends dnb_retrain_traffic_test;

  virtual function string name();
    return "retrain_traffic_rfctl";
  endfunction

endclass
