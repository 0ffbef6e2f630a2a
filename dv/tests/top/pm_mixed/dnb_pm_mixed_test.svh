// pm_mixed: L1 and L2 entry and exit between dies of different RDI widths, a Baseband-DFE die A
// (256-byte RDI, 64-lane modules) against an RF-control die B (32-byte RDI, 16 lanes): the mixed
// pair of dv/tb/tb_mixed.f, which trains to 4 GT/s, one module, die A at quarter width, F68
// (chapter "Link training state machine", MBINIT.PARAM; chapter "Die-to-die adapter", parameter
// exchange). First a retrain asked by die A (the L1 exit is a retrain): both ACTIVE again with the
// same parameters. The protocol widths differ and are converted (chapter "Protocol layer", section
// "Data-width conversion"), so every AXI4 write is forwarded and converted (the reference model
// predicts it and the scoreboard checks it); the entries and exits are asked through
// LINK_CTRL.PM_REQ, between the writes. Sequence: L1 asked and left by die A, L2
// asked and left by die B, L2 asked and left by die A, L1 asked and left by die B. Checks per
// entry: both LSMs and LTSMs in the state with the link up, IRQ_STATUS.PM_ENTRY on both, the
// front-end power of the active module STANDBY (L1) or OFF (L2) on both dies, a remote register
// read over the sideband (the partner's VERSION) while in the state; per exit: both ACTIVE,
// IRQ_STATUS.PM_EXIT on both, power ON, LINK_PARAMS (rate, format, width per die, module mask) as
// the negotiation rules give for the pair, WIDTH_MISMATCH still 0; writes in both directions
// between the steps; the link never went down.
class dnb_pm_mixed_test extends dnb_case_test_base;

  longint pm_timeout = 80_000;  // cycles for one entry or exit (L2 exit trains the mainband)

  function new();
    sw_bring_up = 1'b0;
  endfunction

  virtual function string name();
    return "pm_mixed";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg.num_modules * dnb_pkg::rdi_bytes(
            die[DIE_A].cfg
        ) == die[DIE_B].cfg.num_modules * dnb_pkg::rdi_bytes(
            die[DIE_B].cfg
        )) begin
      fail("this test needs a pair of different RDI widths (dv/tb/tb_mixed.f)");
    end
    super.configure();
  endtask

  // Front-end power of the negotiated (active) modules of die d; the others stay off.
  function void expect_active_power(int d, int exp, string what);
    for (int m = 0; m < die[d].cfg.num_modules; m++) begin
      int want;
      want = (m < expect_modules()) ? exp : MB_OFF;
      if (int'(die[d].afe_tx.mb_power[m]) != want) begin
        fail($sformatf(
             "die %s: %s: module %0d power %0d, expected %0d",
             die[d].name,
             what,
             m,
             die[d].afe_tx.mb_power[m],
             want
             ));
      end
    end
  endfunction

  // The link parameters of both dies as the negotiation rules give for the pair.
  task check_params(string what);
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, expect_rate(), {
                   what, ": LINK_PARAMS.RATE"});
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, expect_format(), {
                   what, ": LINK_PARAMS.FORMAT"});
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_WIDTH_LSB, 2, expect_width(die[d]), {
                   what, ": LINK_PARAMS.WIDTH"});
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4, (1 << expect_modules()) - 1,
                   {what, ": LINK_PARAMS.MODULES"});
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0, {
                   what, ": LINK_STATUS.WIDTH_MISMATCH"});
    end
  endtask

  task check_entered(int pm, string what);
    int lsm;
    int ltsm;
    bit up;
    foreach (die[d]) begin
      read_lsm(d, lsm, ltsm, up);
      if (!in_pm_state(pm, lsm, ltsm, up)) begin
        fail($sformatf(
             "die %s: %s: LINK_UP %0b, LSM %0d, LTSM %0d", die[d].name, what, up, lsm, ltsm));
      end
      expect_irq(d, IRQ_PM_ENTRY, 1'b1, {what, ": PM_ENTRY"});
      expect_active_power(d, (pm == PM_L2) ? MB_OFF : MB_STANDBY, what);
    end
    // The sideband stays up in the power state: a remote read of the partner's VERSION.
    foreach (die[d]) expect_remote(d, 1'b0, REG_VERSION, '0, MBOX_OK, VERSION_VALUE, 1'b1);
  endtask

  task check_left(string what);
    foreach (die[d]) begin
      expect_irq(d, IRQ_PM_EXIT, 1'b1, {what, ": PM_EXIT"});
      expect_active_power(d, MB_ON, what);
    end
    check_params(what);
  endtask

  // Print every change of LINK_STATUS (LSM, LTSM, link up) and of TRAIN_STATUS.ATTEMPT of both
  // dies while watching is set: the record of a failing entry or exit.
  bit watching = 1'b0;
  task watch();
    reg_data_t last[NUM_DIES];
    reg_data_t now;
    reg_data_t attempt;
    foreach (last[d]) last[d] = '1;
    while (watching) begin
      foreach (die[d]) begin
        die[d].apb.read(REG_LINK_STATUS, now);
        if (now != last[d]) begin
          reg_data_t ferr;
          reg_data_t code;
          die[d].apb.read(REG_TRAIN_STATUS, attempt);
          die[d].apb.read(REG_FERR_STATUS, ferr);
          die[d].apb.read(REG_FERR_CODE, code);
          info($sformatf(
               "die %s: LINK_STATUS 0x%08h (LSM %0d, LTSM %0d), TRAIN_STATUS 0x%08h, %s 0x%02h",
               die[d].name,
               now,
               now[LINK_STATUS_LSM_LSB+:3],
               now[LINK_STATUS_LTSM_LSB+:5],
               attempt,
               ferr[FERR_STATUS_VALID] ? "first error" : "no error, code",
               code[ERR_CODE_BITS-1:0]
               ), 0);
          last[d] = now;
        end
      end
      die[DIE_A].wait_lclk(40);
    end
  endtask

  task enter(int requester, int pm, string what);
    // The first error of a failed entry is then the entry's own.
    foreach (die[d]) clear_ferr(d);
    set_pm_req(requester, pm);
    wait_pm_settled(pm, pm_timeout, what);
    check_entered(pm, what);
  endtask

  // LINK_CMD.RETRAIN on die d: both dies back to ACTIVE with the negotiated parameters (the L1
  // exit is a retrain, chapter "Link training state machine", L1 and RETRAIN).
  task retrain_once(int d, string what);
    longint n0;
    longint n;
    longint deadline;
    read_counter(d, CNT_RETRAIN, n0);
    die[d].apb.write(REG_LINK_CMD, 32'(1'b1) << LINK_CMD_RETRAIN);
    deadline = die[DIE_A].cycles() + pm_timeout;
    forever begin
      read_counter(d, CNT_RETRAIN, n);
      if (n != n0) break;
      if (die[DIE_A].cycles() > deadline) fail({what, ": no retrain counted"});
      die[DIE_A].wait_lclk(20);
    end
    wait_both_lsm(LSM_ACTIVE, pm_timeout, what);
    foreach (die[x]) begin
      int ltsm;
      read_field(die[x], REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, ltsm);
      if (ltsm != LTSM_ACTIVE) fail($sformatf("die %s: %s: LTSM %0d", die[x].name, what, ltsm));
    end
    check_params(what);
  endtask

  task leave(int d, string what);
    set_pm_req(d, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, pm_timeout, what);
    check_left(what);
    traffic(4, 4);
  endtask

  virtual task body();
    watching = 1'b1;
    fork
      watch();
    join_none
    check_params("after bring-up");
    // The L1 exit retrains the mainband: a retrain first, on its own.
    retrain_once(DIE_A, "retrain asked by A on the mixed pair");
    foreach (die[d]) expect_irq(d, IRQ_PM_EXIT, 1'b0, "PM_EXIT before any entry");
    traffic(6, 6);
    enter(DIE_A, PM_L1, "L1 asked by A");
    leave(DIE_A, "L1 left by A");
    enter(DIE_B, PM_L2, "L2 asked by B");
    leave(DIE_B, "L2 left by B");
    enter(DIE_A, PM_L2, "L2 asked by A");
    leave(DIE_A, "L2 left by A");
    enter(DIE_B, PM_L1, "L1 asked by B");
    leave(DIE_B, "L1 left by B");
    expect_no_link_down("PM entries and exits on the mixed pair");
    watching = 1'b0;
    foreach (die[d]) begin
      if (model.accepted[d] != longint'(writes_sent[d]) ||
          model.forwarded[d] != longint'(writes_sent[d])) begin
        fail($sformatf(
             "die %s: %0d writes sent, the model saw %0d and forwarded %0d",
             die[d].name,
             writes_sent[d],
             model.accepted[d],
             model.forwarded[d]
             ));
      end
    end
  endtask

endclass
