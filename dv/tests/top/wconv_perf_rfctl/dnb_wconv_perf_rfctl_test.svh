// wconv_perf_rfctl: the twin of wconv_perf on a pair of RF-control dies (dv/tb/tb_rfctl.f): the
// same 4 KB writes in both directions, measured the same way. It checks that the RF-control
// figures given to both tests (+RFCTL_BPC_AB, +RFCTL_BPC_BA) are this pair's, within 2 %.
class dnb_wconv_perf_rfctl_test extends dnb_wconv_perf_test;

  virtual function string name();
    return "wconv_perf_rfctl";
  endfunction

  virtual function bit mixed();
    return 1'b0;
  endfunction

endclass
