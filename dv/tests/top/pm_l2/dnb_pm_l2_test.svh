// pm_l2: the sequence of pm_l1 with L2 (the mainband powered off; the exit trains the mainband
// again without a parameter exchange, keeping pools, format and epoch). Checks: those of pm_l1.
class dnb_pm_l2_test extends dnb_pm_l1_test;

  function new();
    super.new();
    pm_state = PM_L2;
  endfunction

  virtual function string name();
    return "pm_l2";
  endfunction

endclass
