// dnb_tb_margin_sweep: unit bench of the margin engine (dnb_phy_rx_margin) against the eye model
//   (dnb_afe_eye), a PRBS source per lane and a compare model written from the specification.
//
// Sequence: per seed random eyes (left, right, down, up edges in steps) on every lane, one lane
//   with no left margin and one lane wider than the sweep; a MARGIN_TRAIN sweep of a lane group;
//   a MARGIN_ACTIVE sweep of data and spare lanes (spares idle); an sweep_abort mid-sweep; a reset
//   mid-sweep; a last sweep after the reset.
// Checks: every measured margin within one step of the margin computed from the eye (min(edge,
//   maximum step)); step counts 0 inside the eye, at most the limit up to the margin and above it
//   at the failing step; summary bits (MEASURED, NO_EDGE, SKIPPED); data lanes skipped in ACTIVE
//   with refused set; two reads on consecutive cycles from different results banks return each
//   its own lane's summary; one compare per measured step; after sweep_abort and reset every offset 0 and
//   the engine idle; the checker dnb_phy_rx_margin_sva bound to the engine; covergroups over
//   sweep modes, directions and outcomes reach 100%.
// Parameter RF selects the RF-control configuration (default), else Baseband-DFE (sweeps of
//   module 1; dv/tests/phy/margin_sweep_bbdfe).
module dnb_tb_margin_sweep #(
    parameter bit RF = 1'b1
);
  import dnb_pkg::*;
  import dnb_margin_pkg::*;

  localparam cfg_t CFG = RF ? CFG_RF_CONTROL : CFG_BASEBAND_DFE;
  localparam int NM = CFG.num_modules;
  localparam int P = CFG.lanes + CFG.spares;
  localparam int N = CFG.lanes;
  localparam int W = 16;
  localparam int OFS_W = MARGIN_OFS_W;
  localparam int LANE_W = $clog2(P);
  localparam int MOD_W = dnb_phy_pkg::PHY_MODULE_IDX_W;
  localparam int NL = NM * P;
  localparam int PHASE_MAX = 12;
  localparam int VREF_MAX = 10;
  localparam int ERR_LIMIT = 0;
  localparam int WORDS = 64;
  localparam int SETTLE = 10;
  localparam int EYE_SETTLE = 6;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int OUT_ZERO = 0;
  localparam int OUT_EDGE = 1;
  localparam int OUT_NO_EDGE = 2;
  localparam int OUT_SKIPPED = 3;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int mod_sweep;

  // Engine ports
  logic start;
  logic sweep_abort;
  margin_mode_e mode;
  logic [MOD_W-1:0] module_sel;
  logic [P-1:0] lane_mask;
  logic [NM-1:0][P-1:0] idle_lanes;
  logic busy;
  logic done;
  logic aborted;
  logic refused;
  logic [LANE_W-1:0] cur_lane;
  logic [NL*OFS_W-1:0] phase_ofs;
  logic [NL*OFS_W-1:0] vref_ofs;
  logic cmp_start;
  logic [MARGIN_LEN_W-1:0] cmp_length;
  logic [MOD_W-1:0] cmp_sel_module;
  logic [LANE_W-1:0] cmp_sel_lane;
  logic cmp_done;
  logic [15:0] cmp_err_count;
  logic res_rd;
  logic [LANE_W-1:0] res_lane;
  margin_dir_e res_dir;
  logic [MARGIN_STEP_W-1:0] res_step;
  logic res_valid;
  logic [15:0] res_data;

  // PRBS source (x^23 + x^18 + 1 per lane, chapter "Logical PHY"), eye, compare
  logic [NL-1:0][22:0] lfsr_q;
  logic [NL*W-1:0] tx_data;
  logic [NL*W-1:0] tx_d1;
  logic [NL*W-1:0] rx_data;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int i = 0; i < NL; i++) begin
      logic [ 22:0] s;
      logic [W-1:0] w;
      s = lfsr_q[i];
      for (int b = 0; b < W; b++) begin
        w[b] = s[22] ^ s[17];
        s = {s[21:0], w[b]};
      end
      lfsr_q[i] <= s;
      tx_data[i*W+:W] <= w;
    end
    tx_d1 <= tx_data;
  end

  dnb_afe_eye #(
      .NL(NL),
      .W(W),
      .OFS_W(OFS_W),
      .SETTLE_CYCLES(EYE_SETTLE)
  ) u_eye (
      .clk(clk),
      .tx_data(tx_data),
      .phase_ofs(phase_ofs),
      .vref_ofs(vref_ofs),
      .rx_data(rx_data)
  );

  dnb_margin_cmp_model #(
      .NM(NM),
      .P(P),
      .W(W),
      .LEN_W(MARGIN_LEN_W),
      .MOD_W(MOD_W),
      .LANE_W(LANE_W)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_start(cmp_start),
      .cmp_length(cmp_length),
      .sel_module(cmp_sel_module),
      .sel_lane(cmp_sel_lane),
      .exp_data(tx_d1),
      .rx_data(rx_data),
      .cmp_done(cmp_done),
      .err_count(cmp_err_count)
  );

  // Outputs for the logical PHY's link-health monitor (not used by this bench)
  (* maybe_unused *) logic [NM-1:0][P-1:0] under_margin;
  (* maybe_unused *) logic sum_valid;
  (* maybe_unused *) logic [MARGIN_STEP_W-1:0] sum_margin;

  dnb_phy_rx_margin #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .sweep_abort(sweep_abort),
      .mode(mode),
      .module_sel(module_sel),
      .lane_mask(lane_mask),
      .phase_steps(MARGIN_STEP_W'(PHASE_MAX)),
      .vref_steps(MARGIN_STEP_W'(VREF_MAX)),
      .err_limit(16'(ERR_LIMIT)),
      .words(MARGIN_LEN_W'(WORDS)),
      .settle(MARGIN_SETTLE_W'(SETTLE)),
      .idle_lanes(idle_lanes),
      .busy(busy),
      .done(done),
      .aborted(aborted),
      .refused(refused),
      .cur_lane(cur_lane),
      .under_margin(under_margin),
      .sum_valid(sum_valid),
      .sum_margin(sum_margin),
      .afe_rx_phase_ofs(phase_ofs),
      .afe_rx_vref_ofs(vref_ofs),
      .cmp_start(cmp_start),
      .cmp_length(cmp_length),
      .cmp_sel_module(cmp_sel_module),
      .cmp_sel_lane(cmp_sel_lane),
      .cmp_done(cmp_done),
      .cmp_err_count(cmp_err_count),
      .res_rd(res_rd),
      .res_lane(res_lane),
      .res_dir(res_dir),
      .res_step(res_step),
      .res_valid(res_valid),
      .res_data(res_data)
  );

  // Coverage: sweep modes, directions and outcomes
  covergroup cg_dir with function sample (int m, int d, int o);
    cp_mode: coverpoint m {bins train = {0}; bins active = {1};}
    cp_dir: coverpoint d {bins left = {0}; bins right = {1}; bins down = {2}; bins up = {3};}
    cp_out: coverpoint o {
      bins zero = {OUT_ZERO};
      bins at_edge = {OUT_EDGE};
      bins no_edge = {OUT_NO_EDGE};
      bins skipped = {OUT_SKIPPED};
    }
    x_mode_dir: cross cp_mode, cp_dir;
  endgroup
  covergroup cg_stop with function sample (int kind);
    cp_kind: coverpoint kind {bins done = {0}; bins aborted = {1}; bins reset = {2};}
  endgroup
  cg_dir cov_dir = new;
  cg_stop cov_stop = new;

  int eye[NL][4];  // left, right, down, up edge per lane

  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  task automatic read_res(input int lane, input int dir, input int step, output int data);
    @(posedge clk);
    res_rd   <= 1'b1;
    res_lane <= LANE_W'(unsigned'(lane));
    res_dir  <= margin_dir_e'(2'(unsigned'(dir)));
    res_step <= MARGIN_STEP_W'(unsigned'(step));
    @(posedge clk);
    res_rd <= 1'b0;
    while (!res_valid) @(posedge clk);
    data = int'(res_data);
  endtask

  // Two reads on consecutive cycles (summaries of lanes a and b, direction dir); the two words
  // must come back on consecutive cycles, in request order.
  task automatic read_pair(input int a, input int b, input int dir, output int da, output int db);
    int unsigned t0;
    @(posedge clk);
    res_rd   <= 1'b1;
    res_lane <= LANE_W'(unsigned'(a));
    res_dir  <= margin_dir_e'(2'(unsigned'(dir)));
    res_step <= '0;
    @(posedge clk);
    res_lane <= LANE_W'(unsigned'(b));
    @(posedge clk);
    res_rd <= 1'b0;
    t0 = cycle;
    while (!res_valid && cycle - t0 < 16) @(posedge clk);
    da = int'(res_data);
    @(posedge clk);
    if (!res_valid) fail($sformatf("reads of lanes %0d and %0d: no second res_valid", a, b));
    db = int'(res_data);
  endtask

  task automatic run_sweep(input margin_mode_e m, input logic [P-1:0] mask);
    int unsigned t0;
    @(posedge clk);
    mode       <= m;
    lane_mask  <= mask;
    module_sel <= MOD_W'(unsigned'(mod_sweep));
    start      <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    t0 = cycle;
    while (!done && cycle - t0 < WATCHDOG_CYCLES) @(posedge clk);
    if (!done) fail("sweep did not end");
    else cov_stop.sample(0);
    @(posedge clk);
    if (busy) fail("busy after done");
    if (phase_ofs != '0 || vref_ofs != '0) fail("offsets not 0 after the sweep");
  endtask

  function automatic int expected_margin(int lane, int dir);
    int mx;
    mx = (dir >= 2) ? VREF_MAX : PHASE_MAX;
    return (eye[lane][dir] < mx) ? eye[lane][dir] : mx;
  endfunction

  // Checks the results of one lane of module mod_sweep against its eye
  task automatic check_lane(input int x, input margin_mode_e m, input bit skip);
    int lane;
    lane = mod_sweep * P + x;
    for (int d = 0; d < 4; d++) begin
      int sum;
      int mg;
      int exp_mg;
      int mx;
      bit no_edge;
      mx = (d >= 2) ? VREF_MAX : PHASE_MAX;
      read_res(x, d, 0, sum);
      checks++;
      if (skip) begin
        if (sum != (1 << SUM_SKIPPED_BIT))
          fail($sformatf("lane %0d dir %0d: summary %h, expected SKIPPED", x, d, sum));
        cov_dir.sample(int'(m), d, OUT_SKIPPED);
        continue;
      end
      mg = sum & ((1 << MARGIN_STEP_W) - 1);
      no_edge = sum[SUM_NO_EDGE_BIT];
      exp_mg = expected_margin(lane, d);
      if (!sum[SUM_MEASURED_BIT] || sum[SUM_SKIPPED_BIT]) begin
        fail($sformatf("lane %0d dir %0d: summary %h not MEASURED", x, d, sum));
      end
      if (mg > exp_mg + 1 || mg < exp_mg - 1) begin
        fail($sformatf("lane %0d dir %0d: margin %0d, eye gives %0d", x, d, mg, exp_mg));
      end
      if (no_edge != (mg == mx)) begin
        fail($sformatf("lane %0d dir %0d: NO_EDGE %0d with margin %0d of %0d", x, d, no_edge, mg, mx
             ));
      end
      for (int s = 1; s <= mx && s <= mg + 1; s++) begin
        int c;
        read_res(x, d, s, c);
        if (s <= exp_mg && s <= mg && c != 0) begin
          fail($sformatf("lane %0d dir %0d step %0d inside the eye: %0d error words", x, d, s, c));
        end
        if (s <= mg && c > ERR_LIMIT)
          fail($sformatf("lane %0d dir %0d step %0d passed with %0d", x, d, s, c));
        if (s == mg + 1 && c <= ERR_LIMIT) begin
          fail($sformatf("lane %0d dir %0d step %0d failing step with count %0d", x, d, s, c));
        end
      end
      $display("lane %0d dir %0d: margin %0d (eye %0d, max %0d)", x, d, mg, eye[lane][d], mx);
      cov_dir.sample(int'(m), d, no_edge ? OUT_NO_EDGE : (mg == 0 ? OUT_ZERO : OUT_EDGE));
    end
  endtask

  task automatic check_quiet(input string where);
    if (busy) fail({where, ": engine busy"});
    if (phase_ofs != '0 || vref_ofs != '0) fail({where, ": offsets not 0"});
  endtask

  initial begin
    int unsigned n_cmp;
    logic [P-1:0] grp;
    errors      = 0;
    checks      = 0;
    cycle       = 0;
    mod_sweep   = NM - 1;
    rst_n       = 1'b0;
    start       = 1'b0;
    sweep_abort = 1'b0;
    mode        = MARGIN_TRAIN;
    module_sel  = '0;
    lane_mask   = '0;
    res_rd      = 1'b0;
    res_lane    = '0;
    res_dir     = DIR_LEFT;
    res_step    = '0;
    idle_lanes  = '0;
    for (int i = 0; i < NL; i++) lfsr_q[i] = 23'(32'h1357 + 32'(unsigned'(i)) * 32'h2468ACE);
    // Spares idle: the lanes N .. P-1 of every module (identity map)
    for (int m = 0; m < NM; m++) for (int x = N; x < P; x++) idle_lanes[m][x] = 1'b1;
    for (int i = 0; i < NL; i++) begin
      eye[i][0] = int'($urandom_range(13, 1));
      eye[i][1] = int'($urandom_range(13, 1));
      eye[i][2] = int'($urandom_range(11, 1));
      eye[i][3] = int'($urandom_range(11, 1));
    end
    eye[mod_sweep*P+1][0] = 0;  // no left margin
    eye[mod_sweep*P+2][1] = 40;  // wider than the sweep
    eye[mod_sweep*P+2][3] = 40;
    for (int i = 0; i < NL; i++) u_eye.set_eye(i, eye[i][0], eye[i][1], eye[i][2], eye[i][3]);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check_quiet("after reset");

    // Training-time sweep of a lane group
    grp = '0;
    for (int x = 0; x < 5; x++) grp[x] = 1'b1;
    grp[P-1] = 1'b1;
    n_cmp = u_cmp.starts;
    run_sweep(MARGIN_TRAIN, grp);
    if (refused || aborted) fail("TRAIN sweep: refused or aborted set");
    begin
      int exp_cmp;
      exp_cmp = 0;
      for (int x = 0; x < P; x++) begin
        if (grp[x]) begin
          for (int d = 0; d < 4; d++) begin
            int mx;
            int mg;
            int sum;
            mx = (d >= 2) ? VREF_MAX : PHASE_MAX;
            read_res(x, d, 0, sum);
            mg = sum & 15;
            exp_cmp += (mg == mx) ? mx : mg + 1;
          end
          check_lane(x, MARGIN_TRAIN, 1'b0);
        end
      end
      if (int'(u_cmp.starts - n_cmp) != exp_cmp) begin
        fail($sformatf(
             "TRAIN sweep ran %0d compares, results need %0d", u_cmp.starts - n_cmp, exp_cmp));
      end
    end

    // ACTIVE sweep: data lane 3 must be skipped, the spares swept
    grp = '0;
    grp[3] = 1'b1;
    for (int x = N; x < P; x++) grp[x] = 1'b1;
    run_sweep(MARGIN_ACTIVE, grp);
    if (!refused) fail("ACTIVE sweep with a data lane: refused not set");
    check_lane(3, MARGIN_ACTIVE, 1'b1);
    for (int x = N; x < P; x++) check_lane(x, MARGIN_ACTIVE, 1'b0);
    // Back-to-back reads of the skipped data lane 3 and the swept last spare, which sit in
    // different results banks: each word must be its own lane's summary.
    for (int d = 0; d < 4; d++) begin
      int s3;
      int sp;
      read_pair(3, P - 1, d, s3, sp);
      if (s3 != (1 << SUM_SKIPPED_BIT) || !sp[SUM_MEASURED_BIT] || sp[SUM_SKIPPED_BIT]) begin
        fail($sformatf("reads of lanes 3, %0d dir %0d: %h %h", P - 1, d, s3, sp));
      end
      read_pair(P - 1, 3, d, sp, s3);
      if (s3 != (1 << SUM_SKIPPED_BIT) || !sp[SUM_MEASURED_BIT] || sp[SUM_SKIPPED_BIT]) begin
        fail($sformatf("reads of lanes %0d, 3 dir %0d: %h %h", P - 1, d, sp, s3));
      end
      checks++;
    end

    // Abort mid-sweep
    @(posedge clk);
    mode      <= MARGIN_TRAIN;
    lane_mask <= P'(8'hF0);
    start     <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(2000, 20)) @(posedge clk);
    if (!busy) fail("sweep_abort test: sweep already ended");
    sweep_abort <= 1'b1;
    @(posedge clk);
    sweep_abort <= 1'b0;
    @(posedge clk);
    if (phase_ofs != '0 || vref_ofs != '0) fail("offsets not 0 after sweep_abort");
    // The dropped compare ends first (busy until then)
    repeat (WORDS + 10) @(posedge clk);
    check_quiet("after sweep_abort");
    if (!aborted) fail("aborted not set");
    else cov_stop.sample(1);

    // Reset mid-sweep, then a full sweep of two lanes
    @(posedge clk);
    lane_mask <= P'(8'h0C);
    start     <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(1500, 10)) @(posedge clk);
    if (!busy) fail("reset test: sweep already ended");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_quiet("after reset mid-sweep");
    if (aborted || refused || done) fail("status not cleared by reset");
    cov_stop.sample(2);
    run_sweep(MARGIN_TRAIN, P'(8'h0C));
    check_lane(2, MARGIN_TRAIN, 1'b0);
    check_lane(3, MARGIN_TRAIN, 1'b0);

    $display("coverage: directions/modes/outcomes %0.1f%%, sweep ends %0.1f%%",
             cov_dir.get_inst_coverage(), cov_stop.get_inst_coverage());
    if (cov_dir.get_inst_coverage() < 100.0 || cov_stop.get_inst_coverage() < 100.0) begin
      fail("coverage below 100%");
    end
    if (checks == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED (%0d direction results checked)", checks);
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(4 * WATCHDOG_CYCLES);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

  bind dnb_phy_rx_margin dnb_phy_rx_margin_sva #(
      .CFG(CFG)
  ) u_sva (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_abort(sweep_abort),
      .mode_q(mode_q),
      .idle_lanes(idle_lanes),
      .busy(busy),
      .done(done),
      .afe_rx_phase_ofs(afe_rx_phase_ofs),
      .afe_rx_vref_ofs(afe_rx_vref_ofs),
      .cmp_start(cmp_start),
      .cmp_done(cmp_done),
      .cmp_sel_module(cmp_sel_module),
      .cmp_sel_lane(cmp_sel_lane),
      .res_rd(res_rd),
      .res_valid(res_valid)
  );

endmodule
