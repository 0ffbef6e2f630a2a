// dnb_tb_phy_pair_skew: logical PHY pair test: dnb_phy_tx -> lane channel with per-lane skew ->
// dnb_phy_rx, with the test in the role of both dies' link training state machines.
//
// Sequence (chapter "Link training state machine", pattern substates): QUIET; REPAIRCLK
// (PAT_CLOCK, CMP_TRACK clean, then with a forwarded-clock lock drop on one module); REPAIRVAL
// (PAT_ALIGN, CMP_ALIGN); REVERSAL (PAT_LANEID, CMP_LANEID with bit errors injected on one lane);
// REPAIRMB (PAT_PRBS, CMP_PRBS with bit errors on two lanes, one over and one within the error
// limit); DATATRAIN with a dead lane not in rx_fail (only it may fail, alignment must still end
// within the 4 ALIGN periods); DATATRAIN (scr_init 0, PAT_ALIGN then PAT_PRBS after 4 periods,
// CMP_ALIGN_PRBS); LINKINIT
// (PAT_DATA idle, framing on); ACTIVE with random RDI words; then, with scrambling off for the
// first pass and on for the second, a retrain through DATATRAIN, LINKINIT and ACTIVE again. The
// channel delays each lane by a random number of bits up to the deskew limit of the chapter
// "Logical PHY" (min(deskew_depth, 32) - 4 words between the earliest and the latest lane).
// Checks: compare results and per-lane error counters (exact expected counts), the synchronized
// forwarded-clock lock given to the LTSM (rx_clk_lock) before, during and after the lock drop,
// the received RDI stream equals the accepted one (order, no loss, no extra word, no framing
// error), and the transmit lane words (dnb_phy_tx_port_mon: patterns, striping, scrambler, valid
// framing), the RDI-accept-to-pl_valid latency against the chapter's budget (transmit 1 strobe,
// receive 2 cycles) plus the channel, and the checker dnb_phy_sva on both units.
// Parameter RF selects the RF-control configuration (default Baseband-DFE).
module dnb_tb_phy_pair_skew #(
    parameter bit RF = 1'b0
);
  import dnb_pkg::*;
  import dnb_phy_pkg::*;

  localparam cfg_t CFG = RF ? CFG_RF_CONTROL : CFG_BASEBAND_DFE;
  localparam int NM = CFG.num_modules;
  localparam int P = CFG.lanes + CFG.spares;
  localparam int W = CFG.word_w;
  localparam int NL = NM * P + NM;
  localparam int DATA_W = rdi_bytes(CFG) * 8;
  localparam int DLIM = ((CFG.deskew_depth < 32) ? CFG.deskew_depth : 32) - 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int DATA_WORDS = 2000;
  localparam logic [2:0] MON_OFF = 3'd0;
  localparam logic [2:0] MON_ALIGN = 3'd1;
  localparam logic [2:0] MON_ALIGN_PRBS = 3'd2;
  localparam logic [2:0] MON_LANEID = 3'd3;
  localparam logic [2:0] MON_DATA = 3'd4;
  localparam logic [2:0] MON_PRBS = 3'd5;
  // Budget of chapter "Latency and throughput budget": logical PHY receive, lane words to RDI word
  localparam int RX_LATENCY_CYCLES = 2;
  // Logical PHY transmit, RDI accept to lane words, in strobes
  localparam int TX_LATENCY_STROBES = 1;

  // Set by its declaration, before any process runs: an assignment at time 0 could make a
  // falling edge at time 0 that some processes see and others do not.
  logic                                                        clk = 1'b0;
  logic                                                        rst_n;
  int unsigned                                                 cycle;
  int unsigned                                                 errors;
  int unsigned                                                 reports;

  // AFE ports of both dies
  logic                     [                 NM*P*W-1:0]      afe_tx_data;
  logic                     [                   NM*W-1:0]      afe_tx_valid;
  logic                     [                   NM*W-1:0]      afe_tx_track;
  logic                                                        afe_tx_strobe;
  logic                     [                   NM*P-1:0]      afe_tx_lane_en;
  logic                     [                 NM*P*W-1:0]      afe_rx_data;
  logic                     [                   NM*W-1:0]      afe_rx_valid;
  logic                     [                   NM*W-1:0]      afe_rx_track;
  logic                     [                     NM-1:0]      afe_rx_strobe;
  logic                     [                     NM-1:0]      afe_rx_clk_lock;
  logic                     [                   NM*P-1:0]      afe_rx_lane_en;

  // Channel configuration
  logic                     [                     NL-1:0][8:0] delay;
  logic                     [                     NM-1:0]      chan_reversed;
  logic                     [                     NM-1:0]      chan_lag;
  logic                     [                 NM*P*W-1:0]      err_xor;
  logic                     [                   NM*P-1:0]      stuck0;

  // Receive unit side ports
  dnb_reg_pkg::ctrl_lane_t                                     lane_ctrl;
  logic                     [dnb_reg_pkg::LANE_ERR_W-1:0]      lane_err_count;
  logic                                                        evt_framing_error;
  dnb_reg_pkg::err_report_t                                    err_report;

  // Test state
  logic                     [                        2:0]      mon_mode;
  logic                                                        drv_en;
  int unsigned                                                 valid_pct;
  int unsigned                                                 words_sent;
  int unsigned                                                 words_recvd;
  logic                                                        chk_rx_events;
  logic                     [                 DATA_W-1:0]      exp_q             [ $];
  int unsigned                                                 mon_errors;
  int unsigned                                                 mon_data;
  int unsigned                                                 mon_idle;
  int unsigned                                                 mon_align;
  int unsigned                                                 mon_prbs;
  int unsigned                                                 mon_laneid;
  int unsigned                                                 mon_reloads;
  int                                                          exp_cnt           [NM] [P];
  int                                                          period = 1;
  rate_e                                                       rate;
  int unsigned                                                 words_target;
  logic                     [                        1:0]      scnt;
  int unsigned                                                 sent_cycle        [ $];
  int unsigned                                                 lat_min;
  int unsigned                                                 lat_max;
  int                                                          sabotage;
  int                                                          pre_cmp_strobes;

  dnb_rdi_if #(.CFG(CFG)) rdi_a ();
  dnb_rdi_if #(.CFG(CFG)) rdi_b ();
  dnb_phy_ctrl_if #(.CFG(CFG)) ctrl_a ();
  dnb_phy_ctrl_if #(.CFG(CFG)) ctrl_b ();

  // RDI state handshake of both dies (dnb_ltsm's part of the RDI in the product; no unit of the
  // pair uses it). The test in the adapter's role requests ACTIVE and never acknowledges a stall;
  // in the LTSM's role it never stalls, reports ACTIVE while die A's transmit is open (RESET
  // otherwise) and the rate, width and modules it sets on the units.
  assign rdi_a.lp_state_req = RDI_REQ_ACTIVE;
  assign rdi_a.lp_stall_ack = 1'b0;
  assign rdi_a.pl_state_sts = (ctrl_a.tx_data_en === 1'b1) ? RDI_STS_ACTIVE : RDI_STS_RESET;
  assign rdi_a.pl_stall_req = 1'b0;
  assign rdi_a.pl_rate = ctrl_a.rate;
  assign rdi_a.pl_width = ctrl_a.width;
  assign rdi_a.pl_modules = 4'(ctrl_a.module_active);
  assign rdi_b.lp_state_req = RDI_REQ_ACTIVE;
  assign rdi_b.lp_stall_ack = 1'b0;
  assign rdi_b.pl_state_sts = (ctrl_a.tx_data_en === 1'b1) ? RDI_STS_ACTIVE : RDI_STS_RESET;
  assign rdi_b.pl_stall_req = 1'b0;
  assign rdi_b.pl_rate = ctrl_b.rate;
  assign rdi_b.pl_width = ctrl_b.width;
  assign rdi_b.pl_modules = 4'(ctrl_b.module_active);

  dnb_phy_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .rdi           (rdi_a),
      .ctrl          (ctrl_a),
      .afe_tx_data   (afe_tx_data),
      .afe_tx_valid  (afe_tx_valid),
      .afe_tx_track  (afe_tx_track),
      .afe_tx_strobe (afe_tx_strobe),
      .afe_tx_lane_en(afe_tx_lane_en),
      .idle_prbs     (1'b0)
  );

  dnb_phy_chan_model #(
      .CFG(CFG)
  ) u_chan (
      .clk      (clk),
      .tx_data  (afe_tx_data),
      .tx_valid (afe_tx_valid),
      .tx_track (afe_tx_track),
      .tx_strobe(afe_tx_strobe),
      .delay    (delay),
      .reversed (chan_reversed),
      .lag      (chan_lag),
      .err_xor  (err_xor),
      .stuck0   (stuck0),
      .rx_data  (afe_rx_data),
      .rx_valid (afe_rx_valid),
      .rx_track (afe_rx_track),
      .rx_strobe(afe_rx_strobe)
  );

  // Margin sweeps and link health are off in this bench (controls 0); their outputs are unused.
  (* maybe_unused *) dnb_margin_pkg::margin_status_t margin_status;
  (* maybe_unused *) dnb_margin_pkg::margin_events_t margin_events;
  (* maybe_unused *) logic [NM*P*dnb_margin_pkg::MARGIN_OFS_W-1:0] afe_rx_phase_ofs;
  (* maybe_unused *) logic [NM*P*dnb_margin_pkg::MARGIN_OFS_W-1:0] afe_rx_vref_ofs;

  dnb_phy_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .rdi              (rdi_b),
      .ctrl             (ctrl_b),
      .afe_rx_data      (afe_rx_data),
      .afe_rx_valid     (afe_rx_valid),
      .afe_rx_track     (afe_rx_track),
      .afe_rx_strobe    (afe_rx_strobe),
      .afe_rx_clk_lock  (afe_rx_clk_lock),
      .afe_rx_lane_en   (afe_rx_lane_en),
      .loopback         (1'b0),
      .lb_tx_data       ('0),
      .lb_tx_valid      ('0),
      .lb_tx_track      ('0),
      .lb_tx_strobe     (1'b0),
      .lane_ctrl        (lane_ctrl),
      .lane_err_count   (lane_err_count),
      .evt_framing_error(evt_framing_error),
      .err_report       (err_report),
      .margin_ctrl      ('0),
      .margin_status    (margin_status),
      .margin_events    (margin_events),
      .afe_rx_phase_ofs (afe_rx_phase_ofs),
      .afe_rx_vref_ofs  (afe_rx_vref_ofs)
  );

  dnb_phy_tx_port_mon #(
      .CFG(CFG)
  ) u_mon (
      .clk           (clk),
      .rst_n         (rst_n),
      .afe_tx_data   (afe_tx_data),
      .afe_tx_valid  (afe_tx_valid),
      .afe_tx_track  (afe_tx_track),
      .afe_tx_strobe (afe_tx_strobe),
      .afe_tx_lane_en(afe_tx_lane_en),
      .lp_valid      (rdi_a.lp_valid),
      .lp_data       (rdi_a.lp_data),
      .pl_trdy       (rdi_a.pl_trdy),
      .mode          (mon_mode),
      .scr_en        (ctrl_a.scr_en),
      .scr_init      (ctrl_a.scr_init),
      .tx_data_en    (ctrl_a.tx_data_en),
      .tx_pattern_cur(ctrl_a.tx_pattern_cur),
      .tx_reversed   (ctrl_a.tx_reversed),
      .tx_fail       (ctrl_a.tx_fail),
      .errors        (mon_errors),
      .data_checked  (mon_data),
      .idle_checked  (mon_idle),
      .align_periods (mon_align),
      .prbs_checked  (mon_prbs),
      .laneid_checked(mon_laneid),
      .reloads       (mon_reloads)
  );

  // Logical PHY checker on the transmit unit (die A's control) and the receive unit (die B's)
  dnb_phy_sva #(
      .CFG(CFG)
  ) u_phy_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .tx_strobe       (afe_tx_strobe),
      .tx_pattern      (ctrl_a.tx_pattern),
      .tx_data_en      (ctrl_a.tx_data_en),
      .tx_pattern_cur  (ctrl_a.tx_pattern_cur),
      .tx_align_wrap   (ctrl_a.tx_align_wrap),
      .tx_width        (ctrl_a.width),
      .tx_module_active(ctrl_a.module_active),
      .tx_reversed     (ctrl_a.tx_reversed),
      .tx_half_upper   (ctrl_a.tx_half_upper),
      .tx_fail         (ctrl_a.tx_fail),
      .pl_trdy         (rdi_a.pl_trdy),
      .afe_tx_data     (afe_tx_data),
      .afe_tx_valid    (afe_tx_valid),
      .afe_tx_track    (afe_tx_track),
      .afe_tx_lane_en  (afe_tx_lane_en),
      .tx_sel          (u_tx.map_sel),
      .tx_hsel         (u_tx.map_hsel),
      .rx_width        (ctrl_b.width),
      .rx_module_active(ctrl_b.module_active),
      .rx_half_upper   (ctrl_b.rx_half_upper),
      .rx_fail         (ctrl_b.rx_fail),
      .rx_frame_en     (ctrl_b.rx_frame_en),
      .cmp_mode        (ctrl_b.cmp_mode),
      .cmp_start       (ctrl_b.cmp_start),
      .cmp_done        (ctrl_b.cmp_done),
      .cmp_lane_fail   (ctrl_b.cmp_lane_fail),
      .cmp_lane_skew   (ctrl_b.cmp_lane_skew),
      .cmp_valid_fail  (ctrl_b.cmp_valid_fail),
      .cmp_track_fail  (ctrl_b.cmp_track_fail),
      .pl_valid        (rdi_b.pl_valid),
      .afe_rx_lane_en  (afe_rx_lane_en),
      .rx_sel          (u_rx.map_sel),
      .rx_hsel         (u_rx.map_hsel),
      .tx_idle_prbs    (1'b0),
      .rx_monitor_idle (u_rx.monitor_idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Clock, transmit strobe (from a flop: every cycle at 8 GT/s, every 2nd at 4, every 4th at 2),
  // watchdog
  // ---------------------------------------------------------------------------------------------

  initial begin
    scnt = '0;
    afe_tx_strobe = 1'b0;
    forever #1ns clk = !clk;
  end

  always @(posedge clk) begin
    scnt <= scnt + 2'd1;
    afe_tx_strobe <= ((int'(scnt) + 1) % period) == 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "dnb_tb_phy_pair_skew watchdog");
    end
  end

  // Random integer in [0, n), n > 0.
  function automatic int below(input int n);
    return int'($urandom % unsigned'(n));
  endfunction


  task automatic report(input string msg);
    errors++;
    if (reports < MAX_REPORTS) $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    reports++;
  endtask

  task automatic fatal(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "dnb_tb_phy_pair_skew failed");
  endtask

  // ---------------------------------------------------------------------------------------------
  // RDI transmit driver and receive scoreboard
  //
  // Ordering at the rising edge: the units' registers, the channel model, the strobe and these
  // two processes all act at the rising edge of clk. The driver and the scoreboard read every
  // value through the clocking block smp, which gives the value of the time step before the edge
  // (#1step), so nothing they see depends on the order in which the edge processes run (or on
  // whether they are written as always blocks or as forever loops). They share no variable that
  // one of them writes at the edge: the scoreboard itself watches the transmit handshake and
  // keeps the expected words, and the driver draws its random values from a generator of its
  // own. The test's LTSM role (below) acts at the falling edge only.
  // ---------------------------------------------------------------------------------------------

  logic              tx_lp_valid;
  logic [DATA_W-1:0] tx_lp_data;
  logic              tx_pl_trdy;
  logic              rx_pl_valid;
  logic [DATA_W-1:0] rx_pl_data;
  logic              rx_pl_frame_err;
  logic [      31:0] drv_rng;

  assign tx_lp_valid     = rdi_a.lp_valid;
  assign tx_lp_data      = rdi_a.lp_data;
  assign tx_pl_trdy      = rdi_a.pl_trdy;
  assign rx_pl_valid     = rdi_b.pl_valid;
  assign rx_pl_data      = rdi_b.pl_data;
  assign rx_pl_frame_err = rdi_b.pl_frame_err;

  clocking smp @(posedge clk);
    default input #1step;
    input rst_n;
    input cycle;
    input tx_lp_valid;
    input tx_lp_data;
    input tx_pl_trdy;
    input rx_pl_valid;
    input rx_pl_data;
    input rx_pl_frame_err;
    input evt_framing_error;
    input err_report;
    input drv_en;
    input valid_pct;
    input chk_rx_events;
  endclocking

  // The driver's random numbers: xorshift32, seeded from the simulation seed.
  function automatic logic [31:0] xorshift(input logic [31:0] x);
    logic [31:0] y;
    y = x ^ (x << 13);
    y = y ^ (y >> 17);
    return y ^ (y << 5);
  endfunction

  task automatic drv_next(output logic [31:0] r);
    drv_rng = xorshift(drv_rng);
    r = drv_rng;
  endtask

  task automatic rand_word(output logic [DATA_W-1:0] w);
    logic [31:0] r;
    for (int k = 0; k < DATA_W / 32; k++) begin
      drv_next(r);
      w[32*k+:32] = r;
    end
  endtask

  always @(smp) begin
    logic [      31:0] r;
    logic [DATA_W-1:0] w;
    if (!smp.rst_n) begin
      rdi_a.lp_valid <= 1'b0;
      rdi_a.lp_data  <= '0;
    end else if (!smp.tx_lp_valid || smp.tx_pl_trdy) begin
      // A word offered is held until it is taken.
      drv_next(r);
      rand_word(w);
      rdi_a.lp_valid <= smp.drv_en && ((r % 100) < smp.valid_pct);
      rdi_a.lp_data  <= w;
    end
  end

  always @(smp) begin
    logic        [DATA_W-1:0] w;
    int unsigned              lat;
    if (!smp.rst_n) begin
      words_sent  <= 0;
      words_recvd <= 0;
    end else begin
      if (smp.tx_lp_valid && smp.tx_pl_trdy) begin
        // +SABOTAGE=1 (check of the test): one expected word altered, the test must fail.
        exp_q.push_back(
            smp.tx_lp_data ^ {{(DATA_W - 1) {1'b0}}, sabotage == 1 && words_sent == 100});
        sent_cycle.push_back(smp.cycle);
        words_sent <= words_sent + 1;
      end
      if (smp.rx_pl_valid === 1'b1) begin
        if (exp_q.size() == 0) begin
          report("pl_valid with no word outstanding");
        end else begin
          w   = exp_q.pop_front();
          lat = smp.cycle - sent_cycle.pop_front();
          if (lat < lat_min) lat_min = lat;
          if (lat > lat_max) lat_max = lat;
          if (smp.rx_pl_data !== w) begin
            report($sformatf("RDI word %0d differs from the word sent", words_recvd));
          end
          if (smp.rx_pl_frame_err !== 1'b0)
            report($sformatf("RDI word %0d with pl_frame_err", words_recvd));
        end
        words_recvd <= words_recvd + 1;
      end else if (smp.rx_pl_valid !== 1'b0) begin
        report("pl_valid unknown");
      end
      if (smp.chk_rx_events) begin
        if (smp.evt_framing_error !== 1'b0) report("framing error event on a clean channel");
        if (smp.err_report.valid !== 1'b0) begin
          report($sformatf(
                 "error report %0h context %0h on a clean channel",
                 smp.err_report.code,
                 smp.err_report.err_context
                 ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // LTSM role
  // ---------------------------------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Time for the new pattern to reach every receive lane before the compare starts (the
  // sideband START handshake of the chapter "Link training state machine" takes longer): the
  // channel delay, the deskew FIFOs and the receive pipeline.
  task automatic wait_pattern_in_flight();
    wait_cycles(pre_cmp_strobes * period);
  endtask

  task automatic set_common(input logic scr_en, input logic scr_init);
    ctrl_a.scr_en   = scr_en;
    ctrl_b.scr_en   = scr_en;
    ctrl_a.scr_init = scr_init;
    ctrl_b.scr_init = scr_init;
  endtask

  task automatic set_pattern(input train_pattern_e p);
    int n;
    ctrl_a.tx_pattern = p;
    n = 0;
    while (ctrl_a.tx_pattern_cur != p) begin
      @(negedge clk);
      n++;
      if (n > 300 * period) fatal($sformatf("tx_pattern_cur did not reach pattern %0d", p));
    end
  endtask

  task automatic start_compare(input cmp_mode_e mode, input int len, input int limit);
    ctrl_b.cmp_mode      = mode;
    ctrl_b.cmp_length    = 24'(unsigned'(len));
    ctrl_b.cmp_err_limit = 16'(unsigned'(limit));
    ctrl_b.cmp_start     = 1'b1;
    @(negedge clk);
    ctrl_b.cmp_start = 1'b0;
  endtask

  task automatic wait_done(input int limit);
    int n;
    n = 0;
    while (ctrl_b.cmp_done !== 1'b1) begin
      @(negedge clk);
      n++;
      if (n > limit * period) fatal("cmp_done did not come");
    end
  endtask

  // Single-bit error on receive lane (m, x), bit j, in the next receive strobe of module m.
  task automatic inject(input int m, input int x, input int j);
    while (afe_rx_strobe[m] !== 1'b1) @(negedge clk);
    err_xor[(m*P+x)*W+j] = 1'b1;
    @(negedge clk);
    err_xor = '0;
  endtask

  task automatic expect_lane_vec(input string what, input logic [NM-1:0][P-1:0] got,
                                 input logic [NM-1:0][P-1:0] exp);
    if (got !== exp) begin
      for (int m = 0; m < NM; m++) begin
        if (got[m] !== exp[m]) begin
          report($sformatf("%s module %0d: %h, expected %h", what, m, got[m], exp[m]));
        end
      end
    end
  endtask

  task automatic clear_exp_cnt();
    for (int m = 0; m < NM; m++) for (int x = 0; x < P; x++) exp_cnt[m][x] = 0;
  endtask

  // Reads every per-lane counter through the select and compares with exp_cnt; also a select
  // outside the configuration.
  task automatic check_counters(input string what);
    for (int m = 0; m < NM; m++) begin
      for (int x = 0; x < P; x++) begin
        lane_ctrl.sel_module = 2'(unsigned'(m));
        lane_ctrl.sel_lane   = 7'(unsigned'(x));
        wait_cycles(5);
        if (lane_err_count !== 16'(unsigned'(exp_cnt[m][x]))) begin
          report($sformatf(
                 "%s: error counter of lane %0d.%0d = %0d, expected %0d",
                 what,
                 m,
                 x,
                 lane_err_count,
                 exp_cnt[m][x]
                 ));
        end
      end
    end
    lane_ctrl.sel_module = 2'(NM - 1);
    lane_ctrl.sel_lane   = 7'(P);
    wait_cycles(5);
    if (lane_err_count !== '0)
      report($sformatf("%s: counter of lane %0d reads %0d", what, P, lane_err_count));
    if (NM < 4) begin
      lane_ctrl.sel_module = 2'(NM);
      lane_ctrl.sel_lane   = 7'(0);
      wait_cycles(5);
      if (lane_err_count !== '0)
        report($sformatf("%s: counter of module %0d reads %0d", what, NM, lane_err_count));
    end
  endtask

  // Error words the CMP_PRBS check sees for one bit error at bit j of receive word k: the word
  // itself and the words holding the bits 18 and 23 later (the check's two taps).
  function automatic int prbs_words(input int j);
    int a;
    int b;
    a = (j + 18) / 16;
    b = (j + 23) / 16;
    return (a == b) ? 2 : 3;
  endfunction

  // MBTRAIN.DATATRAIN: ALIGN, the compare started, ALIGN_TX_PERIODS more ALIGN periods, PRBS.
  // With dead_m >= 0 the receive lane (dead_m, dead_x), not in rx_fail, reads 0 throughout: it
  // never bit-locks, so the deskew arms on its time bound and must still align every other lane
  // before ALIGN ends; the dead lane alone fails (an all-zero lane passes the PRBS check: zero is
  // a fixed point of the recurrence, and the check counts no error word on it).
  task automatic datatrain(input string what, input int dead_m = -1, input int dead_x = 0);
    int wraps;
    logic [NM-1:0][P-1:0] zero;
    logic [NM-1:0][P-1:0] exp_fail;
    zero = '0;
    exp_fail = '0;
    stuck0 = '0;
    if (dead_m >= 0) begin
      exp_fail[dead_m][dead_x] = 1'b1;
      stuck0[dead_m*P+dead_x]  = 1'b1;
    end
    set_common(ctrl_a.scr_en, 1'b0);
    ctrl_a.tx_pattern = PAT_ALIGN;
    mon_mode = MON_ALIGN_PRBS;
    set_pattern(PAT_ALIGN);
    wait_pattern_in_flight();
    start_compare(CMP_ALIGN_PRBS, 800, 0);
    wraps = 0;
    while (wraps < ALIGN_TX_PERIODS) begin
      @(negedge clk);
      if (ctrl_a.tx_align_wrap === 1'b1) wraps++;
      if (cycle > WATCHDOG_CYCLES) fatal("no tx_align_wrap");
    end
    ctrl_a.tx_pattern = PAT_PRBS;
    wait_done(3000);
    stuck0 = '0;
    expect_lane_vec({what, " CMP_ALIGN_PRBS cmp_lane_fail"}, ctrl_b.cmp_lane_fail, exp_fail);
    expect_lane_vec({what, " CMP_ALIGN_PRBS cmp_lane_skew"}, ctrl_b.cmp_lane_skew, zero);
    if (ctrl_b.cmp_valid_fail !== '0) report({what, " CMP_ALIGN_PRBS cmp_valid_fail"});
    if (ctrl_b.align_done !== 1'b1) report({what, " align_done low after CMP_ALIGN_PRBS"});
    if (ctrl_b.rx_scr_sync !== 1'b1) report({what, " rx_scr_sync low after CMP_ALIGN_PRBS"});
    clear_exp_cnt();
    check_counters({what, " CMP_ALIGN_PRBS"});
  endtask

  task automatic linkinit_active(input string what);
    mon_mode = MON_OFF;
    ctrl_a.tx_pattern = PAT_DATA;
    ctrl_a.tx_data_en = 1'b0;
    ctrl_b.rx_frame_en = 1'b1;
    set_pattern(PAT_DATA);
    wait_cycles(8);
    mon_mode = MON_DATA;
    chk_rx_events = 1'b1;
    wait_cycles(64);
    if (ctrl_b.rx_scr_sync !== 1'b1) report({what, " rx_scr_sync low in LINKINIT"});
    // ACTIVE
    ctrl_a.tx_data_en = 1'b1;
    drv_en = 1'b1;
    words_target = words_sent + unsigned'(DATA_WORDS / period);
    while (words_sent < words_target) begin
      @(negedge clk);
      if (cycle % 500 == 0) valid_pct = unsigned'(20 + below(81));
    end
    drv_en = 1'b0;
    while (rdi_a.lp_valid) @(negedge clk);
    wait_cycles((20 + 2 * DLIM) * period);
    if (words_recvd != words_sent || exp_q.size() != 0) begin
      report($sformatf("%s: %0d RDI words sent, %0d received", what, words_sent, words_recvd));
    end
    // Leave ACTIVE: transmit closed, block finished, idle.
    ctrl_a.tx_data_en = 1'b0;
    wait_cycles(8);
    chk_rx_events = 1'b0;
    mon_mode = MON_OFF;
    ctrl_b.rx_frame_en = 1'b0;
  endtask

  initial begin
    logic [NM-1:0][P-1:0] zero;
    logic [NM-1:0][P-1:0] exp_fail;
    logic [NM-1:0][P-1:0] exp_mir;
    int lane_a_m;
    int lane_a_x;
    int lane_b_m;
    int lane_b_x;
    int lane_c_m;
    int lane_c_x;
    int lane_d_m;
    int lane_d_x;
    int maxd;
    int mind;
    int j;
    int sd;
    int seed_num;
    int rev;
    int skew_words;
    int lat_bound;
    zero = '0;
    if (!$value$plusargs("SABOTAGE=%d", sabotage)) sabotage = 0;
    // +PRE_CMP_STROBES=n: strobes from tx_pattern_cur = P to cmp_start (default 2 * DLIM + 16).
    if (!$value$plusargs("PRE_CMP_STROBES=%d", pre_cmp_strobes)) pre_cmp_strobes = 2 * DLIM + 16;
    // +SKEW_WORDS=n: largest aligned-word skew between lanes (default and at most the limit).
    if (!$value$plusargs("SKEW_WORDS=%d", skew_words)) skew_words = DLIM;
    if (skew_words < 1 || skew_words > DLIM) skew_words = DLIM;
    lat_min = '1;
    lat_max = 0;
    // Rate: +RATE=0/1/2 (rate_e), else by seed: 1 -> 8 GT/s, 2 -> 4 GT/s, 3 -> 2 GT/s, others 8;
    // limited to the configuration's maximum.
    if (!$value$plusargs("verilator+seed+%d", seed_num)) seed_num = 1;
    drv_rng = 32'h9E37_79B9 ^ unsigned'(seed_num);
    if (!$value$plusargs("RATE=%d", sd)) sd = (seed_num == 2) ? 1 : ((seed_num == 3) ? 0 : 2);
    rate = rate_e'(sd);
    // RF-control runs at 4 GT/s at most.
    if (rate > CFG.max_rate) rate = CFG.max_rate;
    period = (rate == RATE_GT8) ? 1 : ((rate == RATE_GT4) ? 2 : 4);
    errors = 0;
    reports = 0;
    cycle = 0;
    rst_n = 1'b0;
    mon_mode = MON_OFF;
    drv_en = 1'b0;
    valid_pct = 70;
    chk_rx_events = 1'b0;
    err_xor = '0;
    stuck0 = '0;
    // Reversed wiring (+REVERSED=mask, else by seed: 1 none, 2 every module, 3 the last module).
    if (!$value$plusargs("REVERSED=%d", rev)) begin
      rev = (seed_num == 2) ? (1 << NM) - 1 : ((seed_num == 3) ? 1 << (NM - 1) : 0);
    end
    chan_reversed = NM'(unsigned'(rev));
    chan_lag = '0;
    // Modules strobe in different cycles of the strobe period below 8 GT/s.
    if (NM > 1 && period > 1) chan_lag[NM-1] = 1'b1;
    afe_rx_clk_lock = '1;
    lane_ctrl = '0;
    if (dnb_phy_ref_pkg::self_check() != 0) fatal("reference functions fail the chapter examples");
    // Channel: per-lane delay of 16 * w + b bits, aligned-word skew at most DLIM words.
    maxd = 0;
    mind = 1 << 30;
    for (int k = 0; k < NL; k++) begin
      int w;
      int b;
      w = below(skew_words);
      b = below(16);
      delay[k] = 9'(unsigned'(16 * w + b));
    end
    // The skew limit itself on one random lane, zero delay on another.
    delay[below(NL)] = 9'(unsigned'(16 * (skew_words - 1) + 1 + below(15)));
    delay[below(NL)] = 9'(0);
    for (int k = 0; k < NL; k++) begin
      if (int'(delay[k]) > maxd) maxd = int'(delay[k]);
      if (int'(delay[k]) < mind) mind = int'(delay[k]);
    end
    $display("channel: %0d lanes, delays %0d..%0d bits, deskew limit %0d words, rate %s", NL, mind,
             maxd, DLIM, rate.name());
    $display("channel: reversed wiring %b, strobe lag %b", chan_reversed, chan_lag);
    for (int k = 0; k < NL; k++) begin
      $display("channel: %s lane %0d.%0d delay %0d bits (%0d words + %0d)",
               (k < NM * P) ? "data" : "valid", (k < NM * P) ? k / P : k - NM * P,
               (k < NM * P) ? k % P : 0, delay[k], delay[k] / 16, delay[k] % 16);
    end
    // Both dies' LTSMs: maps cleared, full width, all modules, one-word blocks.
    foreach (ctrl_a.module_active[m]) ctrl_a.module_active[m] = 1'b1;
    ctrl_b.module_active = ctrl_a.module_active;
    ctrl_a.rate = rate;
    ctrl_b.rate = rate;
    ctrl_a.width = WIDTH_FULL;
    ctrl_b.width = WIDTH_FULL;
    ctrl_a.blk_words_log2 = 2'd0;
    ctrl_b.blk_words_log2 = 2'd0;
    set_common(1'b0, 1'b1);
    ctrl_a.tx_pattern = PAT_QUIET;
    ctrl_a.tx_data_en = 1'b0;
    ctrl_a.tx_reversed = '0;
    ctrl_a.tx_half_upper = '0;
    ctrl_a.tx_fail = '0;
    ctrl_a.rx_half_upper = '0;
    ctrl_a.rx_fail = '0;
    ctrl_a.rx_frame_en = 1'b0;
    ctrl_a.cmp_mode = CMP_NONE;
    ctrl_a.cmp_start = 1'b0;
    ctrl_a.cmp_length = '0;
    ctrl_a.cmp_err_limit = '0;
    ctrl_b.tx_pattern = PAT_QUIET;
    ctrl_b.tx_data_en = 1'b0;
    ctrl_b.tx_reversed = '0;
    ctrl_b.tx_half_upper = '0;
    ctrl_b.tx_fail = '0;
    ctrl_b.rx_half_upper = '0;
    ctrl_b.rx_fail = '0;
    ctrl_b.rx_frame_en = 1'b0;
    ctrl_b.cmp_mode = CMP_NONE;
    ctrl_b.cmp_start = 1'b0;
    ctrl_b.cmp_length = '0;
    ctrl_b.cmp_err_limit = '0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(40);
    set_pattern(PAT_QUIET);

    // MBINIT.REPAIRCLK: clean, then a lock drop on the last module.
    set_pattern(PAT_CLOCK);
    wait_pattern_in_flight();
    start_compare(CMP_TRACK, 300, 0);
    wait_done(2000);
    if (ctrl_b.cmp_track_fail !== '0)
      report($sformatf("CMP_TRACK clean: cmp_track_fail %b", ctrl_b.cmp_track_fail));
    if (ctrl_b.rx_clk_lock !== '1) report($sformatf("rx_clk_lock %b, locked", ctrl_b.rx_clk_lock));
    start_compare(CMP_TRACK, 300, 0);
    wait_cycles(60);
    afe_rx_clk_lock[NM-1] = 1'b0;
    wait_cycles(20);
    // The synchronized lock given to the LTSM follows the drop within the synchronizer latency.
    if (ctrl_b.rx_clk_lock !== ~NM'(unsigned'(1 << (NM - 1)))) begin
      report($sformatf("rx_clk_lock %b during a lock drop on module %0d", ctrl_b.rx_clk_lock, NM - 1
             ));
    end
    afe_rx_clk_lock[NM-1] = 1'b1;
    wait_done(2000);
    if (ctrl_b.rx_clk_lock !== '1)
      report($sformatf("rx_clk_lock %b, relocked", ctrl_b.rx_clk_lock));
    if (ctrl_b.cmp_track_fail !== NM'(unsigned'(1 << (NM - 1)))) begin
      report($sformatf(
             "CMP_TRACK with a lock drop on module %0d: cmp_track_fail %b",
             NM - 1,
             ctrl_b.cmp_track_fail
             ));
    end

    // MBINIT.REPAIRVAL: bit alignment and deskew.
    mon_mode = MON_ALIGN;
    set_pattern(PAT_ALIGN);
    wait_pattern_in_flight();
    start_compare(CMP_ALIGN, 0, 0);
    wait_done(2000);
    expect_lane_vec("CMP_ALIGN cmp_lane_fail", ctrl_b.cmp_lane_fail, zero);
    expect_lane_vec("CMP_ALIGN cmp_lane_skew", ctrl_b.cmp_lane_skew, zero);
    if (ctrl_b.cmp_valid_fail !== '0)
      report($sformatf("CMP_ALIGN cmp_valid_fail %b", ctrl_b.cmp_valid_fail));
    if (ctrl_b.align_done !== 1'b1) report("align_done low after CMP_ALIGN");

    // MBINIT.REVERSAL: lane IDs; lane C gets 3 single-bit errors in 3 words, limit 1.
    lane_c_m = below(NM);
    lane_c_x = below(P);
    ctrl_a.tx_pattern = PAT_LANEID;
    set_pattern(PAT_LANEID);
    mon_mode = MON_LANEID;
    wait_pattern_in_flight();
    start_compare(CMP_LANEID, 600, 1);
    for (int k = 0; k < 3; k++) begin
      wait_cycles(100);
      inject(lane_c_m, lane_c_x, below(16));
    end
    wait_done(2000);
    // A module with reversed wiring fails identity on every lane and passes mirror on every lane
    // but lane C (over the limit).
    exp_fail = '0;
    exp_mir  = '0;
    for (int m = 0; m < NM; m++) begin
      if (chan_reversed[m]) begin
        exp_fail[m] = '1;
        exp_mir[m]  = '1;
      end
    end
    exp_fail[lane_c_m][lane_c_x] = 1'b1;
    exp_mir[lane_c_m][lane_c_x]  = 1'b0;
    expect_lane_vec("CMP_LANEID cmp_lane_fail", ctrl_b.cmp_lane_fail, exp_fail);
    expect_lane_vec("CMP_LANEID cmp_lane_mirror", ctrl_b.cmp_lane_mirror, exp_mir);
    clear_exp_cnt();
    exp_cnt[lane_c_m][lane_c_x] = 3;
    check_counters("CMP_LANEID");

    // MBINIT.REPAIRMB: PRBS; lane A 4 bit errors (over the limit of 3), lane B one (within).
    lane_a_m = below(NM);
    lane_a_x = below(P);
    do begin
      lane_b_m = below(NM);
      lane_b_x = below(P);
    end while (lane_b_m == lane_a_m && lane_b_x == lane_a_x);
    mon_mode = MON_PRBS;
    set_pattern(PAT_PRBS);
    wait_pattern_in_flight();
    start_compare(CMP_PRBS, 1500, 3);
    clear_exp_cnt();
    wait_cycles(100);
    for (int k = 0; k < 4; k++) begin
      j = below(16);
      if (sabotage != 3) inject(lane_a_m, lane_a_x, j);
      exp_cnt[lane_a_m][lane_a_x] += prbs_words(j);
      wait_cycles(40);
    end
    j = below(16);
    inject(lane_b_m, lane_b_x, j);
    exp_cnt[lane_b_m][lane_b_x] += prbs_words(j);
    wait_done(3000);
    exp_fail = '0;
    exp_fail[lane_a_m][lane_a_x] = 1'b1;
    expect_lane_vec("CMP_PRBS cmp_lane_fail", ctrl_b.cmp_lane_fail, exp_fail);
    check_counters("CMP_PRBS");
    // Counter clear.
    lane_ctrl.err_clear = 1'b1;
    @(negedge clk);
    lane_ctrl.err_clear = 1'b0;
    clear_exp_cnt();
    check_counters("after err_clear");
    // REPAIRMB exit: lane A failed, repaired by the lane map (both dies, receive numbering); the
    // reversal found in REVERSAL applied to the transmitter; MAP_SETTLE_CYCLES before use.
    mon_mode = MON_OFF;
    ctrl_b.rx_fail = '0;
    ctrl_b.rx_fail[lane_a_m][lane_a_x] = 1'b1;
    ctrl_a.tx_fail = ctrl_b.rx_fail;
    ctrl_a.tx_reversed = chan_reversed;
    $display("lane map: failed lane %0d.%0d, tx_reversed %b", lane_a_m, lane_a_x, chan_reversed);
    wait_cycles(MAP_SETTLE_CYCLES);

    // A DATATRAIN with a dead lane that is not in rx_fail (a lane that fails after the map was
    // made): only that lane may fail.
    do begin
      lane_d_m = below(NM);
      lane_d_x = below(P);
    end while (lane_d_m == lane_a_m && lane_d_x == lane_a_x);
    $display("dead lane in DATATRAIN: %0d.%0d", lane_d_m, lane_d_x);
    datatrain("dead lane", lane_d_m, lane_d_x);
    // Pass 1: scrambling off (striping visible on the lanes).
    datatrain("pass 1");
    linkinit_active("pass 1 (scrambling off)");
    // Retrain, pass 2: scrambling on.
    set_common(1'b1, 1'b0);
    datatrain("pass 2");
    linkinit_active("pass 2 (scrambling on)");

    if (mon_data < unsigned'(2 * (DATA_WORDS / period) - 10))
      report($sformatf("only %0d data strobes checked", mon_data));
    if (mon_idle < 100) report($sformatf("only %0d idle strobes checked", mon_idle));
    // REPAIRMB (at least its compare window of 1500 cycles) and two DATATRAIN passes of 96.
    if (mon_prbs < unsigned'(1500 / period + 2 * 96))
      report($sformatf("only %0d PRBS strobes checked", mon_prbs));
    if (mon_align < 8) report($sformatf("only %0d ALIGN periods checked", mon_align));
    if (mon_reloads < mon_align) report($sformatf("only %0d scrambler reloads", mon_reloads));
    if (mon_laneid < 100) report($sformatf("only %0d LANEID strobes checked", mon_laneid));
    $display("sent %0d received %0d; port: data %0d idle %0d align %0d prbs %0d laneid %0d",
             words_sent, words_recvd, mon_data, mon_idle, mon_align, mon_prbs, mon_laneid);
    // Latency budget: transmit 1 strobe (chapter "Logical PHY"), the channel model (1 cycle,
    // the latest lane's delay rounded up to whole words: the aligner reads a word in the strobe
    // that completes it, and, with a lagging module strobe, up to one strobe period until the
    // next read strobe), receive 2 cycles.
    lat_bound = TX_LATENCY_STROBES * period + 1 + ((maxd + 15) / 16) * period +
        ((chan_lag != '0) ? period : 0) + RX_LATENCY_CYCLES;
    $display("LATENCY RDI accept to pl_valid %0d..%0d cycles, budget %0d (receive %0d cycles)",
             lat_min, lat_max, lat_bound, RX_LATENCY_CYCLES);
    if (lat_max > unsigned'(lat_bound)) begin
      report($sformatf(
             "RDI accept to pl_valid %0d cycles, over the budget of %0d", lat_max, lat_bound));
    end
    if (errors != 0 || mon_errors != 0) begin
      fatal($sformatf("%0d test errors, %0d port errors", errors, mon_errors));
    end
    $display("TEST PASSED: dnb_tb_phy_pair_skew %s", RF ? "rfctl" : "bbdfe");
    $finish;
  end

endmodule
