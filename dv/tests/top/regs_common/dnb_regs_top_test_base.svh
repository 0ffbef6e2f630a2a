// dnb_regs_top_test_base: base class of the top-level register, power-management and remote
// register access tests. It is a traffic test (dnb_traffic_test_base: both dies' AXI4 manager and
// memory agents, the reference model and the scoreboard check every write across every state
// change), with moderate random AXI4 write traffic (writes(), traffic()), and helpers built on
// the register map of chapter "Register map": register addresses and fields typed in from that
// chapter (not taken from the design's packages), PM control (LINK_CTRL.PM_REQ), waits for an
// LSM state seen in LINK_STATUS, interrupt status checks, the link counters and the mailbox
// (remote_access(): one access by the sequence of section "Remote register access mailbox").
// Bring-up runs the shipped C driver through DPI-C (dnb_sw_host: dnb_link_bring_up on both dies
// at once, test-length timers, LINK_UP, LINK_DOWN and TRAIN_ERROR enabled), unless a test clears
// sw_bring_up; the driver's return code must be DNB_OK.
virtual class dnb_regs_top_test_base extends dnb_traffic_test_base;

  // Register map (chapter "Register map")
  localparam reg_addr_t R_CAP_ADAPTER = 16'h0008;
  localparam reg_addr_t R_CAP_PROTOCOL = 16'h000C;
  localparam reg_addr_t R_CAP_USER = 16'h0010;
  localparam reg_addr_t R_CAP_TAGS = 16'h0014;
  localparam reg_addr_t R_CAP_BUFFERS = 16'h0018;
  localparam reg_addr_t R_CRC_ERR_THRESHOLD = 16'h0050;
  localparam reg_addr_t R_TMR_ACK_INTERVAL = 16'h0140;
  localparam reg_addr_t R_TMR_REMOTE_TIMEOUT = 16'h0180;
  localparam reg_addr_t R_PARTNER_CAP_PHY = 16'h0320;
  localparam reg_addr_t R_LANE_SEL = 16'h0480;
  localparam reg_addr_t R_LANE_ERR = 16'h0484;
  localparam reg_addr_t R_FERR_MORE_COUNT = 16'h0518;
  localparam reg_addr_t R_IRQ_SET = 16'h0608;
  localparam reg_addr_t R_MBOX_ADDR = 16'h0700;
  localparam reg_addr_t R_MBOX_WDATA = 16'h0704;
  localparam reg_addr_t R_MBOX_CMD = 16'h0708;
  localparam reg_addr_t R_MBOX_STATUS = 16'h070C;
  localparam reg_addr_t R_MBOX_RDATA = 16'h0710;
  // LINK_CTRL.PM_REQ and LINK_STATUS.LSM_STATE encodings
  localparam int PM_NONE = 0;
  localparam int PM_L1 = 1;
  localparam int PM_L2 = 2;
  localparam int LSM_L1 = 2;
  localparam int LSM_L2 = 3;
  localparam int LSM_RETRAIN = 4;
  localparam int LTSM_L1 = 15;
  localparam int LTSM_L2 = 16;
  // Interrupt causes
  localparam int IRQ_CRC_THRESHOLD = 4;
  localparam int IRQ_REMOTE_DONE = 6;
  localparam int IRQ_REMOTE_ERROR = 7;
  localparam int IRQ_PM_ENTRY = 8;
  localparam int IRQ_PM_EXIT = 9;
  localparam int IRQ_FIRST_ERROR = 10;
  // Link counters (index i at 0x400 + 4 * i)
  localparam int CNT_FLIT_TX = 0;
  localparam int CNT_FLIT_RX = 1;
  localparam int CNT_CRC_ERR = 2;
  localparam int CNT_NAK_TX = 3;
  localparam int CNT_NAK_RX = 4;
  localparam int CNT_REPLAY = 5;
  localparam int CNT_SB_STALE = 9;
  localparam int CNT_RETRAIN = 13;
  localparam int CNT_PM_ABORT = 17;
  localparam int CNT_PM_RESEND = 18;
  localparam int CNT_PARTNER_RESET = 20;
  localparam int NUM_COUNTERS = 25;
  // MBOX_STATUS fields and ERR_CODE values
  localparam int MBOX_BUSY = 0;
  localparam int MBOX_DONE = 1;
  localparam int MBOX_ERROR = 2;
  localparam int MBOX_ERR_CODE_LSB = 4;
  localparam int MBOX_OK = 0;
  localparam int MBOX_TIMEOUT = 1;
  localparam int MBOX_REMOTE_ERROR = 2;
  localparam int MBOX_NO_SIDEBAND = 3;
  // Front-end power of a module (afe_mb_power, chapter "Front-end ports")
  localparam int MB_OFF = 0;
  localparam int MB_STANDBY = 1;
  localparam int MB_ON = 2;

  bit sw_bring_up = 1'b1;
  int irq_enable_mask = (1 << IRQ_LINK_UP) | (1 << IRQ_LINK_DOWN) | (1 << IRQ_TRAIN_ERROR);
  dnb_sw_host sw[NUM_DIES];
  int pm_ctrl[NUM_DIES] = '{default: PM_NONE};
  int writes_sent[NUM_DIES] = '{default: 0};
  longint beats_sent[NUM_DIES] = '{default: 0};

  virtual task configure();
    super.configure();
    foreach (die[d]) sw[d] = new(die[d]);
    foreach (die[d]) begin
      mst[d].max_wr_outstanding = 16;
      mst[d].aw_gap_pct = 20;
      mst[d].aw_gap_max = 6;
      mst[d].w_gap_pct = 10;
      mst[d].w_gap_max = 4;
      mst[d].w_lead_pct = 50;
      mst[d].bready_pct = 80;
      mem[d].awready_pct = 80;
      mem[d].wready_pct = 80;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 30;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 2;
      mem[d].decerr_pct = 1;
    end
  endtask

  virtual task bring_up();
    int pending;
    if (!sw_bring_up) begin
      super.bring_up();
      return;
    end
    pending = NUM_DIES;
    foreach (die[i]) begin
      automatic int d = i;
      fork
        begin
          die[d].wait_reset_done();
          sw[d].call(dnb_sw_host::SW_BRING_UP, irq_enable_mask, 0);
          up_cycle[d] = die[DIE_A].cycles();
          if (sw[d].result(0) != dnb_sw_host::DNB_OK) begin
            dump_status(die[d]);
            fail($sformatf("die %s: dnb_link_bring_up returned %0d", die[d].name, sw[d].result(0)));
          end
          pending--;
        end
      join_none
    end
    wait (pending == 0);
    info($sformatf(
         "driver bring-up: link up at cycle %0d (A) and %0d (B), %0d register accesses",
         up_cycle[DIE_A],
         up_cycle[DIE_B],
         sw[DIE_A].accesses + sw[DIE_B].accesses
         ), 0);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
  endtask

  // -------------------------------------------------------------------------------------------
  // Traffic
  // -------------------------------------------------------------------------------------------

  // Queue n random writes from die d (INCR and WRAP, 1 to 8 beats).
  function void writes(int d, int n);
    for (int i = 0; i < n; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * 64'(unsigned'(d + 1)), 64'h4_0000, 8,
                        dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30, ($urandom_range(1, 0
                        ) == 0) ? 7 : -1, 25);
      mst[d].put(t);
      writes_sent[d]++;
      beats_sent[d] += longint'(t.len) + 1;
    end
  endfunction

  // Writes in both directions, then wait until every one has its response.
  task traffic(int n_a, int n_b);
    writes(DIE_A, n_a);
    writes(DIE_B, n_b);
    wait_masters_idle(longint'(n_a + n_b) * 400 + 20_000);
  endtask

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------

  function reg_data_t link_ctrl_value(int d);
    return (32'(1'b1) << LINK_CTRL_TEST_TIMERS) | (32'(1'b1) << LINK_CTRL_LINK_EN) |
        (32'(unsigned'(pm_ctrl[d])) << LINK_CTRL_PM_REQ_LSB);
  endfunction

  task set_pm_req(int d, int state);
    pm_ctrl[d] = state;
    die[d].apb.write(REG_LINK_CTRL, link_ctrl_value(d));
    info($sformatf("die %s: LINK_CTRL.PM_REQ = %0d", die[d].name, state), 0);
  endtask

  task read_lsm(int d, output int lsm, output int ltsm, output bit up);
    reg_data_t s;
    die[d].apb.read(REG_LINK_STATUS, s);
    lsm  = int'(s[LINK_STATUS_LSM_LSB+:3]);
    ltsm = int'(s[LINK_STATUS_LTSM_LSB+:5]);
    up   = s[LINK_STATUS_LINK_UP];
  endtask

  // Poll LINK_STATUS of die d until LSM_STATE is lsm; fail after max_cycles (die A lclk).
  task wait_lsm(int d, int lsm, longint max_cycles, string what);
    longint deadline;
    int cur;
    int ltsm;
    bit up;
    deadline = die[DIE_A].cycles() + max_cycles;
    forever begin
      read_lsm(d, cur, ltsm, up);
      if (cur == lsm) break;
      if (die[DIE_A].cycles() > deadline) begin
        dump_status(die[d]);
        fail($sformatf(
             "die %s: %s: LSM state %0d (LTSM %0d) after %0d cycles, expected %0d",
             die[d].name,
             what,
             cur,
             ltsm,
             max_cycles,
             lsm
             ));
      end
      die[DIE_A].wait_lclk(20);
    end
    info($sformatf(
         "die %s: %s: LSM state %0d at cycle %0d", die[d].name, what, lsm, die[DIE_A].cycles()), 0);
  endtask

  // LINK_STATUS fields of a die in the power state pm (PM_L1 or PM_L2): link up, LSM and LTSM in
  // the state (the LSM reports L1 or L2 also while it wakes, the LTSM does not).
  function bit in_pm_state(int pm, int lsm, int ltsm, bit up);
    return up && lsm == ((pm == PM_L2) ? LSM_L2 : LSM_L1) &&
        ltsm == ((pm == PM_L2) ? LTSM_L2 : LTSM_L1);
  endfunction

  // Poll both dies until LINK_STATUS shows the power state pm (PM_L1 or PM_L2) in the LSM and
  // the LTSM, with the link up: the LSM reports L1 or L2 also while it wakes (L1.WAKE, L2.WAKE),
  // the LTSM only while the mainband is in the power state. Fails after max_cycles.
  task wait_both_pm(int pm, longint max_cycles, string what);
    longint deadline;
    int lsm;
    int ltsm;
    bit up;
    deadline = die[DIE_A].cycles() + max_cycles;
    foreach (die[d]) begin
      forever begin
        read_lsm(d, lsm, ltsm, up);
        if (in_pm_state(pm, lsm, ltsm, up)) break;
        if (die[DIE_A].cycles() > deadline) begin
          dump_status(die[d]);
          fail($sformatf(
               "die %s: %s: LINK_UP %0b, LSM %0d, LTSM %0d after %0d cycles",
               die[d].name,
               what,
               up,
               lsm,
               ltsm,
               max_cycles
               ));
        end
        die[DIE_A].wait_lclk(20);
      end
    end
    info($sformatf("%s: both dies in the power state at cycle %0d", what, die[DIE_A].cycles()), 0);
  endtask

  task wait_both_lsm(int lsm, longint max_cycles, string what);
    wait_lsm(DIE_A, lsm, max_cycles, what);
    wait_lsm(DIE_B, lsm, max_cycles, what);
  endtask

  // Read IRQ_STATUS bit b of die d, fail unless it is exp, then clear it.
  task expect_irq(int d, int b, bit exp, string what);
    reg_data_t s;
    die[d].apb.read(REG_IRQ_STATUS, s);
    if (s[b] !== exp) begin
      foreach (die[x]) dump_status(die[x]);
      fail($sformatf(
           "die %s: IRQ_STATUS bit %0d (%s) = %0b, expected %0b", die[d].name, b, what, s[b], exp));
    end
    die[d].apb.write(REG_IRQ_STATUS, 32'(1'b1) << b);
  endtask

  // The transmit power of every module of die d (afe_mb_power, seen by the channel model).
  function void expect_power(int d, int exp, string what);
    for (int m = 0; m < die[d].cfg.num_modules; m++) begin
      if (int'(die[d].afe_tx.mb_power[m]) != exp) begin
        fail($sformatf(
             "die %s: %s: module %0d power %0d, expected %0d",
             die[d].name,
             what,
             m,
             die[d].afe_tx.mb_power[m],
             exp
             ));
      end
    end
  endfunction

  task read_counter(int d, int i, output longint v);
    reg_data_t x;
    die[d].apb.read(REG_CNT_BASE + reg_addr_t'(4 * i), x);
    v = longint'(x);
  endtask

  // The link must have stayed up (no LINK_DOWN interrupt since it was last cleared).
  task expect_no_link_down(string what);
    foreach (die[d]) begin
      reg_data_t s;
      die[d].apb.read(REG_IRQ_STATUS, s);
      if (s[IRQ_LINK_DOWN]) fail($sformatf("die %s: link went down (%s)", die[d].name, what));
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Mailbox
  // -------------------------------------------------------------------------------------------

  // One remote access from die d: wait for BUSY = 0, write MBOX_ADDR (strobes all set) and
  // MBOX_WDATA, write MBOX_CMD, poll until BUSY falls (at most max_cycles). Returns ERR_CODE and
  // MBOX_RDATA, and checks DONE, ERROR and BUSY as the section specifies.
  task remote_access(int d, bit write, reg_addr_t addr, reg_data_t wdata, output int err_code,
                     output reg_data_t rdata, input longint max_cycles = 40_000);
    reg_data_t s;
    longint deadline;
    die[d].apb.read(R_MBOX_STATUS, s);
    if (s[MBOX_BUSY]) fail($sformatf("die %s: mailbox busy before an access", die[d].name));
    die[d].apb.write(R_MBOX_ADDR, (32'hF << 16) | 32'(addr));
    if (write) die[d].apb.write(R_MBOX_WDATA, wdata);
    die[d].apb.write(R_MBOX_CMD, write ? 32'h2 : 32'h1);
    deadline = die[DIE_A].cycles() + max_cycles;
    forever begin
      die[d].apb.read(R_MBOX_STATUS, s);
      if (!s[MBOX_BUSY]) break;
      if (die[DIE_A].cycles() > deadline) begin
        fail($sformatf(
             "die %s: mailbox access to 0x%03h still busy after %0d cycles",
             die[d].name,
             addr,
             max_cycles
             ));
      end
      die[DIE_A].wait_lclk(16);
    end
    err_code = int'(s[MBOX_ERR_CODE_LSB+:2]);
    if (!s[MBOX_DONE]) fail($sformatf("die %s: MBOX_STATUS.DONE not set", die[d].name));
    if (s[MBOX_ERROR] != (err_code != MBOX_OK)) begin
      fail($sformatf(
           "die %s: MBOX_STATUS.ERROR %0b with ERR_CODE %0d", die[d].name, s[MBOX_ERROR], err_code
           ));
    end
    die[d].apb.read(R_MBOX_RDATA, rdata);
    // Clear DONE and ERROR for the next access.
    die[d].apb.write(R_MBOX_STATUS, 32'h6);
    info($sformatf(
         "die %s: remote %s 0x%03h: ERR_CODE %0d, RDATA 0x%08h",
         die[d].name,
         write ? "write" : "read",
         addr,
         err_code,
         rdata
         ), 1);
  endtask

  // A remote access that must end with ERR_CODE exp (and, for a successful read, data rexp).
  task expect_remote(int d, bit write, reg_addr_t addr, reg_data_t wdata, int exp,
                     reg_data_t rexp = '0, bit check_data = 1'b0);
    int err_code;
    reg_data_t rdata;
    remote_access(d, write, addr, wdata, err_code, rdata);
    if (err_code != exp) begin
      fail($sformatf(
           "die %s: remote %s of 0x%03h: ERR_CODE %0d, expected %0d",
           die[d].name,
           write ? "write" : "read",
           addr,
           err_code,
           exp
           ));
    end
    if (check_data && rdata !== rexp) begin
      fail($sformatf(
           "die %s: remote read of 0x%03h: 0x%08h, expected 0x%08h", die[d].name, addr, rdata, rexp
           ));
    end
  endtask

endclass
