// dnb_case_test_base: base class of the top-level tests of power-management timeouts, sideband
// errors and resets (pm_mixed, pm_l2_param, pm_drain_timeout, pm_wake_timeout, sb_corrupt,
// die_reset). It is a register test (dnb_regs_top_test_base: traffic checked by the scoreboard,
// PM control, LSM waits, interrupts, mailbox) with helpers built on the register map and the
// error table of chapters "Register map" and "Errors", typed in from there: the first-error
// capture (clear, expect a code, expect none), the timer registers with their test-length values
// (so that a test can run the test-length timers with one of them changed: LINK_CTRL.TEST_TIMERS
// = 0 with every register at its test value but the one overridden), a settled PM entry, the
// LINKMGMT codes and sideband classes of chapter "Sideband controller", and the sideband CRC-16
// (an implementation of the chapter's definition, independent of the design).
virtual class dnb_case_test_base extends dnb_regs_top_test_base;

  // First-error codes (chapter "Register map", error codes)
  localparam int ERR_PM_TIMEOUT_CODE = 'h22;
  localparam int ERR_DESKEW_CODE = 'h38;
  localparam int ERR_SB_CRC_CODE = 'h50;
  localparam int ERR_SB_STALE_CODE = 'h51;
  localparam int ERR_SB_UNKNOWN_CODE = 'h53;
  localparam int ERR_REMOTE_TIMEOUT_CODE = 'h54;
  localparam int ERR_CODE_BITS = 8;
  localparam int FERR_STATUS_MORE = 1;
  // Link counters (index from REG_CNT_BASE)
  localparam int CNT_SB_CRC_DROP = 8;
  localparam int CNT_FRAMING_ERR = 7;
  localparam int CNT_ID_DROP = 10;
  localparam int CNT_LINKDOWN_SLVERR = 14;
  // Sideband classes and LINKMGMT codes (chapter "Sideband controller")
  localparam int SB_TRAIN = 0;
  localparam int SB_LINKMGMT = 1;
  localparam int SB_REGREQ = 2;
  localparam int SB_REGCPL = 3;
  localparam int LM_PARAM_REQ = 'h01;
  localparam int LM_PM_REQ = 'h05;
  localparam int LM_WAKE_REQ = 'h08;
  localparam int LM_LINKERROR = 'h0B;
  // Timer registers and their test-length values (chapter "Register map", "Timers")
  localparam int NUM_TIMERS = 15;
  localparam reg_addr_t TIMER_ADDR[NUM_TIMERS] = '{
      16'h0100,
      16'h0104,
      16'h0108,
      16'h010C,
      16'h0110,
      16'h0114,
      16'h0118,
      16'h011C,
      16'h0140,
      16'h0144,
      16'h0148,
      16'h014C,
      16'h0150,
      16'h0160,
      16'h0164
  };
  localparam reg_data_t TIMER_TEST[NUM_TIMERS] = '{
      20_000,
      10_000,
      10_000,
      10_000,
      1_000,
      4,
      200,
      128,
      8,
      128,
      256,
      4,
      5_000,
      32,
      8
  };
  localparam reg_addr_t R_TMR_REPLAY = 16'h0148;
  localparam reg_addr_t R_TMR_PARTIAL_FLIT = 16'h0168;
  localparam reg_data_t TMR_PARTIAL_FLIT_TEST = 0;
  localparam reg_data_t TMR_REMOTE_TIMEOUT_TEST = 5_000;
  localparam int LSM_TIMEOUT_TEST = 5_000;  // TMR_LSM_TIMEOUT
  localparam int RESEND_TIMEOUT_TEST = 1_000;  // TMR_RESEND_TIMEOUT
  localparam int RESEND_LIMIT_TEST = 4;  // TMR_RESEND_LIMIT
  localparam int REMOTE_TIMEOUT_TEST = 5_000;  // TMR_REMOTE_TIMEOUT
  // Still in the power state this long after it was seen: the entry has settled (see pm_l1).
  localparam int PM_SETTLE_CYCLES = 1000;

  // -------------------------------------------------------------------------------------------
  // First-error capture
  // -------------------------------------------------------------------------------------------

  task clear_ferr(int d);
    die[d].apb.write(REG_FERR_STATUS,
                     (32'(1'b1) << FERR_STATUS_VALID) | (32'(1'b1) << FERR_STATUS_MORE));
  endtask

  // The capture of die d holds an error with code exp; returns its context.
  task expect_ferr(int d, int exp, string what, output reg_data_t ctx);
    reg_data_t st;
    reg_data_t code;
    die[d].apb.read(REG_FERR_STATUS, st);
    die[d].apb.read(REG_FERR_CODE, code);
    die[d].apb.read(REG_FERR_CONTEXT, ctx);
    if (!st[FERR_STATUS_VALID] || int'(code[ERR_CODE_BITS-1:0]) != exp) begin
      dump_status(die[d]);
      fail($sformatf(
           "die %s: %s: first error %s code 0x%02h, expected code 0x%02h",
           die[d].name,
           what,
           st[FERR_STATUS_VALID] ? "valid," : "not valid,",
           code[ERR_CODE_BITS-1:0],
           exp
           ));
    end
    info($sformatf("die %s: %s: first error 0x%02h, context 0x%08h", die[d].name, what, exp, ctx),
         0);
  endtask

  // The capture of die d holds no error.
  task expect_no_ferr(int d, string what);
    reg_data_t st;
    reg_data_t code;
    reg_data_t ctx;
    die[d].apb.read(REG_FERR_STATUS, st);
    if (st[FERR_STATUS_VALID]) begin
      die[d].apb.read(REG_FERR_CODE, code);
      die[d].apb.read(REG_FERR_CONTEXT, ctx);
      fail($sformatf(
           "die %s: %s: error 0x%02h (context 0x%08h) captured, expected none",
           die[d].name,
           what,
           code[ERR_CODE_BITS-1:0],
           ctx
           ));
    end
  endtask

  // Poll the capture of die d until it holds an error, at most max_cycles; returns the cycles
  // from start (die A link clock) to the poll that saw it.
  task wait_ferr(int d, longint start, longint max_cycles, string what, output longint cycles);
    reg_data_t st;
    forever begin
      die[d].apb.read(REG_FERR_STATUS, st);
      if (st[FERR_STATUS_VALID]) break;
      if (die[DIE_A].cycles() - start > max_cycles) begin
        dump_status(die[d]);
        fail($sformatf(
             "die %s: %s: no error captured within %0d cycles", die[d].name, what, max_cycles));
      end
      die[DIE_A].wait_lclk(20);
    end
    cycles = die[DIE_A].cycles() - start;
  endtask

  // -------------------------------------------------------------------------------------------
  // Timers
  // -------------------------------------------------------------------------------------------

  // Every timer register of die d at its test-length value but TMR_REPLAY at replay, then
  // LINK_CTRL.TEST_TIMERS = 0 (LINK_EN and PM_REQ kept): the test-length timers with a longer
  // replay timer. A unit samples a timer when it starts it.
  task own_timers(int d, reg_data_t replay);
    for (int i = 0; i < NUM_TIMERS; i++) begin
      die[d].apb.write(TIMER_ADDR[i], (TIMER_ADDR[i] == R_TMR_REPLAY) ? replay : TIMER_TEST[i]);
    end
    die[d].apb.write(R_TMR_PARTIAL_FLIT, TMR_PARTIAL_FLIT_TEST);
    die[d].apb.write(R_TMR_REMOTE_TIMEOUT, TMR_REMOTE_TIMEOUT_TEST);
    die[d].apb.write(REG_LINK_CTRL, link_ctrl_value(d) & ~(32'(1'b1) << LINK_CTRL_TEST_TIMERS));
    info($sformatf(
         "die %s: test-length timers from the registers, TMR_REPLAY %0d", die[d].name, replay), 0);
  endtask

  // LINK_CTRL.PM_REQ of die d with the timers of own_timers() kept (TEST_TIMERS = 0).
  task set_pm_req_own_timers(int d, int state);
    pm_ctrl[d] = state;
    die[d].apb.write(REG_LINK_CTRL, link_ctrl_value(d) & ~(32'(1'b1) << LINK_CTRL_TEST_TIMERS));
    info($sformatf("die %s: LINK_CTRL.PM_REQ = %0d (own timers)", die[d].name, state), 0);
  endtask

  // -------------------------------------------------------------------------------------------
  // Power management
  // -------------------------------------------------------------------------------------------

  // Wait until both dies are in the power state pm and still there PM_SETTLE_CYCLES later (an
  // entry may be undone at once by a held credit return, see pm_l1); at most tries entries.
  task wait_pm_settled(int pm, longint max_cycles, string what, int tries = 4);
    int lsm;
    int ltsm;
    bit up;
    bit settled;
    for (int t = 0; t < tries; t++) begin
      wait_both_pm(pm, max_cycles, what);
      die[DIE_A].wait_lclk(PM_SETTLE_CYCLES);
      settled = 1'b1;
      foreach (die[d]) begin
        read_lsm(d, lsm, ltsm, up);
        if (!in_pm_state(pm, lsm, ltsm, up)) settled = 1'b0;
      end
      if (settled) return;
      info($sformatf("%s: the link left the power state before it settled", what), 0);
    end
    fail($sformatf("%s: no settled entry in %0d tries", what, tries));
  endtask

  // -------------------------------------------------------------------------------------------
  // Sideband
  // -------------------------------------------------------------------------------------------

  // CRC-16 of chapter "Sideband controller": polynomial 0x1021, initial value 0xFFFF, each byte
  // most significant bit first, no final XOR, over the header and data bytes.
  static function logic [15:0] sb_crc16(logic [7:0] bytes[], int first, int count);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int k = first; k < first + count; k++) begin
      for (int i = 7; i >= 0; i--) begin
        if (crc[15] ^ bytes[k][i]) crc = {crc[14:0], 1'b0} ^ 16'h1021;
        else crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // A link counter of die d.
  task counter(int d, int i, output longint v);
    read_counter(d, i, v);
  endtask

endclass
