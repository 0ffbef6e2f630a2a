// err_escalate_f68: consecutive corruptions up to escalation, a retrain and the return to ACTIVE
// with nothing lost, RF-control pair, F68, random writes in both directions (f68_wr_rfctl). From
// 1,000 cycles after link up every word toward die B is corrupted (one random bit of data lane 0
// per strobe) until either die's CNT_ESCALATION rises (polled over APB), then the channel is clean
// again. By the chapter "Die-to-die adapter" (TR7, TR9, TR11, TR12) the nak and replay that follow
// each error make no progress, so after TMR_ESCALATION_LIMIT replays (die A, transmit cause) or
// nak-timer expiries (die B, receive cause; the two causes are counted apart) a die escalates and
// the link retrains, keeping the retry state, and replays from una once ACTIVE again. Both dies
// may reach their limit before the retrain stops the replays. Checks: at least one escalation,
// at most one per die; at least one retrain on each die; both
// dies ACTIVE and link up at the end (LINK_STATUS); no link-down answer (CNT_LINKDOWN_SLVERR);
// every write arrives once and in order and is answered by its partner (scoreboard).
class dnb_err_escalate_f68_test extends dnb_f68_wr_rfctl_test;

  localparam int POLL_LIMIT = 2000;  // polls of the escalation counters before giving up

  function new();
    super.new();
    test_name  = "err_escalate_f68";
    num_writes = 600;
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  task read_count(dnb_die d, int i, output longint v);
    reg_data_t data;
    d.apb.read(REG_CNT_BASE + reg_addr_t'(4 * i), data);
    v = longint'(data);
  endtask

  virtual task during_traffic();
    afe_vif_t vif;
    int lane;
    longint esc0[NUM_DIES];
    longint esc;
    bit escalated;
    die[DIE_A].wait_lclk(1000);
    foreach (die[d]) read_count(die[d], C_ESCALATION, esc0[d]);
    vif = die[DIE_B].afe_rx;
    lane = vif.data_lane(0, 0);
    vif.err_ppm[lane] = 1_000_000;
    escalated = 1'b0;
    for (int n = 0; n < POLL_LIMIT && !escalated; n++) begin
      foreach (die[d]) begin
        read_count(die[d], C_ESCALATION, esc);
        if (esc != esc0[d]) escalated = 1'b1;
      end
    end
    vif.err_ppm[lane] = 0;
    if (!escalated) fail("no escalation under continuous corruption");
    info($sformatf("escalation seen at cycle %0d; channel clean again", die[DIE_A].cycles()), 0);
  endtask

  virtual task check_counters();
    reg_data_t status;
    if (delta(
            DIE_A, C_ESCALATION
        ) + delta(
            DIE_B, C_ESCALATION
        ) < 1 || delta(
            DIE_A, C_ESCALATION
        ) > 1 || delta(
            DIE_B, C_ESCALATION
        ) > 1) begin
      fail($sformatf(
           "%0d escalations on A and %0d on B, expected at most one each and at least one",
           delta(
               DIE_A, C_ESCALATION
           ),
           delta(
               DIE_B, C_ESCALATION
           )
           ));
    end
    foreach (die[d]) begin
      if (delta(d, C_RETRAIN) < 1) fail($sformatf("die %s did not retrain", die[d].name));
      expect_delta(d, C_LINKDOWN_SLVERR, 0, "CNT_LINKDOWN_SLVERR");
      expect_delta(d, C_CREDIT_ERR, 0, "CNT_CREDIT_ERR");
      die[d].apb.read(REG_LINK_STATUS, status);
      if (!status[LINK_STATUS_LINK_UP] || int'(status[LINK_STATUS_LSM_LSB+:3]) != LSM_ACTIVE) begin
        fail($sformatf(
             "die %s: LINK_STATUS 0x%08h, expected link up and LSM ACTIVE", die[d].name, status));
      end
    end
  endtask

endclass
