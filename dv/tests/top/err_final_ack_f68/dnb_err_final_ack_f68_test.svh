// err_final_ack_f68: the lost final ack (chapter "Die-to-die adapter", TR10) on an RF-control pair
// in F68. After a short burst of random writes both ways has completed and the link is quiet, the
// test leaves the test-length timers (TMR_NAK 100,000 so that no nak timer expires, TMR_REPLAY
// 300), issues one write from die A and corrupts every word toward A for 400 cycles from then on:
// B's acks of A's flits, its credit returns and the write response are lost, and afterwards B has
// nothing new to send. A's flits stay unacknowledged, so A replays them on its replay timer; B
// drops them as duplicates, which makes its ack pending again, and the repeated ack ends A's
// replays. Checks: the write completes (scoreboard); A replayed at least once (the final ack was
// lost); no escalation and no retrain on either die (without the rule, A's replays would repeat
// every 300 cycles up to escalation); and over a further 4,000 cycles neither die replays again or
// sends another flit (nothing outstanding, no ack pending).
class dnb_err_final_ack_f68_test extends dnb_f68_wr_rfctl_test;

  localparam reg_addr_t REG_TMR_NAK = 16'h0144;
  localparam reg_addr_t REG_TMR_REPLAY = 16'h0148;
  localparam int WINDOW_CYCLES = 400;
  localparam int QUIET_CYCLES = 4000;

  longint cnt_mid [NUM_DIES][NUM_CNT];
  longint cnt_late[NUM_DIES][NUM_CNT];

  function new();
    super.new();
    test_name  = "err_final_ack_f68";
    num_writes = 20;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual task during_traffic();
    afe_vif_t vif;
    dnb_axi_txn t;
    int lane;
    wait_masters_idle(longint'(num_writes) * 400 + 40_000);
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) begin
      die[d].apb.write(REG_LINK_CTRL, 32'(1) << LINK_CTRL_LINK_EN);
      die[d].apb.write(REG_TMR_NAK, reg_data_t'(100_000));
      die[d].apb.write(REG_TMR_REPLAY, reg_data_t'(300));
    end
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) read_counters(die[d], cnt_mid[d]);
    t = new();
    t.randomize_write(die[DIE_A].cfg, 64'h0000_0040_0000_0000, 64'h4_0000, 4,
                      dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
    vif  = die[DIE_A].afe_rx;
    lane = vif.data_lane(0, 0);
    mst[DIE_A].put(t);
    vif.err_ppm[lane] = 1_000_000;
    die[DIE_A].wait_lclk(WINDOW_CYCLES);
    vif.err_ppm[lane] = 0;
    wait_masters_idle(20_000);
    die[DIE_A].wait_lclk(3000);
    foreach (die[d]) read_counters(die[d], cnt_end[d]);
    die[DIE_A].wait_lclk(QUIET_CYCLES);
    foreach (die[d]) read_counters(die[d], cnt_late[d]);
    foreach (die[d]) begin
      info($sformatf(
           "die %s after the final write: replays %0d, naks sent %0d, CRC errors %0d, %s %0d",
           die[d].name,
           cnt_end[d][C_REPLAY] - cnt_mid[d][C_REPLAY],
           cnt_end[d][C_NAK_TX] - cnt_mid[d][C_NAK_TX],
           cnt_end[d][C_CRC_ERR] - cnt_mid[d][C_CRC_ERR],
           "flits sent",
           cnt_end[d][C_FLIT_TX] - cnt_mid[d][C_FLIT_TX]
           ), 0);
    end
    if (cnt_end[DIE_A][C_REPLAY] == cnt_mid[DIE_A][C_REPLAY]) begin
      fail("die A did not replay: the final ack was not lost");
    end
    foreach (die[d]) begin
      if (cnt_late[d][C_REPLAY] != cnt_end[d][C_REPLAY] ||
          cnt_late[d][C_FLIT_TX] != cnt_end[d][C_FLIT_TX]) begin
        fail($sformatf(
             "die %s still replays or sends flits %0d cycles after the write: %s",
             die[d].name,
             3000,
             "an ack was not resent"
             ));
      end
    end
  endtask

  // Read the counters once more at the end for the base class's report; no escalation, retrain
  // or credit error over the whole run.
  virtual task check_counters();
    foreach (die[d]) begin
      expect_delta(d, C_ESCALATION, 0, "CNT_ESCALATION");
      expect_delta(d, C_RETRAIN, 0, "CNT_RETRAIN");
      expect_delta(d, C_CREDIT_ERR, 0, "CNT_CREDIT_ERR");
    end
  endtask

endclass
