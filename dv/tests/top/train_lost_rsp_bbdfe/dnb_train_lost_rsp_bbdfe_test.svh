// train_lost_rsp_bbdfe: train_lost_rsp_rfctl on a Baseband-DFE pair (two modules of 64 + 4 lanes,
// 8 GT/s, F256): die B's LINKINIT_RSP of the first training is lost, die A's resend of
// LINKINIT_REQ is answered from ACTIVE, with the same checks.
class dnb_train_lost_rsp_bbdfe_test extends dnb_train_lost_rsp_rfctl_test;

  virtual function string name();
    return "train_lost_rsp_bbdfe";
  endfunction

  virtual function dnb_pkg::cfg_t pair_cfg();
    return dnb_pkg::CFG_BASEBAND_DFE;
  endfunction

  virtual function string pair_name();
    return "Baseband-DFE";
  endfunction

endclass
