// loopback_nolock_rfctl: near-end loopback of one die with no forwarded clock (chapter "Logical
// PHY", "Loopback": the transmit lanes enter the receive path with clock lock taken as 1, so the
// die trains with itself as the partner and the LTSM runs unchanged). Die A alone: the front-end
// model holds afe_rx_clk_lock at 0 on every module of die A (knob fwd_lock_fail of the direction
// toward A), die B stays disabled (no partner); die A gets LINK_CTRL = TEST_TIMERS | LOOPBACK, then
// the same with LINK_EN. Checks on die A: link up with no TRAINERROR on the way (IRQ_STATUS
// TRAIN_ERROR and LINK_DOWN 0), LTSM and LSM ACTIVE, its own top rate, full width, its module mask
// and lanes and its best format (it negotiates with itself); then random AXI4 writes, reads and
// AXI4-Stream transfers, which reach die A's own manager port and m_axis and are checked by the
// scoreboard (the reference model takes die A as its own partner); CNT_FLIT_RX equal to
// CNT_FLIT_TX (it receives what it sends), no CRC error, replay or retrain; still ACTIVE at the
// end. afe_rx_clk_lock of die A must stay 0 for the whole test and die B must stay down.
class dnb_loopback_nolock_rfctl_test extends dnb_traffic_test_base;

  // Indices of the link counters (chapter "Register map", CNT_*)
  localparam int C_FLIT_TX = 0;
  localparam int C_FLIT_RX = 1;
  localparam int C_CRC_ERR = 2;
  localparam int C_REPLAY = 5;
  localparam int C_RETRAIN = 13;

  int num_writes = 40;  // plusarg +NUM_WRITES
  int num_reads = 40;  // plusarg +NUM_READS
  int num_stream = 60;  // plusarg +NUM_STREAM
  // Cycles of die A's link clock in which afe_rx_clk_lock of die A was not 0
  protected longint lock_seen = 0;
  protected bit watch_on = 1'b1;

  function new();
    inject_skew = 1'b0;  // loopback does not pass the channel
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
    void'($value$plusargs("NUM_READS=%d", num_reads));
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
  endfunction

  virtual function string name();
    return "loopback_nolock_rfctl";
  endfunction

  // Address window of die A's traffic (at its own memory).
  function bit [AXI_ADDR_W-1:0] window();
    return 64'h0000_0040_0000_0000;
  endfunction

  virtual task configure();
    super.configure();
    for (int m = 0; m < die[DIE_A].cfg.num_modules; m++) die[DIE_A].afe_rx.fwd_lock_fail[m] = 1'b1;
    model.set_loopback(DIE_A, 1'b1);
    mst[DIE_A].aw_gap_pct = 20;
    mst[DIE_A].aw_gap_max = 6;
    mst[DIE_A].w_gap_pct = 15;
    mst[DIE_A].w_gap_max = 4;
    mst[DIE_A].ar_gap_pct = 20;
    mst[DIE_A].ar_gap_max = 6;
    mst[DIE_A].rready_pct = 70;
    mst[DIE_A].bready_pct = 80;
    mem[DIE_A].awready_pct = 70;
    mem[DIE_A].wready_pct = 70;
    mem[DIE_A].arready_pct = 70;
    mem[DIE_A].b_lat_max = 40;
    mem[DIE_A].r_lat_max = 40;
    mem[DIE_A].ooo = 1'b1;
    src[DIE_A].gap_pct = 10;
    src[DIE_A].gap_max = 8;
    sink[DIE_A].ready_pct = 70;
    fork
      watch_lock();
    join_none
  endtask

  // Counts the cycles in which the front end of die A reports a forwarded-clock lock.
  protected task watch_lock();
    while (watch_on) begin
      @(posedge die[DIE_A].clk.lclk);
      for (int m = 0; m < die[DIE_A].cfg.num_modules; m++) begin
        if (die[DIE_A].afe_rx.rx_clk_locked[m] !== 1'b0) lock_seen++;
      end
    end
  endtask

  // Die A alone, in loopback; die B is programmed but never enabled.
  virtual task bring_up();
    program_dies();
    die[DIE_A].apb.write(REG_LINK_CTRL,
                         (32'(1) << LINK_CTRL_TEST_TIMERS) | (32'(1) << LINK_CTRL_LOOPBACK));
    die[DIE_A].apb.write(REG_LINK_CTRL,
                         (32'(1) << LINK_CTRL_TEST_TIMERS) | (32'(1) << LINK_CTRL_LOOPBACK) |
                             (32'(1) << LINK_CTRL_LINK_EN));
    enable_cycle = die[DIE_A].cycles();
    wait_link_up(die[DIE_A]);
    info($sformatf(
         "die A: link up in loopback %0d link-clock cycles after LINK_EN",
         up_cycle[DIE_A] - enable_cycle
         ), 0);
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
  endtask

  task read_counter_l(int index, output longint value);
    reg_data_t data;
    read_counter(die[DIE_A], index, data);
    value = longint'(data);
  endtask

  task check_link();
    dnb_die d;
    d = die[DIE_A];
    expect_field(d, REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, "LINK_STATUS.LINK_UP");
    expect_field(d, REG_LINK_STATUS, LINK_STATUS_LTSM_LSB, 5, LTSM_ACTIVE, "LTSM_STATE");
    expect_field(d, REG_LINK_STATUS, LINK_STATUS_LSM_LSB, 3, LSM_ACTIVE, "LSM_STATE");
    expect_field(d, REG_IRQ_STATUS, IRQ_TRAIN_ERROR, 1, 0, "IRQ_STATUS.TRAIN_ERROR");
    expect_field(d, REG_IRQ_STATUS, IRQ_LINK_DOWN, 1, 0, "IRQ_STATUS.LINK_DOWN");
    expect_field(die[DIE_B], REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 0,
                 "die B LINK_STATUS.LINK_UP");
  endtask

  virtual task body();
    dnb_die d;
    int own;
    int dest_max;
    longint tx_up;
    longint rx_up;
    longint crc_up;
    longint replay_up;
    longint retrain_up;
    longint tx_end;
    longint rx_end;
    longint crc_end;
    longint replay_end;
    longint retrain_end;
    d = die[DIE_A];
    check_link();
    expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_RATE_LSB, 2, int'(d.cfg.max_rate),
                 "LINK_PARAMS.RATE");
    expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_WIDTH_LSB, 2, WIDTH_FULL, "LINK_PARAMS.WIDTH");
    expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_MODULES_LSB, 4, (1 << d.cfg.num_modules) - 1,
                 "LINK_PARAMS.MODULE_MASK");
    expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_LANES_LSB, 7, d.cfg.lanes,
                 "LINK_PARAMS.ACTIVE_LANES");
    own = (d.cfg.formats[2]) ? FORMAT_F256 : (d.cfg.formats[1]) ? FORMAT_F68 : FORMAT_RAW;
    expect_field(d, REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, own, "LINK_PARAMS.FORMAT");
    read_counter_l(C_FLIT_TX, tx_up);
    read_counter_l(C_FLIT_RX, rx_up);
    read_counter_l(C_CRC_ERR, crc_up);
    read_counter_l(C_REPLAY, replay_up);
    read_counter_l(C_RETRAIN, retrain_up);
    // Writes first, so that the reads return written and never written bytes.
    for (int i = 0; i < num_writes; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_write(d.cfg, window(), 64'h1_0000, 16,
                        dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30, -1, 25);
      mst[DIE_A].put(t);
    end
    dest_max = (1 << d.cfg.axis_dest_w) - 1;
    for (int i = 0; i < num_stream; i++) src[DIE_A].put(random_stream(d, 33, 33, dest_max));
    wait_masters_idle(longint'(num_writes) * 300 + 20_000);
    for (int i = 0; i < num_reads; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_read(d.cfg, window(), 64'h2_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, ($urandom_range(
                       1, 0) == 0) ? 3 : -1);
      mst[DIE_A].put(t);
    end
    info($sformatf(
         "%0d writes and %0d stream transfers, then %0d reads queued on die A",
         num_writes,
         num_stream,
         num_reads
         ), 0);
    wait_masters_idle(longint'(num_reads) * 300 + 20_000);
    wait_streams_idle(longint'(num_stream) * 60 + 20_000);
    sink[DIE_A].ready_pct = 100;
    // Let the last acks and credit returns cross before the counters are read.
    d.wait_lclk(2000);
    read_counter_l(C_FLIT_TX, tx_end);
    read_counter_l(C_FLIT_RX, rx_end);
    read_counter_l(C_CRC_ERR, crc_end);
    read_counter_l(C_REPLAY, replay_end);
    read_counter_l(C_RETRAIN, retrain_end);
    info($sformatf(
         "die A: flits sent %0d, received %0d, CRC errors %0d, replays %0d, retrains %0d",
         tx_end - tx_up,
         rx_end - rx_up,
         crc_end - crc_up,
         replay_end - replay_up,
         retrain_end - retrain_up
         ), 0);
    if (tx_end - tx_up == 0) fail("die A sent no flit");
    if (rx_end - rx_up != tx_end - tx_up) begin
      fail($sformatf(
           "die A received %0d flits and sent %0d in loopback", rx_end - rx_up, tx_end - tx_up));
    end
    if (crc_end != crc_up) fail($sformatf("die A: CNT_CRC_ERR rose by %0d", crc_end - crc_up));
    if (replay_end != replay_up)
      fail($sformatf("die A: CNT_REPLAY rose by %0d", replay_end - replay_up));
    if (retrain_end != retrain_up) begin
      fail($sformatf("die A: CNT_RETRAIN rose by %0d", retrain_end - retrain_up));
    end
    check_link();
    info($sformatf("traffic complete at cycle %0d", d.cycles()), 0);
  endtask

  virtual task check_end();
    super.check_end();
    watch_on = 1'b0;
    if (lock_seen != 0) begin
      fail($sformatf("afe_rx_clk_lock of die A was 1 in %0d module-cycles", lock_seen));
    end
    info("afe_rx_clk_lock of die A stayed 0 on every module for the whole test", 0);
  endtask

endclass
