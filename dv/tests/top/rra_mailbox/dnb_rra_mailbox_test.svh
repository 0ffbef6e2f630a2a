// rra_mailbox: remote register access over the sideband mailbox between two dies (chapter
// "Register map", "Remote register access mailbox" and "Access by the partner"). Expected values
// come from that chapter: the data written, VERSION, the partner's own APB view of the same
// register, the error rules. Sequence:
//   0. right after reset, before LINK_STATUS.SB_UP: a read and a write end at once with ERR_CODE 3
//      (no sideband);
//   1. during training: once LINK_STATUS.SB_UP is 1, die A writes and reads back the partner's
//      SCRATCH until its link is up (interleaved with training messages); at least one access
//      must complete, each with ERR_CODE 0 and the data written;
//   2. after link up, from both dies: remote writes and reads of SCRATCH (checked also by the
//      partner's local APB read), VERSION, CAP_PHY against the partner's local read; a remote
//      W1S write of IRQ_SET sets the partner's IRQ_STATUS bit;
//   3. errors: a read of an unmapped address (0xC00) and a write into the partner's mailbox range
//      end with ERR_CODE 2 (remote error), ERROR and IRQ_STATUS.REMOTE_ERROR set, and the
//      first-error capture holding ERR_REMOTE_ERROR; the partner's MBOX_ADDR is unchanged;
//   4. interleaved with traffic and link management: remote accesses from both dies while AXI
//      writes run both ways and die A enters and leaves L1;
//   5. timeouts: with the sideband toward the partner cut, an access ends with ERR_CODE 1 no
//      earlier than TMR_REMOTE_TIMEOUT (test value 5,000 cycles); with the partner's answers cut
//      the write still executes there; afterwards accesses work again;
//      then, with die A's test-length timers off, accesses with TMR_REMOTE_TIMEOUT 0 (never
//      expires) end with ERR_CODE 0;
//   6. the partner in reset: an access started just before die B's resets are asserted ends by
//      timeout (ERR_CODE 1); the first-error capture may hold the link loss first (MORE then set).
class dnb_rra_mailbox_test extends dnb_regs_top_test_base;

  localparam int REMOTE_TIMEOUT_TEST = 5000;  // TMR_REMOTE_TIMEOUT test value
  localparam reg_data_t ERR_REMOTE_TIMEOUT = 32'h54;
  localparam reg_data_t ERR_REMOTE_ERROR = 32'h55;

  int training_accesses = 0;

  virtual function string name();
    return "rra_mailbox";
  endfunction

  // Remote write then read back of the partner's SCRATCH, and the partner's local view.
  task scratch_round(int d, reg_data_t v, bit check_local);
    int o;
    reg_data_t local_v;
    o = (d == DIE_A) ? DIE_B : DIE_A;
    expect_remote(d, 1'b1, REG_SCRATCH, v, MBOX_OK);
    expect_remote(d, 1'b0, REG_SCRATCH, '0, MBOX_OK, v, 1'b1);
    if (check_local) begin
      die[o].apb.read(REG_SCRATCH, local_v);
      if (local_v !== v) begin
        fail($sformatf(
             "die %s: SCRATCH 0x%08h after the partner's remote write of 0x%08h",
             die[o].name,
             local_v,
             v
             ));
      end
    end
  endtask

  // A TMR_REMOTE_TIMEOUT of 0 never expires (chapter "Register map", "Timers"): with die A's
  // test-length timers off (they would replace the register's 0), accesses with the timeout 0
  // end with their completions, not at once with a timeout; then the register and LINK_CTRL are
  // restored.
  task no_timeout_access();
    reg_data_t saved;
    die[DIE_A].apb.read(R_TMR_REMOTE_TIMEOUT, saved);
    die[DIE_A].apb.write(R_TMR_REMOTE_TIMEOUT, '0);
    die[DIE_A].apb.write(REG_LINK_CTRL, link_ctrl_value(DIE_A
                         ) & ~(32'(1'b1) << LINK_CTRL_TEST_TIMERS));
    for (int i = 0; i < 2; i++) scratch_round(DIE_A, $urandom, 1'b1);
    die[DIE_A].apb.write(REG_LINK_CTRL, link_ctrl_value(DIE_A));
    die[DIE_A].apb.write(R_TMR_REMOTE_TIMEOUT, saved);
    info("die A: accesses with TMR_REMOTE_TIMEOUT 0 ended with their completions", 0);
  endtask

  virtual task bring_up();
    fork
      super.bring_up();
      begin
        reg_data_t s;
        // No access before the die's resets have been asserted and released.
        die[DIE_A].wait_reset_done();
        // Before the sideband is up (its initialization takes over a thousand cycles after
        // LINK_EN) an access is refused at once with ERR_CODE 3.
        die[DIE_A].apb.read(REG_LINK_STATUS, s);
        if (s[LINK_STATUS_SB_UP]) fail("sideband up right after reset");
        expect_remote(DIE_A, 1'b0, REG_SCRATCH, '0, MBOX_NO_SIDEBAND);
        expect_remote(DIE_A, 1'b1, REG_SCRATCH, 32'h0BAD_5B00, MBOX_NO_SIDEBAND);
        do begin
          die[DIE_A].apb.read(REG_LINK_STATUS, s);
          if (!s[LINK_STATUS_SB_UP]) die[DIE_A].wait_lclk(50);
        end while (!s[LINK_STATUS_SB_UP]);
        info($sformatf("sideband up on die A at cycle %0d", die[DIE_A].cycles()), 0);
        while (!s[LINK_STATUS_LINK_UP]) begin
          // The partner's local view is not read here: its own bring-up polls run meanwhile.
          scratch_round(DIE_A, $urandom, 1'b0);
          training_accesses++;
          die[DIE_A].apb.read(REG_LINK_STATUS, s);
        end
      end
    join
    info($sformatf("%0d remote accesses completed during training", training_accesses), 0);
    if (training_accesses == 0) fail("no remote access completed during training");
  endtask

  task errors(int d);
    int o;
    reg_data_t v;
    o = (d == DIE_A) ? DIE_B : DIE_A;
    die[d].apb.write(REG_FERR_STATUS, 32'h3);
    die[d].apb.write(REG_IRQ_STATUS, (32'(1) << IRQ_REMOTE_DONE) | (32'(1) << IRQ_REMOTE_ERROR));
    expect_remote(d, 1'b0, 16'h0C00, '0, MBOX_REMOTE_ERROR);
    expect_irq(d, IRQ_REMOTE_DONE, 1'b1, "REMOTE_DONE");
    expect_irq(d, IRQ_REMOTE_ERROR, 1'b1, "REMOTE_ERROR");
    die[d].apb.read(REG_FERR_CODE, v);
    if (v[7:0] != ERR_REMOTE_ERROR[7:0]) begin
      fail($sformatf(
           "die %s: FERR_CODE 0x%08h after a remote error, expected code 0x%02h",
           die[d].name,
           v,
           ERR_REMOTE_ERROR
           ));
    end
    expect_remote(d, 1'b1, R_MBOX_ADDR, 32'h0000_0123, MBOX_REMOTE_ERROR);
    die[o].apb.read(R_MBOX_ADDR, v);
    if (v[15:0] == 16'h0120) begin
      fail($sformatf("die %s: a remote write reached MBOX_ADDR", die[o].name));
    end
  endtask

  // A remote access whose message or answer is lost ends by timeout. The first-error capture
  // (re-armed before the access) holds ERR_REMOTE_TIMEOUT; with other_first, another error may
  // come first (the partner's reset takes the link down), and the timeout then sets MORE.
  task timeout_access(int d, bit write, reg_addr_t addr, reg_data_t v, bit other_first = 1'b0);
    int err_code;
    reg_data_t rdata;
    reg_data_t f;
    reg_data_t st;
    longint t0;
    die[d].apb.write(REG_FERR_STATUS, 32'h3);
    t0 = die[DIE_A].cycles();
    remote_access(d, write, addr, v, err_code, rdata);
    if (err_code != MBOX_TIMEOUT) begin
      fail($sformatf(
           "die %s: lost access ended with ERR_CODE %0d, expected %0d (timeout)",
           die[d].name,
           err_code,
           MBOX_TIMEOUT
           ));
    end
    if (die[DIE_A].cycles() - t0 < REMOTE_TIMEOUT_TEST) begin
      fail($sformatf(
           "die %s: timeout after %0d cycles, before TMR_REMOTE_TIMEOUT",
           die[d].name,
           die[DIE_A].cycles() - t0
           ));
    end
    die[d].apb.read(REG_FERR_CODE, f);
    die[d].apb.read(REG_FERR_STATUS, st);
    if (!st[0] || (f[7:0] != ERR_REMOTE_TIMEOUT[7:0] && !(other_first && st[1]))) begin
      fail($sformatf(
           "die %s: FERR_STATUS 0x%0h, FERR_CODE 0x%08h after a remote timeout", die[d].name, st, f
           ));
    end
    info($sformatf("die %s: timeout after %0d cycles", die[d].name, die[DIE_A].cycles() - t0), 0);
  endtask

  virtual task body();
    reg_data_t v;
    reg_data_t w;
    int done;
    // 2: plain accesses
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      for (int i = 0; i < 4; i++) scratch_round(d, $urandom, 1'b1);
      expect_remote(d, 1'b0, REG_VERSION, '0, MBOX_OK, VERSION_VALUE, 1'b1);
      die[o].apb.read(REG_CAP_PHY, v);
      expect_remote(d, 1'b0, REG_CAP_PHY, '0, MBOX_OK, v, 1'b1);
      die[o].apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_CRC_THRESHOLD);
      expect_remote(d, 1'b1, R_IRQ_SET, 32'(1) << IRQ_CRC_THRESHOLD, MBOX_OK);
      expect_irq(o, IRQ_CRC_THRESHOLD, 1'b1, "set by the partner's remote write of IRQ_SET");
    end
    // 3: error responses
    errors(DIE_A);
    errors(DIE_B);
    // 4: interleaved with traffic and link management
    writes(DIE_A, 40);
    writes(DIE_B, 40);
    done = 0;
    fork
      begin
        for (int i = 0; i < 6; i++) scratch_round(DIE_A, $urandom, 1'b0);
        done++;
      end
      begin
        for (int i = 0; i < 6; i++) scratch_round(DIE_B, $urandom, 1'b0);
        done++;
      end
      begin
        wait_masters_idle(40 * 800 + 20_000);
        set_pm_req(DIE_A, PM_L1);
        wait_both_lsm(LSM_L1, 60_000, "L1 during remote accesses");
        set_pm_req(DIE_A, PM_NONE);
        wait_both_lsm(LSM_ACTIVE, 60_000, "exit during remote accesses");
        done++;
      end
    join
    for (int i = 0; i < 4; i++) scratch_round(DIE_A, $urandom, 1'b1);
    expect_no_link_down("remote accesses");
    // 5: timeouts with a cut sideband, then accesses work again
    for (int m = 0; m < 4; m++) die[DIE_A].afe_tx.sb_cut[m] = 1'b1;
    timeout_access(DIE_A, 1'b0, REG_SCRATCH, '0);
    for (int m = 0; m < 4; m++) die[DIE_A].afe_tx.sb_cut[m] = 1'b0;
    scratch_round(DIE_A, $urandom, 1'b1);
    w = $urandom;
    for (int m = 0; m < 4; m++) die[DIE_B].afe_tx.sb_cut[m] = 1'b1;
    timeout_access(DIE_A, 1'b1, REG_SCRATCH, w);
    for (int m = 0; m < 4; m++) die[DIE_B].afe_tx.sb_cut[m] = 1'b0;
    die[DIE_B].apb.read(REG_SCRATCH, v);
    if (v !== w)
      fail($sformatf("die B: SCRATCH 0x%08h, the write whose answer was lost 0x%08h", v, w));
    for (int i = 0; i < 4; i++) scratch_round(DIE_A, $urandom, 1'b1);
    traffic(20, 20);
    no_timeout_access();
    // 6: the partner in reset while an access is in flight
    model.set_link_view(dnb_ref_model::LINK_NOT_USABLE);
    fork
      timeout_access(DIE_A, 1'b0, REG_SCRATCH, '0, 1'b1);
      begin
        die[DIE_A].wait_lclk(20);
        fork
          die[DIE_B].clk.pulse_reset(0, 40_000_000);
          die[DIE_B].clk.pulse_reset(3, 40_000_000);
        join
      end
    join
  endtask

endclass
