// regs_reset: the status, capture and read-only registers of both dies read their reset values
// (column "Reset" of chapter "Register map", typed in here) after a reset, whatever the state
// before it. Two resets: the power-up reset, from the random initial state of every flop
// (+verilator+rand+reset+2 with the seed), read before any training; then, after the pair has
// trained to ACTIVE (so that the partner records, negotiated values and counters hold values of
// a training), every reset of both dies at once, read before LINK_EN is set again. Checked per
// die: LINK_STATUS, LINK_PARAMS (FORMAT 3, none), TRAIN_STATUS, LANE_REPAIR, REPAIR_MAP_M<m>
// (PSLVERR for the modules the configuration lacks), PARTNER_CAP_PHY, PARTNER_LINK,
// PARTNER_POOLS0/1, TIME_HI 0 and TIME_LO no more than the link-clock cycles since the release,
// the 32 counter words, LANE_ERR of every physical lane, the FERR_* capture, IRQ_STATUS,
// IRQ_ENABLE, IRQ_PENDING and the irq pin, MBOX_ADDR (STRB 0xF), MBOX_WDATA, MBOX_STATUS,
// MBOX_RDATA, FEC_CTRL, FEC_STATUS (FEC_CAPABLE of the configuration), FEC_THRESHOLD,
// MARGIN_STATUS, MARGIN_RES, HEALTH_STATUS, FAILOVER_STATUS (ACTIVE_MASK every module,
// NEG_MASK module 0, FAILED_MASK 0) and FAILOVER_REASON. Every mismatch is printed with its value
// before the test fails. Any configuration: regs_reset (RF-control) and regs_reset_m2x16 (two
// modules, so that NEG_MASK has a bit that only the negotiation sets).
class dnb_regs_reset_test extends dnb_test_base;

  // Register map (chapter "Register map")
  localparam reg_addr_t R_PARTNER_CAP_PHY = 16'h0320;
  localparam reg_addr_t R_PARTNER_LINK = 16'h0324;
  localparam reg_addr_t R_PARTNER_POOLS0 = 16'h0328;
  localparam reg_addr_t R_PARTNER_POOLS1 = 16'h032C;
  localparam reg_addr_t R_LANE_SEL = 16'h0480;
  localparam reg_addr_t R_LANE_ERR = 16'h0484;
  localparam reg_addr_t R_FERR_TIME_LO = 16'h0508;
  localparam reg_addr_t R_FERR_TIME_HI = 16'h050C;
  localparam reg_addr_t R_FERR_MORE_COUNT = 16'h0518;
  localparam reg_addr_t R_MBOX_ADDR = 16'h0700;
  localparam reg_addr_t R_MBOX_WDATA = 16'h0704;
  localparam reg_addr_t R_MBOX_STATUS = 16'h070C;
  localparam reg_addr_t R_MBOX_RDATA = 16'h0710;
  localparam reg_addr_t R_FEC_CTRL = 16'h0800;
  localparam reg_addr_t R_FEC_STATUS = 16'h0804;
  localparam reg_addr_t R_FEC_THRESHOLD = 16'h0808;
  localparam reg_addr_t R_MARGIN_STATUS = 16'h091C;
  localparam reg_addr_t R_MARGIN_RES = 16'h0924;
  localparam reg_addr_t R_HEALTH_STATUS = 16'h0940;
  localparam reg_addr_t R_FAILOVER_STATUS = 16'h0A00;
  localparam reg_addr_t R_FAILOVER_REASON = 16'h0A04;
  localparam int NUM_COUNTER_WORDS = 32;
  localparam int MODULE_SLOTS = 4;
  // Reset values that are not 0
  localparam reg_data_t LINK_PARAMS_RESET = 32'h0000_0030;  // FORMAT [5:4] = 3 (none)
  localparam reg_data_t MBOX_ADDR_RESET = 32'h000F_0000;  // STRB [19:16] = 0xF
  localparam int FEC_CAPABLE_BIT = 1;
  localparam logic [2:0] FORMATS_F256 = 3'b100;  // CAP_ADAPTER.FORMATS: bit 0 Raw, 1 F68, 2 F256
  localparam int FAILOVER_ACTIVE_LSB = 0;
  localparam int FAILOVER_NEG_LSB = 8;
  localparam int LANE_SEL_MODULE_LSB = 8;
  // Link-clock cycles the pair runs in ACTIVE before the second reset
  localparam int ACTIVE_CYCLES = 500;
  localparam int RESET_HOLD_NS = 400;  // at least 4 cycles of the slowest clock (10 ns)

  int mismatches = 0;

  function new();
    skip_bring_up = 1'b1;
  endfunction

  virtual function string name();
    return "regs_reset";
  endfunction

  task expect_word(dnb_die d, string when, reg_addr_t addr, reg_data_t exp, string what);
    reg_data_t v;
    d.apb.read(addr, v);
    if (v !== exp) begin
      mismatches++;
      $display("die %s, %s: %s (0x%03h) = 0x%08h, reset value 0x%08h", d.name, when, what, addr, v,
               exp);
    end
  endtask

  // Every register of the list against its reset value; since: the link-clock cycle of the
  // die's reset release (TIME may have counted since).
  task check_reset_values(dnb_die d, string when, longint since);
    reg_data_t v;
    reg_data_t fec_status;
    reg_data_t failover_status;
    longint elapsed;
    int errs;
    errs = mismatches;
    expect_word(d, when, REG_LINK_STATUS, '0, "LINK_STATUS");
    expect_word(d, when, REG_LINK_PARAMS, LINK_PARAMS_RESET, "LINK_PARAMS");
    expect_word(d, when, REG_TRAIN_STATUS, '0, "TRAIN_STATUS");
    expect_word(d, when, REG_LANE_REPAIR, '0, "LANE_REPAIR");
    // REPAIR_MAP_M<m>: unmapped (PSLVERR) for the modules the configuration lacks
    for (int m = 0; m < MODULE_SLOTS; m++) begin
      if (m < d.cfg.num_modules) begin
        expect_word(d, when, REG_REPAIR_MAP_M0 + reg_addr_t'(4 * m), '0, $sformatf(
                    "REPAIR_MAP_M%0d", m));
      end else begin
        d.apb.read(REG_REPAIR_MAP_M0 + reg_addr_t'(4 * m), v, 1'b1);
      end
    end
    expect_word(d, when, R_PARTNER_CAP_PHY, '0, "PARTNER_CAP_PHY");
    expect_word(d, when, R_PARTNER_LINK, '0, "PARTNER_LINK");
    expect_word(d, when, R_PARTNER_POOLS0, '0, "PARTNER_POOLS0");
    expect_word(d, when, R_PARTNER_POOLS1, '0, "PARTNER_POOLS1");
    // TIME counts from 0 at the release of the lclk reset.
    expect_word(d, when, REG_TIME_HI, '0, "TIME_HI");
    d.apb.read(REG_TIME_LO, v);
    elapsed = d.cycles() - since;
    if (longint'(v) > elapsed) begin
      mismatches++;
      $display("die %s, %s: TIME_LO = %0d, more than the %0d link-clock cycles since the reset",
               d.name, when, v, elapsed);
    end
    // Link counters (reserved words read 0 too)
    for (int i = 0; i < NUM_COUNTER_WORDS; i++) begin
      expect_word(d, when, REG_CNT_BASE + reg_addr_t'(4 * i), '0, $sformatf("counter %0d", i));
    end
    // Per-lane error counters: the reset selection, then every physical lane of every module
    expect_word(d, when, R_LANE_SEL, '0, "LANE_SEL");
    expect_word(d, when, R_LANE_ERR, '0, "LANE_ERR (lane 0 of module 0)");
    for (int m = 0; m < d.cfg.num_modules; m++) begin
      for (int x = 0; x < d.cfg.lanes + d.cfg.spares; x++) begin
        d.apb.write(R_LANE_SEL, reg_data_t'((m << LANE_SEL_MODULE_LSB) | x));
        expect_word(d, when, R_LANE_ERR, '0, $sformatf("LANE_ERR (lane %0d of module %0d)", x, m));
      end
    end
    d.apb.write(R_LANE_SEL, '0);
    // First-error capture
    expect_word(d, when, REG_FERR_STATUS, '0, "FERR_STATUS");
    expect_word(d, when, REG_FERR_CODE, '0, "FERR_CODE");
    expect_word(d, when, R_FERR_TIME_LO, '0, "FERR_TIME_LO");
    expect_word(d, when, R_FERR_TIME_HI, '0, "FERR_TIME_HI");
    expect_word(d, when, REG_FERR_CONTEXT, '0, "FERR_CONTEXT");
    expect_word(d, when, REG_FERR_STATE, '0, "FERR_STATE");
    expect_word(d, when, R_FERR_MORE_COUNT, '0, "FERR_MORE_COUNT");
    // Interrupts
    expect_word(d, when, REG_IRQ_STATUS, '0, "IRQ_STATUS");
    expect_word(d, when, REG_IRQ_ENABLE, '0, "IRQ_ENABLE");
    expect_word(d, when, REG_IRQ_PENDING, '0, "IRQ_PENDING");
    if (d.apb_vif.irq !== 1'b0) begin
      mismatches++;
      $display("die %s, %s: irq = %b, expected 0", d.name, when, d.apb_vif.irq);
    end
    // Mailbox
    expect_word(d, when, R_MBOX_ADDR, MBOX_ADDR_RESET, "MBOX_ADDR");
    expect_word(d, when, R_MBOX_WDATA, '0, "MBOX_WDATA");
    expect_word(d, when, R_MBOX_STATUS, '0, "MBOX_STATUS");
    expect_word(d, when, R_MBOX_RDATA, '0, "MBOX_RDATA");
    // FEC region: FEC_CAPABLE is 1 when the configuration has F256 (Baseband-DFE 1, RF-control 0)
    fec_status = '0;
    fec_status[FEC_CAPABLE_BIT] = (d.cfg.formats & FORMATS_F256) != 0;
    expect_word(d, when, R_FEC_CTRL, '0, "FEC_CTRL");
    expect_word(d, when, R_FEC_STATUS, fec_status, "FEC_STATUS");
    expect_word(d, when, R_FEC_THRESHOLD, '0, "FEC_THRESHOLD");
    // Margin region
    expect_word(d, when, R_MARGIN_STATUS, '0, "MARGIN_STATUS");
    expect_word(d, when, R_MARGIN_RES, '0, "MARGIN_RES");
    expect_word(d, when, R_HEALTH_STATUS, '0, "HEALTH_STATUS");
    // Module failover region: in RESET every module of the configuration is in use
    // (ACTIVE_MASK) and the negotiated modules are module 0 alone (NEG_MASK); none failed over.
    failover_status = '0;
    failover_status[FAILOVER_ACTIVE_LSB+:MODULE_SLOTS] = (1 << d.cfg.num_modules) - 1;
    failover_status[FAILOVER_NEG_LSB] = 1'b1;
    expect_word(d, when, R_FAILOVER_STATUS, failover_status, "FAILOVER_STATUS");
    expect_word(d, when, R_FAILOVER_REASON, '0, "FAILOVER_REASON");
    info($sformatf(
         "die %s, %s: %0d registers differ from their reset values", d.name, when, mismatches - errs
         ), 0);
  endtask

  // Assert every reset of both dies at once, release them together after RESET_HOLD_NS.
  task reset_both(output longint released[NUM_DIES]);
    foreach (die[d]) begin
      for (int dom = 0; dom < die[d].clk.NUM_DOMAINS; dom++) die[d].clk.set_reset(dom, 1'b0);
    end
    #(RESET_HOLD_NS * 1000);
    foreach (die[d]) begin
      for (int dom = 0; dom < die[d].clk.NUM_DOMAINS; dom++) die[d].clk.set_reset(dom, 1'b1);
      released[d] = die[d].cycles();
    end
  endtask

  virtual task body();
    longint released[NUM_DIES];
    // 1. Power-up reset from the random initial state, no training
    foreach (die[d]) die[d].wait_reset_done();
    foreach (die[d]) check_reset_values(die[d], "after the power-up reset", 0);
    // 2. Train, run in ACTIVE, reset both dies, read again before LINK_EN is set
    bring_up();
    die[DIE_A].wait_lclk(ACTIVE_CYCLES);
    info($sformatf("reset of both dies at cycle %0d", die[DIE_A].cycles()), 0);
    reset_both(released);
    foreach (die[d]) check_reset_values(die[d], "after a reset in ACTIVE", released[d]);
    if (mismatches != 0)
      fail($sformatf("%0d register reads differ from their reset values", mismatches));
  endtask

endclass
