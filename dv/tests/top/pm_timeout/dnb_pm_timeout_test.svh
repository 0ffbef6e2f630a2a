// pm_timeout: a PM request that is lost on the sideband (chapter "Die-to-die adapter", LSM rows
// "ACTIVE.PM_DRAIN, PM_WAIT: TMR_LSM_TIMEOUT expires"; chapter "Errors", "PM or wake timeout").
// With die A's sideband toward die B cut, die A asks for L1: its LM_PM_REQ never arrives and no
// LM_PM_ACK comes back. No earlier than TMR_LSM_TIMEOUT (test value 5,000 cycles) after the
// request, die A abandons the entry and its first-error capture holds ERR_PM_TIMEOUT; both dies
// stay up in ACTIVE and die B never saw a PM request. The request stays set, so die A asks again
// after its idle time; with the sideband restored that entry completes with both dies in L1.
// Die A then leaves L1, traffic runs both ways (every write arrives once: scoreboard) and the
// link never went down.
class dnb_pm_timeout_test extends dnb_regs_top_test_base;

  localparam int LSM_TIMEOUT_TEST = 5000;  // TMR_LSM_TIMEOUT test value
  localparam reg_data_t ERR_PM_TIMEOUT = 32'h22;
  localparam int POLL_LIMIT = 4 * LSM_TIMEOUT_TEST;

  virtual function string name();
    return "pm_timeout";
  endfunction

  // Both dies up in ACTIVE.
  task expect_active(string what);
    foreach (die[d]) begin
      int lsm;
      int ltsm;
      bit up;
      read_lsm(d, lsm, ltsm, up);
      if (!up || lsm != LSM_ACTIVE) begin
        fail($sformatf(
             "die %s: %s: LINK_UP %0b, LSM %0d, expected up in ACTIVE (%0d)",
             die[d].name,
             what,
             up,
             lsm,
             LSM_ACTIVE
             ));
      end
    end
  endtask

  virtual task body();
    reg_data_t st;
    reg_data_t code;
    longint t0;
    traffic(10, 10);
    foreach (die[d]) die[d].apb.write(REG_FERR_STATUS, 32'h3);
    for (int m = 0; m < 4; m++) die[DIE_A].afe_tx.sb_cut[m] = 1'b1;
    t0 = die[DIE_A].cycles();
    set_pm_req(DIE_A, PM_L1);
    forever begin
      die[DIE_A].apb.read(REG_FERR_STATUS, st);
      if (st[FERR_STATUS_VALID]) break;
      if (die[DIE_A].cycles() - t0 > POLL_LIMIT) begin
        dump_status(die[DIE_A]);
        fail($sformatf(
             "die A: no error captured %0d cycles after a PM request that was lost", POLL_LIMIT));
      end
      die[DIE_A].wait_lclk(20);
    end
    if (die[DIE_A].cycles() - t0 < LSM_TIMEOUT_TEST) begin
      fail($sformatf(
           "die A: error captured %0d cycles after the PM request, before TMR_LSM_TIMEOUT",
           die[DIE_A].cycles() - t0
           ));
    end
    die[DIE_A].apb.read(REG_FERR_CODE, code);
    if (code[7:0] != ERR_PM_TIMEOUT[7:0]) begin
      fail($sformatf(
           "die A: FERR_CODE 0x%08h after a lost PM request, expected code 0x%02h",
           code,
           ERR_PM_TIMEOUT
           ));
    end
    info($sformatf("die A: ERR_PM_TIMEOUT %0d cycles after the PM request", die[DIE_A].cycles() - t0
         ), 0);
    expect_active("PM entry abandoned");
    die[DIE_B].apb.read(REG_FERR_STATUS, st);
    if (st[FERR_STATUS_VALID]) begin
      die[DIE_B].apb.read(REG_FERR_CODE, code);
      fail($sformatf("die B: error 0x%08h captured while its partner's PM request was lost", code));
    end
    for (int m = 0; m < 4; m++) die[DIE_A].afe_tx.sb_cut[m] = 1'b0;
    wait_both_pm(PM_L1, 60_000, "entry asked again with the sideband restored");
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, 60_000, "exit asked by A");
    traffic(20, 20);
    expect_no_link_down("PM entry abandoned by timeout, then entered");
  endtask

endclass
