// train_repair_m4x16: lane repair in several modules at once on a pair of four 16-lane modules
// with 2 spares each (test configuration dnb_tb_cfgs_pkg::cfg_m4x16). Toward die A: module 0
// lane 3 stuck at 0, module 1 lanes 0 and 15 stuck at 1 (as many as the spares), module 2 lane 9
// noisy (30 % of its words), module 3 lane 7 stuck at 0. Toward die B: module 1 lane 6 stuck at
// 0, module 2 lanes 2 and 14 stuck at 0, module 3 lane 11 noisy; module 0 clean. Every module's
// region holds at most Sc = 2 failures, so the verdict of each record is REPAIR (chapter "Link
// training state machine"): full width on all four modules, 8 GT/s, F256, each receiving die's
// LANE_REPAIR and REPAIR_MAP_M<m> show its failed lanes per module in ascending order; lane skew
// as in the bring-up tests; then random AXI4 writes in both directions pass the scoreboard.
class dnb_train_repair_m4x16_test extends dnb_train_test_base;

  virtual function string name();
    return "train_repair_m4x16";
  endfunction

  // Stick data lane a of module m toward die rx at 1 (high) or 0 and expect its repair.
  function void stick(int rx, int m, int a, bit high);
    die[rx].afe_rx.stuck[die[rx].afe_rx.data_lane(m, a)] = high ? die[rx].afe_rx.STUCK_HIGH :
        die[rx].afe_rx.STUCK_LOW;
    expect_repair(rx, m, a);
  endfunction

  // Make data lane a of module m toward die rx noisy and expect its repair.
  function void noisy(int rx, int m, int a);
    die[rx].afe_rx.err_ppm[die[rx].afe_rx.data_lane(m, a)] = 300_000;
    expect_repair(rx, m, a);
  endfunction

  virtual task inject();
    need_pair(dnb_tb_cfgs_pkg::cfg_m4x16(), dnb_tb_cfgs_pkg::cfg_m4x16(),
              "two dies of four 16-lane modules (dv/tb/tb_m4x16.f)");
    stick(DIE_A, 0, 3, 1'b0);
    stick(DIE_A, 1, 0, 1'b1);
    stick(DIE_A, 1, 15, 1'b1);
    noisy(DIE_A, 2, 9);
    stick(DIE_A, 3, 7, 1'b0);
    stick(DIE_B, 1, 6, 1'b0);
    stick(DIE_B, 2, 2, 1'b0);
    stick(DIE_B, 2, 14, 1'b0);
    noisy(DIE_B, 3, 11);
  endtask

endclass
