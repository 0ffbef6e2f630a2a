// sb_overflow: sideband receive queues that fill (chapter "Sideband controller", "Receive checks,
// queues and acceptance": TRAIN and LINKMGMT hold SB_RXQ_DEPTH + 2 = 10 messages, the queue and
// its two-entry receive-head register, REGREQ and REGCPL hold SB_RXQ_DEPTH = 8; a packet for a
// full queue is dropped with ERR_SB_OVERFLOW, context the class, and counted in no counter;
// chapter "Errors", "Sideband queue overflow"), RF-control pair. The sideband channel model
// inserts packets built by the test (header of chapter "Sideband controller", CRC-16 of its
// definition) into die B's transmitted bytes toward die A, back to back. Plusarg +OVERFLOW_CLASS
// selects the class (test sb_overflow: 1, sb_overflow_regreq: 2):
//   1. LINKMGMT, while die A's adapter is in RETRAIN after LINK_CMD.RETRAIN on die A:
//      NUM_WAKE copies of LM_WAKE_REQ, which RETRAIN leaves at the head of the queue (chapter
//      "Die-to-die adapter", "Sideband message acceptance"). Expected: the retrain completes
//      (both dies in ACTIVE, one retrain each, no TRAIN_ERROR, the link never down); die A's
//      first error is ERR_SB_OVERFLOW (source sideband, context class 1) and no CRC drop is
//      counted; none is answered in RETRAIN; back in ACTIVE.RUN die A answers each queued
//      LM_WAKE_REQ with LM_WAKE_RSP, which die B in ACTIVE.RUN discards as stale (CNT_SB_STALE of
//      die B rises by the LM_WAKE_RSP sent); answered plus dropped (1 + FERR_MORE_COUNT) equal
//      NUM_WAKE; and, last, exactly LM_RX_CAPACITY were held (10 LM_WAKE_RSP, NUM_WAKE - 11
//      further errors). The resend timer is raised to RESEND_TIMEOUT so that the injection's
//      delay of die B's own training messages causes no resend.
//   2. REGREQ, in ACTIVE: NUM_RD REG_RD_REQ packets (12 bytes each) toward die A, whose
//      responder pops a request only when the REGCPL transmit queue has room and each REG_RD_CPL
//      takes 20 bytes on the wire, so the REGREQ queue fills. Expected: every request is either
//      answered once or dropped and reported: die A's REG_RD_CPL packets plus its overflow
//      reports (first error ERR_SB_OVERFLOW, context class 2, plus FERR_MORE_COUNT) equal
//      NUM_RD, at least SB_RXQ_DEPTH answered; die B discards the completions of tags it never
//      sent without an error; afterwards remote reads from both dies complete (VERSION).
// Writes run both ways before and after (scoreboard); the link never goes down.
class dnb_sb_overflow_test extends dnb_case_test_base;

  localparam int SB_RXQ_DEPTH = 8;
  localparam int RX_HEAD_ENTRIES = 2;  // receive-head register of TRAIN and LINKMGMT
  localparam int LM_RX_CAPACITY = SB_RXQ_DEPTH + RX_HEAD_ENTRIES;
  localparam int NUM_WAKE = 12;
  localparam int NUM_RD = 100;
  localparam int ERR_SB_OVERFLOW_CODE = 'h52;
  localparam int FERR_SOURCE_LSB = 8;
  localparam int FERR_SOURCE_SIDEBAND = 2;
  localparam int LM_WAKE_RSP = 'h09;
  localparam int REG_RD_REQ = 'h01;
  localparam int IPG_BYTES = 2;  // idle bytes after each injected packet (SB_IPG_BYTES)
  localparam int RESEND_TIMEOUT = 3000;
  localparam reg_addr_t R_TMR_RESEND_TIMEOUT = 16'h0110;
  localparam longint PHASE_TIMEOUT = 40_000;

  virtual function string name();
    return "sb_overflow";
  endfunction

  int overflow_class = SB_LINKMGMT;

  function new();
    void'($value$plusargs("OVERFLOW_CLASS=%d", overflow_class));
  endfunction

  // The bytes of one header-only packet (chapter "Sideband controller", "Packet format"): start
  // bytes, header low byte first, CRC-16 over the header, then IPG_BYTES idle bytes.
  function void add_packet(ref logic [7:0] q[$], input logic [63:0] hdr);
    logic [7:0] b[];
    logic [15:0] crc;
    b = new[10];
    b[0] = 8'h5A;
    b[1] = 8'hC3;
    for (int i = 0; i < 8; i++) b[2+i] = hdr[8*i+:8];
    crc = sb_crc16(b, 2, 8);
    foreach (b[i]) q.push_back(b[i]);
    q.push_back(crc[15:8]);
    q.push_back(crc[7:0]);
    for (int i = 0; i < IPG_BYTES; i++) q.push_back(8'h00);
  endfunction

  // Header fields (chapter "Sideband controller", "Header"): class, has_data 0, code, attempt,
  // module 0, and the message fields above bit 23.
  function logic [63:0] header(int cls, int code, logic [7:0] attempt, logic [63:0] fields);
    logic [63:0] h;
    h = fields;
    h[11:4] = 8'(unsigned'(code));
    h[19:12] = attempt;
    h[1:0] = 2'(unsigned'(cls));
    return h;
  endfunction

  // Send a burst toward die A and wait until the channel model has sent it.
  task inject_to_a(logic [7:0] q[$], string what);
    int n0;
    longint deadline;
    n0 = die[DIE_A].afe_rx.sb_injected;
    if (!die[DIE_A].afe_rx.inject_sb_burst(0, q)) fail({what, ": burst too long for the model"});
    deadline = die[DIE_A].cycles() + longint'(q.size()) * 10 + 5_000;
    while (die[DIE_A].afe_rx.sb_injected == n0) begin
      if (die[DIE_A].cycles() > deadline) fail({what, ": the burst was not injected"});
      die[DIE_A].wait_lclk(1);
    end
  endtask

  // Die A's first error is ERR_SB_OVERFLOW of class cls from the sideband; returns
  // FERR_MORE_COUNT.
  task expect_overflow(int cls, string what, output longint more);
    reg_data_t ctx;
    reg_data_t code;
    reg_data_t m;
    expect_ferr(DIE_A, ERR_SB_OVERFLOW_CODE, what, ctx);
    die[DIE_A].apb.read(REG_FERR_CODE, code);
    die[DIE_A].apb.read(R_FERR_MORE_COUNT, m);
    if (int'(ctx[1:0]) != cls || int'(code[FERR_SOURCE_LSB+:2]) != FERR_SOURCE_SIDEBAND) begin
      fail($sformatf(
           "die A: %s: ERR_SB_OVERFLOW context 0x%08h source %0d, expected class %0d source %0d",
           what,
           ctx,
           code[FERR_SOURCE_LSB+:2],
           cls,
           FERR_SOURCE_SIDEBAND
           ));
    end
    more = longint'(m);
  endtask

  function bit a_in_retrain();
    int ph;
    ph = dnb_adapter_sva_pkg::lsm_phase_of(DIE_A);
    return ph == int'(dnb_lsm_pkg::PH_RETRAIN) || ph == int'(dnb_lsm_pkg::PH_RETRAIN_STOP);
  endfunction

  // Phase 1: LM_WAKE_REQ copies into die A's LINKMGMT queue while its adapter is in RETRAIN.
  task wake_overflow();
    string what = "LINKMGMT queue in RETRAIN";
    logic [7:0] q[$];
    longint stale0[NUM_DIES];
    longint stale1[NUM_DIES];
    longint retr0[NUM_DIES];
    longint retr1[NUM_DIES];
    longint crc0;
    longint crc1;
    longint rsp0;
    longint rsp;
    longint rsp_in_retrain;
    longint more;
    longint deadline;
    foreach (die[d]) own_timers_keep_resend(d);
    traffic(10, 10);
    wait_masters_idle(40_000);
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) begin
      clear_ferr(d);
      read_counter(d, CNT_SB_STALE, stale0[d]);
      read_counter(d, CNT_RETRAIN, retr0[d]);
    end
    read_counter(DIE_A, CNT_SB_CRC_DROP, crc0);
    rsp0 = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_WAKE_RSP];
    die[DIE_A].apb.write(REG_LINK_CMD, 32'd1 << LINK_CMD_RETRAIN);
    deadline = die[DIE_A].cycles() + PHASE_TIMEOUT;
    while (!a_in_retrain()) begin
      if (die[DIE_A].cycles() > deadline) fail({what, ": die A never in RETRAIN"});
      die[DIE_A].wait_lclk(1);
    end
    for (int i = 0; i < NUM_WAKE; i++) begin
      add_packet(q, header(SB_LINKMGMT, LM_WAKE_REQ, die[DIE_A].afe_rx.sb_last_attempt[0], '0));
    end
    inject_to_a(q, what);
    // The last packet through the receive registers and the crossing (about 30 cycles).
    die[DIE_A].wait_lclk(200);
    if (!a_in_retrain()) fail({what, ": die A left RETRAIN before the last LM_WAKE_REQ arrived"});
    info($sformatf(
         "%s: %0d LM_WAKE_REQ injected toward die A at cycle %0d",
         what,
         NUM_WAKE,
         die[DIE_A].cycles()
         ), 0);
    // RETRAIN leaves every LM_WAKE_REQ at the head: none answered before die A leaves it.
    deadline = die[DIE_A].cycles() + PHASE_TIMEOUT;
    while (a_in_retrain()) begin
      if (die[DIE_A].cycles() > deadline) fail({what, ": die A did not leave RETRAIN"});
      die[DIE_A].wait_lclk(1);
    end
    rsp_in_retrain = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_WAKE_RSP] - rsp0;
    info($sformatf(
         "%s: die A left RETRAIN at cycle %0d, %0d LM_WAKE_RSP sent in RETRAIN",
         what,
         die[DIE_A].cycles(),
         rsp_in_retrain
         ), 0);
    if (rsp_in_retrain != 0) begin
      fail($sformatf("die A: %s: %0d LM_WAKE_RSP sent in RETRAIN", what, rsp_in_retrain));
    end
    wait_both_lsm(LSM_ACTIVE, PHASE_TIMEOUT, {what, ": back to ACTIVE"});
    deadline = die[DIE_A].cycles() + PHASE_TIMEOUT;
    while (die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_WAKE_RSP] - rsp0 < LM_RX_CAPACITY) begin
      if (die[DIE_A].cycles() > deadline) break;
      die[DIE_A].wait_lclk(10);
    end
    die[DIE_A].wait_lclk(3000);
    rsp = die[DIE_A].afe_tx.sb_lm_code_pkts[0][LM_WAKE_RSP] - rsp0;
    foreach (die[d]) begin
      read_counter(d, CNT_SB_STALE, stale1[d]);
      read_counter(d, CNT_RETRAIN, retr1[d]);
    end
    read_counter(DIE_A, CNT_SB_CRC_DROP, crc1);
    foreach (die[d]) begin
      if (retr1[d] - retr0[d] != 1) begin
        fail($sformatf(
             "die %s: %s: CNT_RETRAIN rose by %0d, expected 1",
             die[d].name,
             what,
             retr1[d] - retr0[d]
             ));
      end
      expect_irq(d, IRQ_TRAIN_ERROR, 1'b0, {what, ": TRAIN_ERROR"});
    end
    expect_overflow(SB_LINKMGMT, what, more);
    info($sformatf(
         "%s: die A sent %0d LM_WAKE_RSP, %0d further errors; CNT_SB_STALE of die B +%0d",
         what,
         rsp,
         more,
         stale1[DIE_B] - stale0[DIE_B]
         ), 0);
    if (crc1 != crc0) fail($sformatf("die A: %s: CNT_SB_CRC_DROP rose by %0d", what, crc1 - crc0));
    if (stale1[DIE_B] - stale0[DIE_B] != rsp) begin
      fail($sformatf(
           "die B: %s: CNT_SB_STALE rose by %0d, die A sent %0d LM_WAKE_RSP",
           what,
           stale1[DIE_B] - stale0[DIE_B],
           rsp
           ));
    end
    if (rsp + more + 1 != longint'(NUM_WAKE)) begin
      fail($sformatf(
           "die A: %s: %0d answered and %0d overflow reports for %0d LM_WAKE_REQ",
           what,
           rsp,
           more + 1,
           NUM_WAKE
           ));
    end
    // The class's capacity: LM_RX_CAPACITY messages waited, the rest were dropped.
    if (rsp != longint'(LM_RX_CAPACITY)) begin
      fail($sformatf(
           "die A: %s: %0d LM_WAKE_REQ held by the queue (answered), %0d dropped; expected %0d held"
               ,
           what,
           rsp,
           more + 1,
           LM_RX_CAPACITY
           ));
    end
    traffic(20, 20);
  endtask

  // Every timer at its test-length value but TMR_REPLAY (kept) and TMR_RESEND_TIMEOUT (raised).
  task own_timers_keep_resend(int d);
    own_timers(d, TIMER_TEST[10]);
    die[d].apb.write(R_TMR_RESEND_TIMEOUT, RESEND_TIMEOUT);
  endtask

  // Phase 2: REG_RD_REQ packets faster than die A's responder can answer them.
  task regreq_overflow();
    string what = "REGREQ queue in ACTIVE";
    logic [7:0] q[$];
    longint cpl0;
    longint cpl;
    longint last;
    longint stable;
    longint deadline;
    longint more;
    traffic(10, 10);
    wait_masters_idle(40_000);
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) clear_ferr(d);
    cpl0 = die[DIE_A].afe_tx.sb_class_pkts[0][SB_REGCPL];
    for (int i = 0; i < NUM_RD; i++) begin
      logic [63:0] fields;
      fields = '0;
      fields[55:40] = REG_VERSION;  // byte address
      fields[31:24] = 8'(unsigned'(i));  // tag
      add_packet(q, header(SB_REGREQ, REG_RD_REQ, 8'h00, fields));
    end
    inject_to_a(q, what);
    // Wait until die A has sent no completion for a while.
    last = -1;
    stable = 0;
    deadline = die[DIE_A].cycles() + PHASE_TIMEOUT;
    while (stable < 2000) begin
      cpl = die[DIE_A].afe_tx.sb_class_pkts[0][SB_REGCPL] - cpl0;
      if (cpl != last) stable = 0;
      else stable += 50;
      last = cpl;
      if (die[DIE_A].cycles() > deadline) fail({what, ": die A's completions did not settle"});
      die[DIE_A].wait_lclk(50);
    end
    expect_overflow(SB_REGREQ, what, more);
    info($sformatf(
         "%s: %0d REG_RD_REQ injected, die A sent %0d completions, %0d overflow reports",
         what,
         NUM_RD,
         cpl,
         more + 1
         ), 0);
    if (cpl + more + 1 != longint'(NUM_RD)) begin
      fail($sformatf(
           "die A: %s: %0d completions and %0d overflow reports for %0d requests",
           what,
           cpl,
           more + 1,
           NUM_RD
           ));
    end
    if (cpl < longint'(SB_RXQ_DEPTH)) begin
      fail($sformatf("die A: %s: only %0d requests answered", what, cpl));
    end
    expect_no_ferr(DIE_B, {what, ": completions of tags die B never sent"});
    // Die B's own bytes held back by the burst drain in the idle run after it (one byte per
    // sideband byte time): wait for it before the remote accesses.
    die[DIE_A].wait_lclk(q.size() * 5 + 2000);
    expect_remote(DIE_B, 1'b0, REG_VERSION, '0, MBOX_OK, VERSION_VALUE, 1'b1);
    expect_remote(DIE_A, 1'b0, REG_VERSION, '0, MBOX_OK, VERSION_VALUE, 1'b1);
    traffic(20, 20);
  endtask

  virtual task body();
    traffic(20, 20);
    if (overflow_class == SB_LINKMGMT) wake_overflow();
    else if (overflow_class == SB_REGREQ) regreq_overflow();
    else fail($sformatf("OVERFLOW_CLASS %0d: only 1 (LINKMGMT) and 2 (REGREQ)", overflow_class));
    expect_no_link_down("sideband receive queue overflowed");
  endtask

endclass
