// dnb_test_base: base class of every top-level test. run_test() is the whole test:
//   1. env.build(), env.start()                   components of both dies running
//   2. configure()                                test's knobs (channel impairments, ...)
//   3. bring_up()                                 per die, once its resets are released:
//        program_die() checks VERSION, selects the test-length timers, clears and enables the
//        LINK_UP, LINK_DOWN and TRAIN_ERROR interrupts; then LINK_EN on both dies at once; then
//        wait_link_up() polls LINK_STATUS on both dies, bounded by cfg.link_up_timeout link-clock
//        cycles, failing at once on TRAINERROR; bringup_cycles is the time from LINK_EN to the
//        later die's link up (die A link-clock cycles)
//   4. body()                                     the test's stimulus and checks
//   5. env.drain(), env.report(), check_end()     nothing pending, component checks, AFE checks
//   6. "TEST PASSED: <name>"
// A test overrides name() and any of configure(), program_die(), bring_up() and body(). Set
// skip_bring_up in the constructor for a test that trains by itself (training failures).
// Expected link parameters come from expect_*(): the negotiation rules of the specification
// applied to the two configurations, independent of the design.
virtual class dnb_test_base;

  dnb_tb_cfg cfg;
  dnb_env env;
  dnb_die die[NUM_DIES];
  bit skip_bring_up = 1'b0;
  longint enable_cycle = 0;
  longint up_cycle[NUM_DIES] = '{default: 0};
  longint irq_cycle[NUM_DIES] = '{default: 0};
  longint bringup_cycles = 0;

  pure virtual function string name();

  function void setup(dnb_tb_cfg tb_cfg, dnb_die die_a, dnb_die die_b);
    cfg = tb_cfg;
    die[DIE_A] = die_a;
    die[DIE_B] = die_b;
    env = new(cfg, die_a, die_b);
  endfunction

  function void fail(string msg);
    dnb_tb_log::fail({name(), ": ", msg});
  endfunction

  function void info(string msg, int lvl = 1);
    dnb_tb_log::info(name(), msg, lvl);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Steps
  // -------------------------------------------------------------------------------------------
  virtual task configure();
  endtask

  virtual task program_die(dnb_die d);
    reg_data_t data;
    d.apb.read(REG_VERSION, data);
    if (data != VERSION_VALUE) begin
      fail($sformatf("die %s: VERSION 0x%08h, expected 0x%08h", d.name, data, VERSION_VALUE));
    end
    d.apb.write(REG_LINK_CTRL, 32'd1 << LINK_CTRL_TEST_TIMERS);
    d.apb.write(REG_IRQ_STATUS, (32'd1 << IRQ_CAUSES) - 1);
    d.apb.write(REG_FERR_STATUS, 32'd1 << FERR_STATUS_VALID);
    d.apb.write(REG_IRQ_ENABLE,
                (32'd1 << IRQ_LINK_UP) | (32'd1 << IRQ_LINK_DOWN) | (32'd1 << IRQ_TRAIN_ERROR));
  endtask

  virtual task enable_link(dnb_die d);
    d.apb.write(REG_LINK_CTRL, (32'd1 << LINK_CTRL_TEST_TIMERS) | (32'd1 << LINK_CTRL_LINK_EN));
  endtask

  // Runs per-die steps in parallel. Components' threads are children of the same process, so
  // completion is counted explicitly rather than with wait fork.
  virtual task bring_up();
    program_dies();
    enable_dies();
    wait_dies_up();
  endtask

  // program_die() on both dies, each once its resets are released.
  task program_dies();
    int pending;
    pending = NUM_DIES;
    foreach (die[i]) begin
      automatic dnb_die d = die[i];
      fork
        begin
          d.wait_reset_done();
          program_die(d);
          pending--;
        end
      join_none
    end
    wait (pending == 0);
  endtask

  // enable_link() on both dies at once; enable_cycle is the die A cycle after both.
  task enable_dies();
    int pending;
    pending = NUM_DIES;
    foreach (die[i]) begin
      automatic dnb_die d = die[i];
      fork
        begin
          enable_link(d);
          pending--;
        end
      join_none
    end
    wait (pending == 0);
    enable_cycle = die[DIE_A].cycles();
  endtask

  // wait_link_up() on both dies; bringup_cycles from enable_cycle to the later link up.
  task wait_dies_up();
    int pending;
    pending = NUM_DIES;
    foreach (die[i]) begin
      automatic dnb_die d = die[i];
      fork
        begin
          wait_link_up(d);
          pending--;
        end
      join_none
    end
    wait (pending == 0);
    bringup_cycles = ((up_cycle[DIE_A] > up_cycle[DIE_B]) ? up_cycle[DIE_A] : up_cycle[DIE_B]) -
        enable_cycle;
    info($sformatf(
         "bring-up: %0d link-clock cycles from LINK_EN to link up (die A %0d, die B %0d)",
         bringup_cycles,
         up_cycle[DIE_A] - enable_cycle,
         up_cycle[DIE_B] - enable_cycle
         ), 0);
  endtask

  // Poll LINK_STATUS until LINK_UP; record the cycle (die A link clock) of the poll that saw it
  // and of the interrupt output's rise (0 if it did not rise before the poll saw link up).
  virtual task wait_link_up(dnb_die d);
    reg_data_t status;
    longint deadline;
    bit up;
    deadline = die[DIE_A].cycles() + longint'(cfg.link_up_timeout);
    up = 1'b0;
    fork
      begin
        wait (d.apb_vif.irq === 1'b1 || up);
        if (!up) irq_cycle[d.idx] = die[DIE_A].cycles();
      end
    join_none
    while (!up) begin
      d.apb.read(REG_LINK_STATUS, status);
      if (status[LINK_STATUS_LINK_UP]) begin
        up = 1'b1;
        up_cycle[d.idx] = die[DIE_A].cycles();
      end else if (int'(status[LINK_STATUS_LTSM_LSB+:5]) == LTSM_TRAINERROR) begin
        dump_status(d);
        fail($sformatf("die %s entered TRAINERROR during bring-up", d.name));
      end else if (die[DIE_A].cycles() > deadline) begin
        dump_status(d);
        fail($sformatf(
             "die %s: no link up within %0d cycles (LTSM state %0d)",
             d.name,
             cfg.link_up_timeout,
             status[LINK_STATUS_LTSM_LSB+:5]
             ));
      end else begin
        repeat (cfg.poll_interval) @(posedge d.clk.pclk);
      end
    end
  endtask

  virtual task body();
  endtask

  // Checks at the end of every test: no AFE port rule violated in either direction.
  virtual task check_end();
    foreach (die[i]) begin
      if (die[i].afe_tx.protocol_errors != 0) begin
        fail($sformatf(
             "die %s violated the AFE port rules %0d times; last: %s",
             die[i].name,
             die[i].afe_tx.protocol_errors,
             die[i].afe_tx.last_protocol_error
             ));
      end
      // The front-end model kept its lock tied to the rate the die selects (chapter "Analog
      // front-end ports", afe_pll_lock), also across a link reset of the die.
      if (die[i].afe_tx.pll_rate_mismatch_cycles != 0) begin
        fail($sformatf(
             "die %s: transmit PLL locked at a rate other than afe_rate for %0d cycles",
             die[i].name,
             die[i].afe_tx.pll_rate_mismatch_cycles
             ));
      end
    end
  endtask

  task run_test();
    info($sformatf("%s, seed-dependent knobs from plusargs", TB_PAIR_NAME));
    env.build();
    env.start();
    configure();
    if (!skip_bring_up) bring_up();
    body();
    env.drain(cfg.drain_timeout);
    env.report();
    check_end();
    $display("TEST PASSED: %s", name());
  endtask

  // -------------------------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------------------------
  // Read a register field.
  task read_field(dnb_die d, reg_addr_t addr, int lsb, int width, output int value);
    reg_data_t data;
    d.apb.read(addr, data);
    value = int'((data >> lsb) & ((32'd1 << width) - 32'd1));
  endtask

  // Read a register field and fail unless it has the expected value.
  task expect_field(dnb_die d, reg_addr_t addr, int lsb, int width, int expected, string what);
    int value;
    read_field(d, addr, lsb, width, value);
    if (value != expected) begin
      fail($sformatf("die %s: %s = %0d, expected %0d", d.name, what, value, expected));
    end
    info($sformatf("die %s: %s = %0d", d.name, what, value), 2);
  endtask

  // Print the status and first-error registers of a die.
  task dump_status(dnb_die d);
    reg_data_t link_status;
    reg_data_t train_status;
    reg_data_t ferr_status;
    reg_data_t ferr_code;
    reg_data_t ferr_context;
    reg_data_t ferr_state;
    d.apb.read(REG_LINK_STATUS, link_status);
    d.apb.read(REG_TRAIN_STATUS, train_status);
    d.apb.read(REG_FERR_STATUS, ferr_status);
    d.apb.read(REG_FERR_CODE, ferr_code);
    d.apb.read(REG_FERR_CONTEXT, ferr_context);
    d.apb.read(REG_FERR_STATE, ferr_state);
    $display("die %s: LINK_STATUS 0x%08h TRAIN_STATUS 0x%08h FERR_STATUS 0x%08h", d.name,
             link_status, train_status, ferr_status);
    $display("die %s: FERR_CODE 0x%08h FERR_CONTEXT 0x%08h FERR_STATE 0x%08h", d.name, ferr_code,
             ferr_context, ferr_state);
  endtask

  // Negotiated values of the pair (chapter "Link training state machine", MBINIT.PARAM, and
  // chapter "Parameters and configurations", mixed pairs), from the configurations alone.
  function int expect_rate();
    int a;
    int b;
    a = int'(die[DIE_A].cfg.max_rate);
    b = int'(die[DIE_B].cfg.max_rate);
    return (a < b) ? a : b;
  endfunction

  function int expect_modules();
    int a;
    int b;
    a = die[DIE_A].cfg.num_modules;
    b = die[DIE_B].cfg.num_modules;
    return (a < b) ? a : b;
  endfunction

  function int expect_lanes();
    int a;
    int b;
    a = die[DIE_A].cfg.lanes;
    b = die[DIE_B].cfg.lanes;
    return (a < b) ? a : b;
  endfunction

  // Width code of die d at the negotiated base width: log2(N / Lb).
  function int expect_width(dnb_die d);
    int ratio;
    ratio = d.cfg.lanes / expect_lanes();
    return (ratio >= 4) ? WIDTH_QUARTER : (ratio == 2) ? WIDTH_HALF : WIDTH_FULL;
  endfunction

  // Best common flit format: F256, then F68, then Raw.
  function int expect_format();
    logic [2:0] common;
    common = die[DIE_A].cfg.formats & die[DIE_B].cfg.formats;
    if (common[2]) return FORMAT_F256;
    if (common[1]) return FORMAT_F68;
    if (common[0]) return FORMAT_RAW;
    return FORMAT_NONE;
  endfunction

  // Random lane skew toward both dies: every data, spare, valid and track lane up to three words
  // inside the deskew limit of the receiving die, with one lane at each end of that range, plus
  // one cycle between modules where there are two. max_skew_ui returns the largest lane skew per
  // receiving die; a direction without skew fails the test.
  function void inject_lane_skew(output int max_skew_ui[NUM_DIES]);
    foreach (die[i]) begin
      afe_vif_t rx;
      int limit_ui;
      int lanes;
      rx = die[i].afe_rx;
      limit_ui = (deskew_limit_words(die[i].cfg) - 3) * 16 + 15;
      random_skew(rx, limit_ui);
      lanes = rx.lane_count();
      // One lane at each end of the range, so the skew spread is the full range.
      rx.skew_ui[$urandom_range(unsigned'(lanes-1), 0)] = limit_ui;
      rx.skew_ui[$urandom_range(unsigned'(lanes-1), 0)] = 0;
      if (rx.num_modules > 1) rx.module_delay_cycles[1] = 1;
      max_skew_ui[i] = 0;
      for (int x = 0; x < lanes; x++) begin
        if (rx.skew_ui[x] > max_skew_ui[i]) max_skew_ui[i] = rx.skew_ui[x];
      end
      info($sformatf(
           "toward die %s: lane skew up to %0d UI, module 1 delayed %0d cycles",
           die[i].name,
           max_skew_ui[i],
           rx.module_delay_cycles[1]
           ), 0);
      if (max_skew_ui[i] == 0) fail("no skew injected");
    end
  endfunction

  // Random per-lane skew on every lane of one direction (data, spare, valid, track), each lane
  // at most max_ui bits late.
  function void random_skew(afe_vif_t vif, int max_ui);
    for (int x = 0; x < vif.lane_count(); x++)
    vif.skew_ui[x] = int'($urandom_range(unsigned'(max_ui), 0));
  endfunction

endclass
