// dnb_tb_pack_unpack: random test of dnb_flit_packer and dnb_flit_unpacker back to back through
// an FDI channel with random transmit backpressure, with their bound checkers.
// Phases: link down with messages offered (nothing may be taken); random mixes of every message
// type and length with partial timeout 0; saturation of REQ, RSP and STRM with programmed class
// weights (the weighted grants are compared with the weights); sparse traffic with a nonzero
// partial timeout; a link down and up; bursts without backpressure (timeout bounds); random mixes
// with a nonzero timeout and backpressure. Between phases every message is drained.
// Checks (classes in dv/tests/packer/common): each flit re-parsed from the specification's unit
// layout and compared with the messages taken; the packing rules per flit
// (headers, ends per class, credit returns, PAD, full flits while messages wait); at most two
// messages per cycle, a credit return's wait bound; every message delivered once by the unpacker,
// in class order, whole, two cycles after its flit; credit returns on credit_rx.
// Parameters: CFG_SEL 0 Baseband-DFE, 1 RF-control; FMT_SEL the flit format (0 Raw, 1 F68,
// 2 F256, 3 F256 with FEC); SCALE multiplies the phase lengths.
module dnb_tb_pack_unpack #(
    parameter int CFG_SEL = 0,
    parameter int FMT_SEL = 2,
    parameter int SCALE   = 1
);

  import dnb_pack_tb_pkg::*;

  localparam
      dnb_pkg::cfg_t CFG = (CFG_SEL == 1) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE;
  localparam longint WATCHDOG_CYCLES = 100000 * SCALE;
  localparam real WEIGHT_TOLERANCE = 0.05;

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

  // ---------------------------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------------------------

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog: %0d cycles", cycles);
      $fatal(1, "dnb_tb_pack_unpack: watchdog");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  function automatic int rnd(int lo, int hi);
    return dnb_pack_cfg::urand(lo, hi);
  endfunction

  function automatic void random_weights();
    for (int c = 0; c < 4; c++) env.weight_req[c] = rnd(0, 7);
  endfunction

  task automatic report_phase(string name);
    dnb_pack_log::info($sformatf(
                       "phase %s done: %0d/%0d/%0d/%0d messages taken, %0d flits; %s",
                       name,
                       env.src[0].taken,
                       env.src[1].taken,
                       env.src[2].taken,
                       env.src[3].taken,
                       env.chan.flits,
                       env.model.summary()
                       ));
  endtask

  // Random knobs: source rates, type mix, backpressure.
  task automatic random_traffic(int cycles_n, int rate_lo, int rate_hi, int trdy_lo, int stall);
    env.gen.random_mix();
    env.set_sources(rnd(rate_lo, rate_hi), rnd(rate_lo, rate_hi), rnd(rate_lo, rate_hi), rnd(
                    0, rate_hi / 3), 1'b0);
    env.chan.set_backpressure(rnd(trdy_lo, 100), rnd(0, stall), rnd(1, 40));
    env.wait_cycles(cycles_n);
  endtask

  task automatic link_toggle(int down_cycles);
    env.link_req = 1'b0;
    env.set_sources(30, 30, 30, 10, 1'b0);  // offered while the link is down: nothing is taken
    env.wait_cycles(down_cycles);
    env.link_req = 1'b1;
  endtask

  task automatic check_weights();
    longint total;
    real    expect_share;
    real    share;
    int     wsum;
    total = 0;
    wsum  = 0;
    for (int c = 0; c < 3; c++) begin
      total += env.model.stat_grants[c];
      wsum += cfg.eff_weight(c);
    end
    dnb_pack_log::info({
                       $sformatf(
                           "weighted grants with REQ, RSP, STRM waiting: %0d/%0d/%0d, ",
                           env.model.stat_grants[0],
                           env.model.stat_grants[1],
                           env.model.stat_grants[2]
                       ),
                       $sformatf("weights %0d/%0d/%0d", cfg.weight[0], cfg.weight[1], cfg.weight[2])
                       });
    if (total < 300) begin
      dnb_pack_log::error($sformatf("only %0d contended weighted grants", total), "weights");
      return;
    end
    for (int c = 0; c < 3; c++) begin
      expect_share = real'(cfg.eff_weight(c)) / real'(wsum);
      share        = real'(env.model.stat_grants[c]) / real'(total);
      if (share > expect_share + WEIGHT_TOLERANCE || share < expect_share - WEIGHT_TOLERANCE) begin
        dnb_pack_log::error($sformatf(
                            "%s share of weighted grants %0.3f, weights give %0.3f",
                            dnb_pack_cfg::class_name(
                                c
                            ),
                            share,
                            expect_share
                            ), "weights");
      end
    end
  endtask

  // Every message type and optional unit kind, and every way of ending a flit, must have occurred.
  task automatic check_coverage();
    for (int t = 1; t < 8; t++) begin
      if (env.type_count[t] < 20) begin
        dnb_pack_log::error($sformatf("message type %0d taken only %0d times", t, env.type_count[t]
                            ));
      end
    end
    if (env.w_strb_count < 10 || env.s_keep_count < 10 || env.s_strb_count < 10) begin
      dnb_pack_log::error($sformatf(
                          "few strobe/keep units: W strobe %0d, keep %0d, stream strobe %0d",
                          env.w_strb_count,
                          env.s_keep_count,
                          env.s_strb_count
                          ));
    end
    if (env.model.full_flits < 100 || env.model.hdr_limit_pads == 0 || env.model.timeout_pads <
        10 || env.model.forced_pads < 10 || env.model.cross_msgs < 100) begin
      dnb_pack_log::error({"too few cases of a kind: ", env.model.summary()});
    end
    dnb_pack_log::info({
                       $sformatf(
                           "types taken AW %0d AR %0d W %0d R %0d B %0d stream %0d ",
                           env.type_count[1],
                           env.type_count[2],
                           env.type_count[3],
                           env.type_count[4],
                           env.type_count[5],
                           env.type_count[6]
                       ),
                       $sformatf(
                           "credit %0d; W strobe %0d, keep %0d, stream strobe %0d",
                           env.type_count[7],
                           env.w_strb_count,
                           env.s_keep_count,
                           env.s_strb_count
                       )
                       });
  endtask

  initial begin
    int n;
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
    tbif.stack_id = (dnb_pack_cfg::urand(0, 1) == 1);
    n = 2000 * SCALE;
    dnb_pack_log::info({
                       $sformatf(
                           "%s, format %s, payload %0d units, messages up to %0d units, ",
                           (CFG_SEL == 1) ? "RF-control" : "Baseband-DFE",
                           cfg.fmt_name,
                           cfg.payload_units,
                           cfg.max_units
                       ),
                       $sformatf("FDI latency %0d, stack ID %0d", cfg.pl_latency, tbif.stack_id)
                       });
    fork
      env.run();
    join_none
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Link down with messages offered
    link_toggle(rnd(10, 30));

    // Random mixes, partial timeout 0
    env.timeout_req = 0;
    random_weights();
    for (int i = 0; i < 3; i++) random_traffic(n, 10, 100, 40, 30);
    env.drain(20000);
    report_phase("mixed, timeout 0");

    // Saturation with class weights
    random_weights();
    env.model.clear_stats();
    env.gen.random_mix();
    env.set_sources(100, 100, 100, rnd(2, 8), 1'b1);
    env.chan.set_backpressure(rnd(30, 60), rnd(0, 10), 8);
    env.wait_cycles(1);
    env.stats_on = 1'b1;
    env.wait_cycles(2 * n);
    env.stats_on = 1'b0;
    env.drain(20000);
    report_phase("saturation");
    check_weights();

    // Sparse traffic, nonzero partial timeout
    env.timeout_req = rnd(1, 30);
    random_weights();
    for (int i = 0; i < 2; i++) random_traffic(n, 1, 15, 70, 0);
    env.drain(20000);
    report_phase($sformatf("sparse, timeout %0d", env.timeout_req));

    // Link down and up
    link_toggle(rnd(3, 20));
    env.drain(20000);

    // Bursts without backpressure
    env.timeout_req = rnd(0, 8);
    env.chan.set_backpressure(100, 0, 1);
    for (int i = 0; i < n / 100; i++) begin
      if (i % 2 == 0) begin
        env.gen.random_mix();
        env.set_sources(rnd(20, 100), rnd(20, 100), rnd(20, 100), rnd(0, 20), 1'b0);
      end else begin
        env.set_sources(0, 0, 0, 0, 1'b0);
      end
      env.wait_cycles(rnd(20, 180));
    end
    env.drain(20000);
    report_phase($sformatf("bursts, timeout %0d", env.timeout_req));

    // Random mixes, nonzero timeout, backpressure
    env.timeout_req = rnd(1, 10);
    random_weights();
    for (int i = 0; i < 3; i++) random_traffic(n, 10, 100, 40, 30);
    env.drain(20000);
    report_phase($sformatf("mixed, timeout %0d", env.timeout_req));

    // Partial timeout above 16 bits (the register is 24 bits wide): sparse messages, then a
    // partly filled flit must wait the whole timeout and then leave. The delivery limit of the
    // scoreboard grows by the timeout for this phase.
    begin
      longint pads_before;
      int limit_before;
      pads_before = env.model.timeout_pads;
      limit_before = env.sb.deliver_limit;
      env.timeout_req = int'(32'h1_0000) + rnd(1, 2000);
      env.sb.deliver_limit = limit_before + int'(env.timeout_req);
      env.set_sources(rnd(5, 10), 0, 0, 0, 1'b0);
      env.chan.set_backpressure(100, 0, 1);
      env.wait_cycles(rnd(50, 200));
      env.drain(env.timeout_req + 20000);
      report_phase($sformatf("long timeout %0d", env.timeout_req));
      env.sb.deliver_limit = limit_before;
      if (env.model.timeout_pads == pads_before) begin
        dnb_pack_log::error(
            $sformatf("no flit closed by the partial-flit timeout of %0d cycles", env.timeout_req),
            "timeout");
      end
    end

    env.model.final_check();
    check_coverage();
    dnb_pack_log::summary();
    if (dnb_pack_log::errors == 0) begin
      $display("TEST PASSED: dnb_tb_pack_unpack %s: %0d/%0d/%0d/%0d messages, %0d flits; %s",
               cfg.fmt_name, env.src[0].taken, env.src[1].taken, env.src[2].taken,
               env.src[3].taken, env.chan.flits, env.model.summary());
    end else begin
      $display("TEST FAILED: %0d errors", dnb_pack_log::errors);
      $fatal(1, "dnb_tb_pack_unpack: checks failed");
    end
    $finish;
  end

endmodule
