// bringup_cfg: bring-up of a pair of equal dies in whatever configuration the testbench is built
// for (the test configurations of the parameter range: dv/tb/tb_m4x16.f, tb_m1x64.f, tb_m2x16.f).
// Two dies of one configuration negotiate their own values (chapter "Link training state
// machine", MBINIT.PARAM): the top rate of the ladder, every module, all data lanes at full width
// and the best format they support (chapter "Die-to-die adapter": F256, then F68, then Raw). The
// test takes these from the configuration record, not from the design, and checks them with
// dnb_bringup_test_base after a bring-up with lane skew.
class dnb_bringup_cfg_test extends dnb_bringup_test_base;

  function new();
    need_cfg = TB_CFG_A;
    need_cfg_name = TB_PAIR_NAME;
    exp_rate = int'(TB_CFG_A.max_rate);
    if ((TB_CFG_A.formats & dnb_pkg::FMT_MASK_F256) != 0) exp_format = FORMAT_F256;
    else if ((TB_CFG_A.formats & dnb_pkg::FMT_MASK_F68) != 0) exp_format = FORMAT_F68;
    else exp_format = FORMAT_RAW;
    exp_modules = TB_CFG_A.num_modules;
    exp_lanes   = TB_CFG_A.lanes;
  endfunction

  virtual function string name();
    return "bringup_cfg";
  endfunction

endclass
