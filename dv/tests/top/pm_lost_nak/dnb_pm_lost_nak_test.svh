// pm_lost_nak: a lost LM_PM_NAK (chapter "Die-to-die adapter", "PM entry abort": a lost
// LM_PM_ACK or LM_PM_NAK ends the waiting die's PM_WAIT at TMR_LSM_TIMEOUT with ERR_PM_TIMEOUT;
// the PM entry rows of the transition table), RF-control pair, both mainband directions 48 cycles
// long as in pm_abort. Die A asks for L1 on a quiet link; a write is queued on die A the moment
// its adapter enters PM_WAIT (LM_PM_REQ sent, no answer yet), so die A answers LM_PM_NAK at once
// (an abort); the sideband channel model drops that LM_PM_NAK (bad CRC). Die B, which drained and
// answered LM_PM_ACK, waits in PM_WAIT for die A's answer.
// Expected: die A sent one LM_PM_NAK (CNT_PM_ABORT of die A +1, of die B +0) and returns to
// ACTIVE.RUN on die B's LM_PM_ACK (an answer after its own NAK), capturing no error; die B drops
// the NAK (CNT_SB_CRC_DROP +1, first error ERR_SB_CRC with the header of LM_PM_NAK), never enters
// the power state and leaves PM_WAIT for ACTIVE.RUN on its handshake timeout, TMR_LSM_TIMEOUT
// (5,000 cycles, test length) after its PM_REMOTE entry, or after its PM_WAIT entry (the chapter
// does not say which), with ERR_PM_TIMEOUT (context LSM state ACTIVE); no resend (CNT_PM_RESEND
// +0 on both); the link stays up. LINK_CTRL.PM_REQ of die A is cleared once it is back in
// ACTIVE.RUN, so that it asks no new entry while die B waits. Then an L1 entry without loss
// completes on both dies, the exit follows, and writes run both ways (scoreboard).
class dnb_pm_lost_nak_test extends dnb_case_test_base;

  localparam int LM_PM_ACK = 'h06;
  localparam int LM_PM_NAK = 'h07;
  localparam logic [11:0] HDR_LM_PM_NAK = 12'h075;  // header bits 11:0 of LM_PM_NAK
  localparam longint STEP_TIMEOUT = 40_000;
  localparam int TIMEOUT_SLACK = 4;

  // Phase record of the monitor: entries (first cycle) per die, -1 until seen.
  longint wait_entry[NUM_DIES];
  longint remote_entry[NUM_DIES];
  longint wait_to_run[NUM_DIES];
  bit saw_enter[NUM_DIES];
  // Trigger: one write queued on die A when it enters PM_WAIT.
  bit trig_armed = 1'b0;
  longint trig_cycle = -1;

  virtual function string name();
    return "pm_lost_nak";
  endfunction

  virtual task configure();
    super.configure();
    foreach (die[d]) die[d].afe_tx.latency_cycles = 48;
  endtask

  function void clear_record();
    foreach (die[d]) begin
      wait_entry[d] = -1;
      remote_entry[d] = -1;
      wait_to_run[d] = -1;
      saw_enter[d] = 1'b0;
    end
  endfunction

  task monitor();
    int prev[NUM_DIES] = '{default: -1};
    forever begin
      die[DIE_A].wait_lclk(1);
      foreach (die[d]) begin
        int ph;
        ph = dnb_adapter_sva_pkg::lsm_phase_of(d);
        if (ph != prev[d]) begin
          if (ph == int'(dnb_lsm_pkg::PH_PM_WAIT) && wait_entry[d] < 0) begin
            wait_entry[d] = die[DIE_A].cycles();
          end
          if (ph == int'(dnb_lsm_pkg::PH_PM_REMOTE) && remote_entry[d] < 0) begin
            remote_entry[d] = die[DIE_A].cycles();
          end
          if (ph == int'(dnb_lsm_pkg::PH_RUN) && prev[d] == int'(dnb_lsm_pkg::PH_PM_WAIT) &&
              wait_to_run[d] < 0) begin
            wait_to_run[d] = die[DIE_A].cycles();
          end
          if (ph == int'(dnb_lsm_pkg::PH_PM_ENTER)) saw_enter[d] = 1'b1;
          prev[d] = ph;
        end
      end
      if (trig_armed && wait_entry[DIE_A] >= 0) begin
        writes(DIE_A, 1);
        trig_armed = 1'b0;
        trig_cycle = die[DIE_A].cycles();
      end
    end
  endtask

  // The monitor's record k (0 PM_WAIT entry, 1 PM_WAIT to RUN) of die d.
  function longint record_of(int k, int d);
    return (k == 0) ? wait_entry[d] : wait_to_run[d];
  endfunction

  task wait_record(int k, int d, string what);
    longint deadline;
    longint seen;
    deadline = die[DIE_A].cycles() + STEP_TIMEOUT;
    seen = record_of(k, d);
    while (seen < 0) begin
      if (die[DIE_A].cycles() > deadline) begin
        foreach (die[x]) dump_status(die[x]);
        fail({what, ": not seen in time"});
      end
      die[DIE_A].wait_lclk(1);
      seen = record_of(k, d);
    end
  endtask

  virtual task body();
    longint abort0[NUM_DIES];
    longint abort1[NUM_DIES];
    longint resend0[NUM_DIES];
    longint resend1[NUM_DIES];
    longint crc0;
    longint crc1;
    longint naks0;
    longint reqs0;
    longint acks0;
    longint t_lo;
    longint t_hi;
    longint took;
    longint deadline;
    reg_data_t ctx;
    fork
      monitor();
    join_none
    traffic(20, 20);
    wait_masters_idle(40_000);
    die[DIE_A].wait_lclk(3000);
    foreach (die[d]) begin
      clear_ferr(d);
      die[d].apb.write(REG_IRQ_STATUS, (32'(1'b1) << IRQ_CAUSES) - 1);
      read_counter(d, CNT_PM_ABORT, abort0[d]);
      read_counter(d, CNT_PM_RESEND, resend0[d]);
    end
    read_counter(DIE_B, CNT_SB_CRC_DROP, crc0);
    naks0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_NAK];
    reqs0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ];
    acks0 = die[DIE_B].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK];
    if (!die[DIE_A].afe_tx.add_sb_code_error(0, SB_LINKMGMT, LM_PM_NAK, 0)) begin
      fail("sideband error table full");
    end
    clear_record();
    trig_armed = 1'b1;
    set_pm_req(DIE_A, PM_L1);
    wait_record(1, DIE_A, "die A back in ACTIVE.RUN from PM_WAIT");
    set_pm_req(DIE_A, PM_NONE);
    info($sformatf(
         "die A: PM_WAIT at %0d, write queued at %0d, back in RUN at %0d; die B PM_REMOTE at %0d",
         wait_entry[DIE_A],
         trig_cycle,
         wait_to_run[DIE_A],
         remote_entry[DIE_B]
         ), 0);
    // Die B records the dropped NAK; its capture is then re-armed for the timeout.
    wait_record(0, DIE_B, "die B in PM_WAIT after its LM_PM_ACK");
    deadline = die[DIE_A].cycles() + 5_000;
    do begin
      read_counter(DIE_B, CNT_SB_CRC_DROP, crc1);
      if (crc1 != crc0) break;
      die[DIE_A].wait_lclk(20);
    end while (die[DIE_A].cycles() < deadline);
    if (crc1 - crc0 != 1) begin
      fail($sformatf("die B: CNT_SB_CRC_DROP rose by %0d, expected 1 (the LM_PM_NAK)", crc1 - crc0
           ));
    end
    expect_ferr(DIE_B, ERR_SB_CRC_CODE, "LM_PM_NAK lost", ctx);
    if (ctx[11:0] != HDR_LM_PM_NAK) begin
      fail($sformatf(
           "die B: ERR_SB_CRC header 0x%03h, expected LM_PM_NAK 0x%03h", ctx[11:0], HDR_LM_PM_NAK));
    end
    clear_ferr(DIE_B);
    wait_record(1, DIE_B, "die B back in ACTIVE.RUN from PM_WAIT");
    took = wait_to_run[DIE_B] - remote_entry[DIE_B];
    t_lo = longint'(LSM_TIMEOUT_TEST) - TIMEOUT_SLACK;
    t_hi = longint'(LSM_TIMEOUT_TEST) + (wait_entry[DIE_B] - remote_entry[DIE_B]) + TIMEOUT_SLACK;
    info($sformatf(
         "die B: PM_WAIT at %0d, back in RUN %0d cycles after its PM_REMOTE entry (%0d to %0d)",
         wait_entry[DIE_B],
         took,
         t_lo,
         t_hi
         ), 0);
    if (took < t_lo || took > t_hi) begin
      fail($sformatf(
           "die B: left PM_WAIT %0d cycles after PM_REMOTE, expected TMR_LSM_TIMEOUT (%0d to %0d)",
           took,
           t_lo,
           t_hi
           ));
    end
    expect_ferr(DIE_B, ERR_PM_TIMEOUT_CODE, "die B's PM_WAIT after the lost LM_PM_NAK", ctx);
    if (int'(ctx[2:0]) != LSM_ACTIVE) begin
      fail(
          $sformatf(
          "die B: ERR_PM_TIMEOUT context LSM state %0d, expected ACTIVE (%0d)", ctx[2:0], LSM_ACTIVE
          ));
    end
    expect_no_ferr(DIE_A, "LM_PM_NAK lost");
    foreach (die[d]) begin
      read_counter(d, CNT_PM_ABORT, abort1[d]);
      read_counter(d, CNT_PM_RESEND, resend1[d]);
      if (resend1[d] != resend0[d]) begin
        fail($sformatf("die %s: CNT_PM_RESEND rose by %0d", die[d].name, resend1[d] - resend0[d]));
      end
      if (saw_enter[d]) fail($sformatf("die %s: PM_ENTER after the abort", die[d].name));
      expect_irq(d, IRQ_PM_ENTRY, 1'b0, "PM_ENTRY after the abort");
    end
    if (abort1[DIE_A] - abort0[DIE_A] != 1 || abort1[DIE_B] != abort0[DIE_B]) begin
      fail($sformatf(
           "CNT_PM_ABORT rose by %0d on die A and %0d on die B, expected 1 and 0",
           abort1[DIE_A] - abort0[DIE_A],
           abort1[DIE_B] - abort0[DIE_B]
           ));
    end
    if (die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_NAK] - naks0 != 1 ||
        die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ] - reqs0 != 1 ||
        die[DIE_B].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK] - acks0 != 1) begin
      fail($sformatf(
           "sent: die A %0d LM_PM_REQ and %0d LM_PM_NAK, die B %0d LM_PM_ACK; expected one each",
           die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_REQ] - reqs0,
           die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_PM_NAK] - naks0,
           die[DIE_B].afe_tx.sb_lm_code_pkts[0][LM_PM_ACK] - acks0
           ));
    end
    // An entry without loss completes, then the exit.
    wait_masters_idle(40_000);
    die[DIE_A].wait_lclk(3000);
    set_pm_req(DIE_A, PM_L1);
    wait_pm_settled(PM_L1, STEP_TIMEOUT, "L1 after the lost LM_PM_NAK");
    foreach (die[d]) expect_irq(d, IRQ_PM_ENTRY, 1'b1, "PM_ENTRY");
    set_pm_req(DIE_A, PM_NONE);
    wait_both_lsm(LSM_ACTIVE, STEP_TIMEOUT, "exit asked by A");
    traffic(20, 20);
    expect_no_link_down("lost LM_PM_NAK");
  endtask

endclass
