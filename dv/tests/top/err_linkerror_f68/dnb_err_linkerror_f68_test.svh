// err_linkerror_f68: escalation past the limit to LINKERROR, RF-control pair, F68
// (err_linkerror_f256 runs it in F256 on Baseband-DFE). While both dies' retry engines are ACTIVE
// (link_active, taken from the retry engine's bound checker each cycle) every word toward die B is
// corrupted (one random bit of data lane 0 per strobe); during a retrain the channel is clean, so
// training passes and the link returns to ACTIVE, where the corruption starts again. Die A then
// issues as many short writes as it has write tags. None of A's flits gets through, so A's replays
// make no ack progress: by the chapter "Die-to-die adapter" (TR7) the first escalation of that
// cause asks for a retrain, which keeps the retry state and replays from una, and the
// ESCALATION_LIMIT-th (dnb_pkg::ESCALATION_LIMIT) takes the link to LINKERROR and down. Checks: A
// requested at least one retrain escalation and exactly one link-error escalation; the link went
// down; every one of the outstanding writes gets exactly one B with BRESP = SLVERR (chapter
// "Protocol layer", E3) and A's CNT_LINKDOWN_SLVERR counts each of them once; the link trains again
// on the clean channel and random writes in both directions then complete as the model predicts
// (scoreboard).
class dnb_err_linkerror_f68_test extends dnb_f68_wr_rfctl_test;

  localparam int LINKDOWN_TIMEOUT = 400_000;
  localparam int NUM_AFTER = 40;

  bit corrupt_stop = 1'b0;
  longint corrupt_cycles = 0;

  function new();
    super.new();
    test_name = "err_linkerror_f68";
  endfunction

  virtual task configure();
    super.configure();
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = die[d].cfg.wr_tags;
      mem[d].slverr_pct = 0;
      mem[d].decerr_pct = 0;
      mem[d].b_lat_max = 10;
    end
  endtask

  // Every word toward B corrupted while both retry engines are ACTIVE.
  task corrupt_while_active();
    afe_vif_t vif;
    int lane;
    vif  = die[DIE_B].afe_rx;
    lane = vif.data_lane(0, 0);
    while (!corrupt_stop) begin
      bit on;
      on = dnb_adapter_sva_pkg::link_active[DIE_A] === 1'b1 &&
          dnb_adapter_sva_pkg::link_active[DIE_B] === 1'b1;
      vif.err_ppm[lane] = on ? 1_000_000 : 0;
      if (on) corrupt_cycles++;
      die[DIE_B].wait_lclk(1);
    end
    vif.err_ppm[lane] = 0;
  endtask

  virtual task body();
    dnb_axi_txn q[$];
    int n;
    reg_data_t slverr0;
    reg_data_t slverr1;
    reg_data_t status;
    longint esc0[NUM_DIES][2];
    longint esc[NUM_DIES][2];
    longint deadline;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, expected_fmt,
                   "LINK_PARAMS.FORMAT");
    end
    n = die[DIE_A].cfg.wr_tags;
    read_counter(die[DIE_A], CNT_LINKDOWN_SLVERR_INDEX, slverr0);
    foreach (die[d]) begin
      for (int k = 0; k < 2; k++) esc0[d][k] = dnb_adapter_sva_pkg::escalations[d][k];
    end
    fork
      corrupt_while_active();
    join_none
    die[DIE_A].wait_lclk(10);
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    for (int i = 0; i < n; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_write(die[DIE_A].cfg, 64'h0000_0040_0000_0000, 64'h1_0000, 4,
                        dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
      mst[DIE_A].put(t);
      q.push_back(t);
    end
    info($sformatf("%0d writes from die A into a channel corrupted toward B", n), 0);
    // Wait for the link to go down.
    deadline = die[DIE_A].cycles() + LINKDOWN_TIMEOUT;
    forever begin
      die[DIE_A].apb.read(REG_LINK_STATUS, status);
      if (!status[LINK_STATUS_LINK_UP]) break;
      if (die[DIE_A].cycles() > deadline) begin
        corrupt_stop = 1'b1;
        dump_status(die[DIE_A]);
        fail($sformatf("the link did not go down within %0d cycles", LINKDOWN_TIMEOUT));
      end
      die[DIE_A].wait_lclk(32);
    end
    model.link_lost();
    corrupt_stop = 1'b1;
    info($sformatf(
         "link down at cycle %0d after %0d corrupted cycles", die[DIE_A].cycles(), corrupt_cycles),
         0);
    foreach (die[d]) wait_link_status(die[d], 1'b1, cfg.link_up_timeout);
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
    wait_masters_idle(40_000);
    foreach (die[d]) begin
      for (int k = 0; k < 2; k++) esc[d][k] = dnb_adapter_sva_pkg::escalations[d][k] - esc0[d][k];
      info($sformatf(
           "die %s: %0d retrain and %0d link-error escalations", die[d].name, esc[d][0], esc[d][1]),
           0);
    end
    if (esc[DIE_A][0] < 1) fail("die A requested no retrain before the link error");
    if (esc[DIE_A][1] != 1)
      fail($sformatf("die A requested %0d link errors, expected 1", esc[DIE_A][1]));
    if (esc[DIE_B][1] != 0) fail("die B requested a link error (its flits were not corrupted)");
    foreach (q[i]) begin
      if (q[i].resp.size() != 1 || q[i].resp[0] != dnb_axi_txn::RESP_SLVERR) begin
        fail($sformatf("outstanding write %0d of die A not answered SLVERR: %s", i, q[i].to_string()
             ));
      end
    end
    read_counter(die[DIE_A], CNT_LINKDOWN_SLVERR_INDEX, slverr1);
    if (slverr1 - slverr0 != reg_data_t'(n)) begin
      fail($sformatf("die A: CNT_LINKDOWN_SLVERR counted %0d, expected %0d", slverr1 - slverr0, n));
    end
    info($sformatf("all %0d outstanding writes answered SLVERR", n), 0);
    num_writes = NUM_AFTER;
    queue_writes();
    wait_masters_idle(longint'(NUM_AFTER) * 400 + 40_000);
    info($sformatf("traffic after the link error complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
