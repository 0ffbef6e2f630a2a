// regs_top: the registers of two RF-control dies at the top level, expected values from chapter
// "Register map" and from what the test and the channel model did:
//   1. capabilities of both dies (VERSION to CAP_BEATS) against the RF-control column of the
//      capability table; the partner's offer (PARTNER_CAP_PHY) equals the partner's CAP_PHY (no
//      LINK_CFG limits);
//   2. per-flit counters against the traffic: writes from die A with directed word errors
//      injected by the channel toward die B. With the link quiet: flits sent by A = flits
//      received by B + CRC errors at B + the flits B's resynchronisation skipped (at most 9 per
//      error: TG4 and TG2), flits sent by B = flits received by A (clean direction,
//      no CRC error at A); naks sent by B = naks received by A; at least one CRC error, at most
//      two per corrupted word (a word holds parts of at most two 68-byte flits); a replay at A;
//      B received at least the flits the traffic's message units fill;
//   3. first-error capture at B: VALID, code ERR_CRC from the adapter, the link state of the
//      capture, MORE and FERR_MORE_COUNT when more than one error happened; IRQ_STATUS
//      FIRST_ERROR and CRC_THRESHOLD (CRC_ERR_THRESHOLD = 1) set;
//   4. interrupt mask, status and clear on the irq pin (IRQ_SET, IRQ_ENABLE, IRQ_PENDING, W1C);
//   5. control: LINK_CMD.RETRAIN from die A under random bit errors on one lane toward die B
//      (TRAIN_CFG.LANE_ERR_LIMIT of B at its maximum, so the lane passes): both dies count one
//      retrain (CNT_RETRAIN, IRQ_STATUS.RETRAIN), the link stays up, and B's per-lane error
//      counter of that physical lane holds at least one and at most three error words per bit
//      error that the channel model injected after the end of the lane's last ALIGN pattern
//      (the PRBS compare of MBTRAIN.DATATRAIN follows it; x^23 + x^18 + 1 spreads one bit error
//      over at most three words), while every other lane reads 0. The random errors alone may
//      miss the compare window (4 % of about 64 words leaves none in 7 % of the runs), so the
//      channel also flips one bit of the AFTER_ALIGN_WORD-th word after every ALIGN pattern
//      (err_after_align), inside the window. Traffic before and after; the scoreboard checks
//      every write. The errors spare the lane's ALIGN marker words (err_keep_marker): the limit
//      covers only the error words of the PRBS compare, while chapter "Logical PHY" fails a lane
//      in the ALIGN part of MBTRAIN.DATATRAIN whatever the limit: "the lane is bit-locked at
//      offset o when the aligned word at o is ALIGN_MARK followed by ALIGN_SPACE, and the same
//      holds at the same offset again ALIGN_PERIOD (64) words later", and "Lanes not bit-locked
//      or without a position-1 word in the window are reported in cmp_lane_fail". With 4 %
//      errors on the markers too the lane can miss its lock within ALIGN_HUNT_STROBES and is
//      then rightly repaired (chapter "Link training state machine", MBTRAIN.DATATRAIN: "Failing
//      lanes are added to F[m]"), which is not what this step checks.
class dnb_regs_top_test extends dnb_regs_top_test_base;

  localparam reg_data_t ERR_CRC = 32'h10;
  localparam int ERR_LANE = 5;  // data lane of module 0 that gets the random errors
  localparam int WORD_ERRORS = 4;
  // Word of the lane after the end of ALIGN with a directed bit error: past the two strobes and
  // the PRBS_SETTLE_WORDS before the compare counts, well before its end.
  localparam int AFTER_ALIGN_WORD = 16;
  localparam int ERR_WORDS_PER_BIT = 3;
  localparam int UNIT_BYTES = 8;
  localparam int F68_PAYLOAD_UNITS = 8;
  localparam int RESYNC_UNCOUNTED = 9;
  localparam reg_addr_t R_CAP_POOLS0 = 16'h001C;
  localparam reg_addr_t R_CAP_POOLS1 = 16'h0020;
  localparam reg_addr_t R_CAP_BEATS = 16'h0024;

  virtual function string name();
    return "regs_top";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg != dnb_pkg::CFG_RF_CONTROL ||
        die[DIE_B].cfg != dnb_pkg::CFG_RF_CONTROL) begin
      fail("this test needs two RF-control dies");
    end
    super.configure();
  endtask

  task expect_reg(int d, reg_addr_t addr, reg_data_t exp, string what);
    reg_data_t v;
    die[d].apb.read(addr, v);
    if (v !== exp) begin
      fail($sformatf(
           "die %s: %s (0x%03h) = 0x%08h, expected 0x%08h", die[d].name, what, addr, v, exp));
    end
  endtask

  // RF-control column of the capability table
  task capabilities(int d);
    expect_reg(d, REG_VERSION, 32'hD2DB_0100, "VERSION");
    expect_reg(d, REG_CAP_PHY,
               (32'd1 << 0) | (32'd16 << 4) | (32'd2 << 12) | (32'd16 << 16) | (32'd1 << 24),
               "CAP_PHY");
    expect_reg(d, R_CAP_ADAPTER, 32'h3 | (32'd64 << 4) | (32'd32 << 16), "CAP_ADAPTER");
    expect_reg(d, R_CAP_PROTOCOL, 32'd256 | (32'd64 << 16) | (32'd8 << 24), "CAP_PROTOCOL");
    expect_reg(d, R_CAP_USER, 32'd16 | (32'd8 << 8) | (32'd8 << 16) | (32'd32 << 24), "CAP_USER");
    expect_reg(d, R_CAP_TAGS, 32'd8 | (32'd8 << 16), "CAP_TAGS");
    expect_reg(d, R_CAP_BUFFERS, 32'd16 | (32'd8 << 8) | (32'd8 << 16) | (32'd8 << 24),
               "CAP_BUFFERS");
    expect_reg(d, R_CAP_POOLS0, 32'd8 | (32'd32 << 8) | (32'd8 << 16) | (32'd8 << 24),
               "CAP_POOLS0");
    expect_reg(d, R_CAP_POOLS1, 32'd32 | (32'd32 << 8), "CAP_POOLS1");
    expect_reg(d, R_CAP_BEATS, 32'd64 | (32'd64 << 16), "CAP_BEATS");
  endtask

  task read_counters(int d, output longint c[NUM_COUNTERS]);
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(d, i, c[i]);
  endtask

  task flit_counters();
    longint ca[NUM_COUNTERS];
    longint cb[NUM_COUNTERS];
    longint msg_units;
    longint lost;
    int words0;
    int injected;
    reg_data_t v;
    // The counters of the two dies are cleared one after the other: the link must be quiet then
    // (the acks and credit returns of the earlier traffic sent), or a flit sent between the two
    // clears is counted on one side only.
    die[DIE_A].wait_lclk(3000);
    foreach (die[d]) die[d].apb.write(REG_CNT_CTRL, 32'h1);
    foreach (die[d]) begin
      die[d].apb.write(REG_FERR_STATUS, 32'h3);
      die[d].apb.write(REG_IRQ_STATUS, 32'hFFF);
    end
    die[DIE_B].apb.write(R_CRC_ERR_THRESHOLD, 32'd1);
    words0 = die[DIE_A].afe_tx.word_errors;
    msg_units = 0;
    for (int i = 0; i < 60; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_write(die[DIE_A].cfg, 64'h0000_0040_0000_0000, 64'h4_0000, 8,
                        dnb_axi_txn::ALLOW_INCR, 0, -1, 0);
      mst[DIE_A].put(t);
      // AW (2 units) and per beat a header unit and the data units (strobe units not counted)
      msg_units += 2 +
          (longint'(t.len) + 1) * longint'(1 + die[DIE_A].cfg.axi_data_w / (8 * UNIT_BYTES));
    end
    // Directed word errors on one data lane while the writes flow
    die[DIE_A].wait_lclk(300);
    for (int k = 0; k < WORD_ERRORS; k++) begin
      if (!die[DIE_A].afe_tx.add_word_error(
              die[DIE_A].afe_rx.data_lane(
                  0, 0
              ),
              die[DIE_A].afe_tx.tx_words + longint'(40 + 150 * k),
              16'h0101
          )) begin
        fail("directed error table full");
      end
    end
    wait_masters_idle(60 * 400 + 20_000);
    die[DIE_A].wait_lclk(3000);
    injected = die[DIE_A].afe_tx.word_errors - words0;
    read_counters(DIE_A, ca);
    read_counters(DIE_B, cb);
    info($sformatf(
         "A: flit_tx %0d flit_rx %0d crc %0d nak_tx %0d nak_rx %0d replay %0d",
         ca[0],
         ca[1],
         ca[2],
         ca[3],
         ca[4],
         ca[5]
         ), 0);
    info($sformatf(
         "B: flit_tx %0d flit_rx %0d crc %0d nak_tx %0d nak_rx %0d replay %0d",
         cb[0],
         cb[1],
         cb[2],
         cb[3],
         cb[4],
         cb[5]
         ), 0);
    info($sformatf(
         "%0d word errors injected toward B, %0d message units sent by A", injected, msg_units), 0);
    if (injected != WORD_ERRORS) fail($sformatf("%0d word errors applied", injected));
    // After an F68 flit error the receiver resynchronises (TG4): it discards bytes up to the
    // next multiple of G (32 bytes between two RF-control dies) until a candidate flit checks,
    // and counts none of the flits in them. A flit starts at a multiple of 32 bytes once every
    // 8 flits (68 = 2 * 32 + 4), and the replay begins with a PDS (TG2): at most
    // RESYNC_UNCOUNTED flits per error go uncounted.
    lost = ca[CNT_FLIT_TX] - cb[CNT_FLIT_RX] - cb[CNT_CRC_ERR];
    info($sformatf("%0d flits sent by A counted neither received nor in error by B", lost), 0);
    if (lost < 0 || lost > RESYNC_UNCOUNTED * cb[CNT_CRC_ERR]) begin
      fail($sformatf(
           "flits sent by A (%0d) against B's received (%0d) and CRC errors (%0d)",
           ca[CNT_FLIT_TX],
           cb[CNT_FLIT_RX],
           cb[CNT_CRC_ERR]
           ));
    end
    if (cb[CNT_FLIT_TX] != ca[CNT_FLIT_RX] || ca[CNT_CRC_ERR] != 0) begin
      fail("flits sent by B differ from flits received by A, or A counted CRC errors");
    end
    if (cb[CNT_CRC_ERR] < 1 || cb[CNT_CRC_ERR] > 2 * injected) begin
      fail($sformatf("B counted %0d CRC errors for %0d corrupted words", cb[CNT_CRC_ERR], injected
           ));
    end
    if (cb[CNT_NAK_TX] != ca[CNT_NAK_RX] || ca[CNT_NAK_RX] < 1 || ca[CNT_REPLAY] < 1) begin
      fail("naks sent by B, naks received by A and A's replays disagree");
    end
    if (cb[CNT_FLIT_RX] < (msg_units + F68_PAYLOAD_UNITS - 1) / F68_PAYLOAD_UNITS) begin
      fail($sformatf(
           "B received %0d flits, fewer than the %0d units of the traffic fill",
           cb[CNT_FLIT_RX],
           msg_units
           ));
    end
    // First-error capture at B
    die[DIE_B].apb.read(REG_FERR_STATUS, v);
    if (!v[0] || (v[1] != (cb[CNT_CRC_ERR] > 1) && cb[CNT_CRC_ERR] > 1)) begin
      fail($sformatf("die B: FERR_STATUS 0x%08h with %0d CRC errors", v, cb[CNT_CRC_ERR]));
    end
    expect_reg(DIE_B, REG_FERR_CODE, ERR_CRC, "FERR_CODE (ERR_CRC from the adapter)");
    die[DIE_B].apb.read(REG_FERR_STATE, v);
    if (!v[20] || v[10:8] != 3'(unsigned'(LSM_ACTIVE)) || v[17:16] != 2'(unsigned'(FORMAT_F68)) ||
        v[13:12] != 2'(unsigned'(RATE_GT4))) begin
      fail($sformatf("die B: FERR_STATE 0x%08h", v));
    end
    die[DIE_B].apb.read(R_FERR_MORE_COUNT, v);
    if (longint'(v) < cb[CNT_CRC_ERR] - 1) begin
      fail($sformatf("die B: FERR_MORE_COUNT %0d with %0d CRC errors", v, cb[CNT_CRC_ERR]));
    end
    expect_irq(DIE_B, IRQ_FIRST_ERROR, 1'b1, "FIRST_ERROR");
    expect_irq(DIE_B, IRQ_CRC_THRESHOLD, 1'b1, "CRC_THRESHOLD");
    // Re-arm: VALID, MORE and the count clear
    die[DIE_B].apb.write(REG_FERR_STATUS, 32'h1);
    expect_reg(DIE_B, REG_FERR_STATUS, 32'h0, "FERR_STATUS after re-arm");
    expect_reg(DIE_B, R_FERR_MORE_COUNT, 32'h0, "FERR_MORE_COUNT after re-arm");
  endtask

  task wait_irq_pin(int d, bit level, int max_pclk, string what);
    for (int i = 0; i <= max_pclk; i++) begin
      if (die[d].apb_vif.irq === level) return;
      @(posedge die[d].clk.pclk);
    end
    fail($sformatf(
         "die %s: irq not %0b within %0d pclk cycles (%s)", die[d].name, level, max_pclk, what));
  endtask

  task irq_pin(int d);
    reg_data_t en;
    die[d].apb.read(REG_IRQ_ENABLE, en);
    die[d].apb.write(REG_IRQ_ENABLE, 32'h0);
    die[d].apb.write(REG_IRQ_STATUS, 32'hFFF);
    wait_irq_pin(d, 1'b0, 8, "all causes clear");
    die[d].apb.write(R_IRQ_SET, 32'(1) << IRQ_PM_EXIT);
    expect_reg(d, REG_IRQ_PENDING, 32'h0, "IRQ_PENDING with the cause masked");
    repeat (10) @(posedge die[d].clk.pclk);
    if (die[d].apb_vif.irq !== 1'b0) fail($sformatf("die %s: irq high while masked", die[d].name));
    die[d].apb.write(REG_IRQ_ENABLE, 32'(1) << IRQ_PM_EXIT);
    wait_irq_pin(d, 1'b1, 8, "cause enabled");
    expect_reg(d, REG_IRQ_PENDING, 32'(1) << IRQ_PM_EXIT, "IRQ_PENDING");
    die[d].apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_PM_EXIT);
    // It falls within 3 pclk cycles after the clearing write completes.
    wait_irq_pin(d, 1'b0, 3, "cause cleared");
    die[d].apb.write(REG_IRQ_ENABLE, en);
  endtask

  task retrain_lane_errors();
    longint ra[NUM_DIES];
    longint rb;
    int errs0;
    int injected;
    int in_prbs;
    int ends0;
    int lane;
    reg_data_t v;
    die[DIE_B].apb.write(REG_TRAIN_CFG, 32'hFFFF);
    foreach (die[d]) begin
      read_counter(d, CNT_RETRAIN, ra[d]);
      die[d].apb.write(REG_IRQ_STATUS, 32'(1) << IRQ_RETRAIN);
    end
    lane = die[DIE_A].afe_rx.data_lane(0, ERR_LANE);
    errs0 = die[DIE_A].afe_tx.bit_errors;
    ends0 = die[DIE_A].afe_tx.align_ends[lane];
    die[DIE_A].afe_tx.err_keep_marker[lane] = 1'b1;
    die[DIE_A].afe_tx.err_after_align[lane] = AFTER_ALIGN_WORD;
    die[DIE_A].afe_tx.err_ppm[lane] = 40_000;
    die[DIE_A].apb.write(REG_LINK_CMD, 32'(1) << LINK_CMD_RETRAIN);
    do begin
      read_counter(DIE_B, CNT_RETRAIN, rb);
    end while (rb == ra[DIE_B]);
    wait_both_lsm(LSM_ACTIVE, 60_000, "return from the retrain");
    die[DIE_A].afe_tx.err_ppm[lane] = 0;
    die[DIE_A].afe_tx.err_keep_marker[lane] = 1'b0;
    die[DIE_A].afe_tx.err_after_align[lane] = -1;
    injected = die[DIE_A].afe_tx.bit_errors - errs0;
    in_prbs = die[DIE_A].afe_tx.lane_bit_errors[lane] -
        die[DIE_A].afe_tx.lane_errors_at_align_end[lane];
    info($sformatf(
         "%0d bit errors injected on lane %0d toward B, %0d after the end of its last ALIGN",
         injected,
         ERR_LANE,
         in_prbs
         ), 0);
    if (die[DIE_A].afe_tx.align_ends[lane] == ends0 || in_prbs < 1) begin
      fail("no ALIGN pattern ended on the lane during the retrain, or no error after it");
    end
    foreach (die[d]) begin
      longint r;
      read_counter(d, CNT_RETRAIN, r);
      if (r != ra[d] + 1) begin
        fail($sformatf("die %s: CNT_RETRAIN %0d, expected %0d", die[d].name, r, ra[d] + 1));
      end
      expect_irq(d, IRQ_RETRAIN, 1'b1, "RETRAIN");
    end
    for (int x = 0; x < die[DIE_B].cfg.lanes + die[DIE_B].cfg.spares; x++) begin
      die[DIE_B].apb.write(R_LANE_SEL, 32'(unsigned'(x)));
      die[DIE_B].apb.read(R_LANE_ERR, v);
      if (x == ERR_LANE) begin
        info($sformatf("die B: lane %0d error counter %0d", x, v), 0);
        if (v == 0 || int'(v) > ERR_WORDS_PER_BIT * in_prbs) begin
          fail($sformatf(
               "die B: lane %0d error counter %0d, %0d errors injected after the ALIGN pattern",
               x,
               v,
               in_prbs
               ));
        end
      end else if (v != 0) begin
        fail($sformatf("die B: clean lane %0d error counter %0d", x, v));
      end
    end
    expect_reg(DIE_B, REG_LANE_REPAIR, 32'h0, "LANE_REPAIR (the lane passed)");
  endtask

  virtual task body();
    reg_data_t v;
    foreach (die[d]) capabilities(d);
    die[DIE_B].apb.read(REG_CAP_PHY, v);
    expect_reg(DIE_A, R_PARTNER_CAP_PHY, v, "PARTNER_CAP_PHY");
    die[DIE_A].apb.read(REG_CAP_PHY, v);
    expect_reg(DIE_B, R_PARTNER_CAP_PHY, v, "PARTNER_CAP_PHY");
    traffic(30, 30);
    flit_counters();
    foreach (die[d]) irq_pin(d);
    traffic(30, 30);
    retrain_lane_errors();
    traffic(30, 30);
    expect_no_link_down("register test");
  endtask

endclass
