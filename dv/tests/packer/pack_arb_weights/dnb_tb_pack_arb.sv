// dnb_tb_pack_arb: arbitration test of dnb_flit_packer (packer and unpacker back to back, as in
// dnb_tb_pack_unpack, with their bound checkers): the weighted shares of all four classes and
// the wait bound of a credit return (chapter "Protocol layer", rule P2).
// Phases: (1) saturation of REQ, RSP, STRM and CRED with FDI backpressure, for several weight sets
// whose weights of REQ, RSP and STRM sum to at most 12 (so a credit return's turn comes before its
// wait bound) and a CRED weight of 1 (one credit return per turn, so the limit of one per flit
// seldom refuses its turn) or, in one set, 4 beside REQ 6: the first places of each class, over the
// phase and over windows of WINDOW first places, are compared with the shares the weights give, w /
// (sum of the weights), computed here (a weight of 0 counts as 1); (2) saturation with weights
// whose sum exceeds the wait bound (credit returns reach the bound, none waits longer); (3)
// saturation without backpressure at the reset weights (two messages per cycle; a credit return
// never in the second place); (4) random mixes at random weights with credit returns at a low rate.
// Checks: every check of the packer test bench classes (flits re-parsed, packing rules, delivery
// by the unpacker); per window, |places - WINDOW x w / W| <= w + 2 x 7 (the chapter's bound: one
// partial turn plus the share balance range); over the phase, shares within 0.02; a credit
// return passed over in at most 15 cycles that take a message (the model) and, in phase 2,
// returns taken at the bound.
// Parameters: CFG_SEL 0 Baseband-DFE, 1 RF-control; FMT_SEL the flit format (0 Raw, 1 F68,
// 2 F256, 3 F256 with FEC); SCALE multiplies the phase lengths.
module dnb_tb_pack_arb #(
    parameter int CFG_SEL = 0,
    parameter int FMT_SEL = 2,
    parameter int SCALE   = 1
);

  import dnb_pack_tb_pkg::*;

  localparam
      dnb_pkg::cfg_t CFG = (CFG_SEL == 1) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE;
  localparam longint WATCHDOG_CYCLES = 200000 * SCALE;
  localparam int WINDOW = 480;  // first places per window
  localparam int BALANCE_RANGE = 7;  // share balance limit (chapter "Flit packer and arbiter")
  localparam real SHARE_TOLERANCE = 0.02;

  logic        clk;
  logic        rst_n;
  longint      cycles;
  dnb_pack_cfg cfg;
  dnb_pack_env env;

  dnb_pack_tb_if tbif ();

  dnb_pack_tb_harness #(
      .CFG_SEL(CFG_SEL)
  ) u_harness (
      .tbif (tbif),
      .rst_n(rst_n)
  );

  assign clk = tbif.clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog: %0d cycles", cycles);
      $fatal(1, "dnb_tb_pack_arb: watchdog");
    end
  end

  function automatic int rnd(int lo, int hi);
    return dnb_pack_cfg::urand(lo, hi);
  endfunction

  function automatic int eff(int w);
    return (w == 0) ? 1 : w;
  endfunction

  // Saturation of all four classes at the weights w for n cycles, statistics on.
  task automatic saturate(int w[4], int n, int trdy_pct);
    for (int c = 0; c < 4; c++) env.weight_req[c] = w[c];
    env.model.clear_stats();
    env.model.stat_mask = 4'b1111;
    env.model.win_len   = WINDOW;
    env.gen.random_mix();
    env.set_sources(100, 100, 100, 100, 1'b1, 1'b1);
    env.chan.set_backpressure(trdy_pct, 0, 8);
    env.wait_cycles(2);
    env.stats_on = 1'b1;
    env.wait_cycles(n);
    env.stats_on = 1'b0;
    env.drain(20000);
  endtask

  // Shares of the first places against the weights: over the phase and per window.
  task automatic check_shares(string name, int w[4]);
    longint total;
    int     wsum;
    int     bad_windows;
    real    expect_share[4];
    real    share;
    string  line;
    total = 0;
    wsum  = 0;
    for (int c = 0; c < 4; c++) begin
      total += env.model.stat_grants[c];
      wsum += eff(w[c]);
    end
    for (int c = 0; c < 4; c++) expect_share[c] = real'(eff(w[c])) / real'(wsum);
    line = $sformatf(
        "%s: weights %0d/%0d/%0d/%0d, first places %0d/%0d/%0d/%0d",
        name,
        w[0],
        w[1],
        w[2],
        w[3],
        env.model.stat_grants[0],
        env.model.stat_grants[1],
        env.model.stat_grants[2],
        env.model.stat_grants[3]
    );
    line = {
      line,
      $sformatf(
          " (shares %0.3f/%0.3f/%0.3f/%0.3f, ",
          real'(env.model.stat_grants[0]) / real'(total),
          real'(env.model.stat_grants[1]) / real'(total),
          real'(env.model.stat_grants[2]) / real'(total),
          real'(env.model.stat_grants[3]) / real'(total)
      ),
      $sformatf(
          "weights give %0.3f/%0.3f/%0.3f/%0.3f), ",
          expect_share[0],
          expect_share[1],
          expect_share[2],
          expect_share[3]
      ),
      $sformatf(
          "%0d windows; credit return wait at most %0d, %0d of %0d at the bound, %0d second",
          env.model.win_q.size(),
          env.model.cred_wait_max,
          env.model.cred_at_bound,
          env.model.cred_taken,
          env.model.cred_second
      )
    };
    dnb_pack_log::info(line);
    if (total < 10 * WINDOW) begin
      dnb_pack_log::error($sformatf("%s: only %0d first places counted", name, total), "weights");
      return;
    end
    for (int c = 0; c < 4; c++) begin
      share = real'(env.model.stat_grants[c]) / real'(total);
      if (share > expect_share[c] + SHARE_TOLERANCE ||
          share < expect_share[c] - SHARE_TOLERANCE) begin
        dnb_pack_log::error($sformatf(
                            "%s: %s share %0.3f, weights give %0.3f",
                            name,
                            dnb_pack_cfg::class_name(
                                c
                            ),
                            share,
                            expect_share[c]
                            ), "weights");
      end
    end
    bad_windows = 0;
    foreach (env.model.win_q[i]) begin
      for (int c = 0; c < 4; c++) begin
        real dev;
        dev = real'(env.model.win_q[i][c]) - real'(WINDOW) * expect_share[c];
        if (dev < 0.0) dev = -dev;
        if (dev > real'(eff(w[c]) + 2 * BALANCE_RANGE)) begin
          bad_windows++;
          if (bad_windows <= 3) begin
            dnb_pack_log::error($sformatf(
                                "%s: window %0d: %0d %s first places of %0d, weights give %0.1f",
                                name,
                                i,
                                env.model.win_q[i][c],
                                dnb_pack_cfg::class_name(
                                    c
                                ),
                                WINDOW,
                                real'(WINDOW) * expect_share[c]
                                ), "weights");
          end
        end
      end
    end
  endtask

  initial begin
    int n;
    int w [4];
    cycles = 0;
    rst_n = 1'b0;
    tbif.link_up = 1'b0;
    tbif.stack_id = 1'b0;
    // FMT_SEL 3 is F256 with FEC: format F256 with the FEC flag.
    tbif.flit_fmt = 2'((FMT_SEL == 3) ? 2 : FMT_SEL);
    tbif.fec = (FMT_SEL == 3);
    tbif.class_weight = '0;
    tbif.partial_timeout = '0;
    tbif.msg_valid = '0;
    tbif.msg_data = '0;
    tbif.msg_units = '0;
    tbif.pl_trdy = 1'b0;
    tbif.pl_valid = 1'b0;
    tbif.pl_data = '0;
    tbif.pl_proto_id = 2'd0;
    tbif.pl_stack_id = 1'b0;
    cfg = new(CFG.axi_data_w, CFG.fdi_bytes, FMT_SEL);
    cfg.pl_latency = rnd(1, 3);
    env = new(tbif, cfg);
    n = 2000 * SCALE;
    dnb_pack_log::info($sformatf(
                       "%s, format %s, payload %0d units, FDI latency %0d",
                       (CFG_SEL == 1) ? "RF-control" : "Baseband-DFE",
                       cfg.fmt_name,
                       cfg.payload_units,
                       cfg.pl_latency
                       ));
    fork
      env.run();
    join_none
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    env.link_req = 1'b1;
    env.timeout_req = 0;
    env.wait_cycles(4);

    // (1) Weighted shares: the reset weights, fixed sets and random sets.
    w = '{1, 1, 1, 1};
    saturate(w, 3 * n, rnd(30, 60));
    check_shares("reset weights", w);
    w = '{4, 4, 4, 1};
    saturate(w, 3 * n, rnd(30, 60));
    check_shares("weights 4/4/4/1", w);
    w = '{1, 2, 3, 1};
    saturate(w, 3 * n, rnd(30, 60));
    check_shares("weights 1/2/3/1", w);
    w = '{6, 1, 1, 4};
    saturate(w, 3 * n, rnd(30, 60));
    check_shares("weights 6/1/1/4", w);
    for (int k = 0; k < 3; k++) begin
      w[0] = rnd(0, 4);
      w[1] = rnd(0, 4);
      w[2] = rnd(0, 4);
      w[3] = rnd(0, 1);
      saturate(w, 3 * n, rnd(30, 60));
      check_shares($sformatf("random weights %0d", k), w);
    end

    // (2) Wait bound: the other classes' turns alone exceed it.
    w = '{7, 7, 7, 1};
    saturate(w, 2 * n, rnd(30, 60));
    check_shares_bound("weights 7/7/7/1", 1'b1);
    w = '{255, 200, 255, 1};
    saturate(w, 2 * n, rnd(30, 60));
    check_shares_bound("weights 255/200/255/1", 1'b1);

    // (3) Two messages per cycle at the reset weights. The weights decide only the first place,
    // so the shares are not compared here; a credit return never takes the second place.
    w = '{1, 1, 1, 1};
    saturate(w, 2 * n, 100);
    check_shares_bound("reset weights, no backpressure", 1'b0);
    if (env.model.cred_second != 0) begin
      dnb_pack_log::error(
          $sformatf("%0d credit returns took the second place of a cycle", env.model.cred_second),
          "weights");
    end

    // (4) Random mixes, credit returns at a low rate.
    env.model.stat_mask = 4'b0111;
    env.model.win_len   = 0;
    for (int k = 0; k < 3; k++) begin
      for (int c = 0; c < 4; c++) env.weight_req[c] = rnd(0, 7);
      env.gen.random_mix();
      env.set_sources(rnd(10, 100), rnd(10, 100), rnd(10, 100), rnd(1, 20), 1'b0);
      env.chan.set_backpressure(rnd(40, 100), rnd(0, 30), rnd(1, 40));
      env.wait_cycles(n);
    end
    env.drain(20000);

    env.model.final_check();
    dnb_pack_log::summary();
    if (dnb_pack_log::errors == 0) begin
      $display("TEST PASSED: dnb_tb_pack_arb %s: %0d/%0d/%0d/%0d messages, %0d flits; %s",
               cfg.fmt_name, env.src[0].taken, env.src[1].taken, env.src[2].taken,
               env.src[3].taken, env.chan.flits, env.model.summary());
    end else begin
      $display("TEST FAILED: %0d errors", dnb_pack_log::errors);
      $fatal(1, "dnb_tb_pack_arb: checks failed");
    end
    $finish;
  end

  // The credit-return waits of a phase; with must_reach, some must have reached the wait bound
  // (the model fails any longer wait).
  task automatic check_shares_bound(string name, bit must_reach);
    dnb_pack_log::info($sformatf(
                       "%s: credit return wait at most %0d, %0d of %0d taken at the bound %0d, %s",
                       name,
                       env.model.cred_wait_max,
                       env.model.cred_at_bound,
                       env.model.cred_taken,
                       dnb_pack_cfg::CRED_WAIT_MAX,
                       $sformatf(
                           "%0d in the second place", env.model.cred_second
                       )
                       ));
    if (must_reach && (env.model.cred_at_bound == 0 ||
                       env.model.cred_wait_max != dnb_pack_cfg::CRED_WAIT_MAX)) begin
      dnb_pack_log::error($sformatf("%s: no credit return reached the wait bound", name), "wait");
    end
  endtask

endmodule
