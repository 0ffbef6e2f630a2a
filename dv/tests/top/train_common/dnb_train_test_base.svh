// dnb_train_test_base: common part of the top-level training tests (dv/tests/top/train_*). A
// derived test injects its faults in inject() (channel model knobs of dnb_tb_afe_if, in the
// receive numbering of the receiving die) and sets the outcome the specification gives for them
// (chapter "Link training state machine": repair records and verdicts, degrade rules, reversal,
// error codes of chapter "Register map"), never from the design's outputs:
// - link up: exp_rate, exp_format, exp_modules, exp_width[die], exp_reversed[die], and per
//   receiving die and module the lanes replaced by spares (exp_repair_*). After bring-up the
//   test checks LINK_STATUS, LINK_PARAMS, TRAIN_STATUS.REVERSED, LANE_REPAIR and REPAIR_MAP_M<m>
//   on both dies and the PLL rate of the front-end model, then runs random AXI4 writes in both
//   directions (the knobs of wr_random_both) with the reference model and the scoreboard;
//   stimulus() runs beside the traffic (a fault in ACTIVE, a retrain), check_after() after it.
// - TRAINERROR (exp_trainerror): after LINK_EN the test waits for IRQ_STATUS.TRAIN_ERROR on a
//   die, then checks that at least one die captured exp_err_code (source PHY) as its first error,
//   with exp_err_context under exp_err_context_mask, that no die captured another error code, and
//   then clears LINK_EN on both dies so that training does not start again.
// Lane skew is injected toward both dies as in the traffic tests.
virtual class dnb_train_test_base extends dnb_traffic_test_base;

  localparam int ERR_SRC_PHY = 1;  // FERR_CODE.SOURCE
  localparam int CNT_SB_STALE = 9;  // counter index (CNT_BASE + 4 * index)
  localparam int CNT_RETRAIN = 13;
  localparam int MAX_REPAIR = 4;  // REPAIR_MAP entries per module

  // Expected outcome (defaults: the negotiation of the two configurations, nothing repaired)
  bit exp_trainerror = 1'b0;
  int exp_err_code = 0;
  int exp_err_context = 0;
  int exp_err_context_mask = 0;
  int exp_rate;
  int exp_format;
  int exp_modules;
  int exp_module_mask = -1;  // -1: modules 0..exp_modules-1; else the mask after a failover
  int exp_width[NUM_DIES];
  int exp_reversed[NUM_DIES] = '{default: 0};
  int exp_repair_n[NUM_DIES][4] = '{default: '{default: 0}};
  int exp_repair_lane[NUM_DIES][4][MAX_REPAIR] = '{default: 0};
  int exp_relocks_min[NUM_DIES] = '{default: -1};  // -1: 1 if exp_rate is above 2 GT/s

  // Timers: with test_timers 0, LINK_CTRL.TEST_TIMERS stays 0 and every timer register is
  // written with its test-length value (chapter "Register map") or the override in timer_value.
  bit test_timers = 1'b1;
  int timer_value[reg_addr_t];

  int num_writes = 100;  // per direction, plusarg +NUM_WRITES
  int error_timeout = 100_000;  // die A cycles from LINK_EN to TRAINERROR
  bit traffic_done = 1'b0;

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  // The fault and the expected outcome of the derived test.
  pure virtual task inject();

  // Beside the traffic, after the link checks.
  virtual task stimulus();
  endtask

  // After the traffic has completed.
  virtual task check_after();
  endtask

  virtual task configure();
    super.configure();
    exp_rate = expect_rate();
    exp_format = expect_format();
    exp_modules = expect_modules();
    foreach (die[i]) exp_width[i] = expect_width(die[i]);
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 20;
      mst[d].aw_gap_max = 6;
      mst[d].w_gap_pct = 15;
      mst[d].w_gap_max = 4;
      mst[d].w_lead_pct = 50;
      mst[d].bready_pct = 80;
      mem[d].awready_pct = 70;
      mem[d].wready_pct = 70;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 40;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 4;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
    end
    inject();
  endtask

  // Fail unless die A and die B have the configurations the test was written for.
  function void need_pair(dnb_pkg::cfg_t cfg_a, dnb_pkg::cfg_t cfg_b, string what);
    if (die[DIE_A].cfg != cfg_a || die[DIE_B].cfg != cfg_b) begin
      fail({"this test needs ", what, "; build it with that testbench configuration"});
    end
  endfunction

  // Test-length timer values of chapter "Register map", by address.
  function int test_timer(reg_addr_t addr);
    case (addr)
      16'h0100: return 20_000;  // TMR_SBINIT_TIMEOUT
      16'h0104: return 10_000;  // TMR_MBINIT_TIMEOUT
      16'h0108: return 10_000;  // TMR_MBTRAIN_TIMEOUT
      16'h010C: return 10_000;  // TMR_LINKINIT_TIMEOUT
      16'h0110: return 1_000;  // TMR_RESEND_TIMEOUT
      16'h0114: return 4;  // TMR_RESEND_LIMIT
      16'h0118: return 200;  // TMR_PLL_RELOCK
      16'h011C: return 128;  // TMR_COMPARE_LENGTH
      16'h0140: return 8;  // TMR_ACK_INTERVAL
      16'h0144: return 128;  // TMR_NAK
      16'h0148: return 256;  // TMR_REPLAY
      16'h014C: return 4;  // TMR_ESCALATION_LIMIT
      16'h0150: return 5_000;  // TMR_LSM_TIMEOUT
      16'h0160: return 32;  // TMR_CREDIT_RETURN
      16'h0164: return 8;  // TMR_CREDIT_THRESHOLD
      16'h0168: return 0;  // TMR_PARTIAL_FLIT
      16'h0180: return 5_000;  // TMR_REMOTE_TIMEOUT
      default:  return -1;
    endcase
  endfunction

  virtual task program_die(dnb_die d);
    super.program_die(d);
    if (test_timers) return;
    d.apb.write(REG_LINK_CTRL, 32'd0);
    for (int a = 16'h0100; a <= 16'h0180; a += 4) begin
      int v;
      v = test_timer(reg_addr_t'(a));
      if (timer_value.exists(reg_addr_t'(a))) v = timer_value[reg_addr_t'(a)];
      if (v >= 0) d.apb.write(reg_addr_t'(a), reg_data_t'(v));
    end
  endtask

  virtual task enable_link(dnb_die d);
    d.apb.write(REG_LINK_CTRL,
                (32'(test_timers) << LINK_CTRL_TEST_TIMERS) | (32'd1 << LINK_CTRL_LINK_EN));
  endtask

  // Record a lane of module m that the receiving die rx repairs with a spare (ascending order).
  function void expect_repair(int rx, int m, int lane);
    if (exp_repair_n[rx][m] >= MAX_REPAIR) fail("more expected repairs than REPAIR_MAP holds");
    exp_repair_lane[rx][m][exp_repair_n[rx][m]] = lane;
    exp_repair_n[rx][m]++;
  endfunction

  virtual task bring_up();
    if (!exp_trainerror) begin
      super.bring_up();
      return;
    end
    program_dies();
    enable_dies();
    wait_train_error();
  endtask

  // Wait for IRQ_STATUS.TRAIN_ERROR on either die, then check the first-error capture of both.
  task wait_train_error();
    reg_data_t irq[NUM_DIES];
    reg_data_t code;
    reg_data_t ferr_ctx;
    reg_data_t status;
    longint deadline;
    bit seen;
    bit matched;
    deadline = die[DIE_A].cycles() + longint'(error_timeout);
    seen = 1'b0;
    while (!seen) begin
      foreach (die[i]) begin
        die[i].apb.read(REG_IRQ_STATUS, irq[i]);
        if (irq[i][IRQ_TRAIN_ERROR]) seen = 1'b1;
        if (irq[i][IRQ_LINK_UP])
          fail($sformatf("die %s: link up, expected TRAINERROR", die[i].name));
      end
      if (!seen && die[DIE_A].cycles() > deadline) begin
        foreach (die[i]) dump_status(die[i]);
        fail($sformatf("no TRAINERROR within %0d cycles of LINK_EN", error_timeout));
      end
      if (!seen) die[DIE_A].wait_lclk(50);
    end
    info($sformatf("TRAINERROR after %0d cycles", die[DIE_A].cycles() - enable_cycle), 0);
    // Let the partner follow (notify) before reading the captures.
    die[DIE_A].wait_lclk(2000);
    matched = 1'b0;
    foreach (die[i]) begin
      die[i].apb.read(REG_FERR_STATUS, status);
      if (!status[FERR_STATUS_VALID]) continue;
      die[i].apb.read(REG_FERR_CODE, code);
      die[i].apb.read(REG_FERR_CONTEXT, ferr_ctx);
      info($sformatf("die %s: FERR_CODE 0x%03h FERR_CONTEXT 0x%08h", die[i].name, code, ferr_ctx),
           0);
      if (int'(code[7:0]) != exp_err_code || int'(code[9:8]) != ERR_SRC_PHY) begin
        fail($sformatf(
             "die %s: first error 0x%03h, expected code 0x%02h from the PHY",
             die[i].name,
             code,
             exp_err_code
             ));
      end
      if ((int'(ferr_ctx) & exp_err_context_mask) != (exp_err_context & exp_err_context_mask)) begin
        fail($sformatf(
             "die %s: FERR_CONTEXT 0x%08h, expected 0x%08h under mask 0x%08h",
             die[i].name,
             ferr_ctx,
             exp_err_context,
             exp_err_context_mask
             ));
      end
      matched = 1'b1;
    end
    if (!matched) fail($sformatf("no die captured error code 0x%02h", exp_err_code));
    foreach (die[i]) begin
      die[i].apb.read(REG_IRQ_STATUS, irq[i]);
      if (irq[i][IRQ_LINK_UP]) fail($sformatf("die %s: link came up", die[i].name));
      die[i].apb.write(REG_LINK_CTRL, 32'(test_timers) << LINK_CTRL_TEST_TIMERS);
    end
  endtask

  // Read a field of die d and record a mismatch against the expected value in errors.
  task check_field(dnb_die d, reg_addr_t addr, int lsb, int w, int expected, string what,
                   ref string errors[$]);
    int value;
    read_field(d, addr, lsb, w, value);
    if (value != expected) begin
      errors.push_back($sformatf("die %s: %s = %0d, expected %0d", d.name, what, value, expected));
    end
  endtask

  // Link parameters, reversal and repair of one die against the expected outcome; every
  // mismatch is printed before the test fails.
  task check_link(dnb_die d);
    int width;
    int lanes;
    int need_relocks;
    reg_data_t repair;
    reg_data_t map;
    string errors[$];
    width = exp_width[d.idx];
    lanes = d.cfg.lanes >>> width;
    check_field(d, REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, "LINK_STATUS.LINK_UP", errors);
    check_field(d, REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE, "LINK_STATUS.LTSM_STATE",
                errors);
    check_field(d, REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, exp_rate, "LINK_PARAMS.RATE", errors);
    check_field(d, REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, exp_format, "LINK_PARAMS.FORMAT",
                errors);
    check_field(d, REG_LINK_PARAMS, LINK_PARAMS_WIDTH_LSB, 2, width, "LINK_PARAMS.WIDTH", errors);
    check_field(d, REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4,
                (exp_module_mask >= 0) ? exp_module_mask : (1 << exp_modules) - 1,
                "LINK_PARAMS.MODULE_MASK", errors);
    check_field(d, REG_LINK_PARAMS, LINK_PARAMS_LANES_LSB, 7, lanes, "LINK_PARAMS.ACTIVE_LANES",
                errors);
    check_field(d, REG_TRAIN_STATUS, TRAIN_STATUS_REVERSED_LSB, 4, exp_reversed[d.idx],
                "TRAIN_STATUS.REVERSED", errors);
    d.apb.read(REG_LANE_REPAIR, repair);
    for (int m = 0; m < d.cfg.num_modules; m++) begin
      if (int'(repair[8*m+:3]) != exp_repair_n[d.idx][m]) begin
        errors.push_back($sformatf(
                         "die %s: LANE_REPAIR.M%0d = %0d, expected %0d",
                         d.name,
                         m,
                         repair[8*m+:3],
                         exp_repair_n[d.idx][m]
                         ));
      end
      d.apb.read(REG_REPAIR_MAP_M0 + reg_addr_t'(4 * m), map);
      for (int k = 0; k < MAX_REPAIR; k++) begin
        bit valid;
        int lane;
        valid = map[8*k+7];
        lane  = int'(map[8*k+:7]);
        if (k < exp_repair_n[d.idx][m]) begin
          if (!valid || lane != exp_repair_lane[d.idx][m][k]) begin
            errors.push_back($sformatf(
                             "die %s: REPAIR_MAP_M%0d entry %0d = lane %0d valid %0d, expected %0d",
                             d.name,
                             m,
                             k,
                             lane,
                             valid,
                             exp_repair_lane[d.idx][m][k]
                             ));
          end
        end else if (valid) begin
          errors.push_back(
              $sformatf("die %s: REPAIR_MAP_M%0d entry %0d valid (lane %0d)", d.name, m, k, lane));
        end
      end
    end
    if (int'(d.afe_tx.pll_rate) != exp_rate || !d.afe_tx.pll_locked) begin
      errors.push_back($sformatf(
                       "die %s: transmit PLL at rate %0d, locked %0d; expected rate %0d",
                       d.name,
                       d.afe_tx.pll_rate,
                       d.afe_tx.pll_locked,
                       exp_rate
                       ));
    end
    need_relocks = (exp_relocks_min[d.idx] >= 0) ?
        exp_relocks_min[d.idx] : (exp_rate != RATE_GT2) ? 1 : 0;
    if (d.afe_tx.relock_requests < need_relocks) begin
      errors.push_back($sformatf(
                       "die %s: %0d PLL relock requests, expected at least %0d",
                       d.name,
                       d.afe_tx.relock_requests,
                       need_relocks
                       ));
    end
    foreach (errors[i]) $display("%s", errors[i]);
    if (errors.size() != 0) begin
      dump_status(d);
      fail($sformatf("die %s: %0d link checks failed, first: %s", d.name, errors.size(), errors[0]
           ));
    end
    info($sformatf(
         "die %s: rate %0d, width %0d, %0d lanes, reversed 0x%0h, LANE_REPAIR 0x%08h as expected",
         d.name,
         exp_rate,
         width,
         lanes,
         exp_reversed[d.idx],
         repair
         ), 0);
  endtask

  // Random writes in both directions, as wr_random_both queues them.
  task queue_writes(int n);
    foreach (die[d]) begin
      for (int i = 0; i < n; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * 64'(unsigned'(d + 1)), 64'h4_0000,
                          16, dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30,
                          ($urandom_range(1, 0) == 0) ? 7 : -1, 25);
        mst[d].put(t);
      end
    end
  endtask

  // A counter of die d.
  task read_counter(dnb_die d, int index, output int value);
    reg_data_t data;
    d.apb.read(REG_CNT_BASE + reg_addr_t'(4 * index), data);
    value = int'(data);
  endtask

  virtual task body();
    int pending;
    if (exp_trainerror) return;
    foreach (die[i]) check_link(die[i]);
    queue_writes(num_writes);
    info($sformatf("%0d writes queued per direction", num_writes), 0);
    pending = 2;
    fork
      begin
        stimulus();
        pending--;
      end
      begin
        wait_masters_idle(longint'(num_writes) * 400 + 40_000);
        traffic_done = 1'b1;
        pending--;
      end
    join_none
    wait (pending == 0);
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
    check_after();
  endtask

endclass
