// f68_wr_rfctl: random AXI4 writes in both directions at once on an RF-control pair in F68, the
// best format both dies offer. The class is also the base of the other format and error tests:
// offer_mask[d] is the LINK_CFG.FORMAT_MASK programmed on die d before LINK_EN (default: every
// format of the die), and the expected format is the best one both masks offer (chapter
// "Die-to-die adapter", parameter exchange: F256, then F68, then Raw), computed here from the
// masks alone. Traffic as in wr_random_both (IDs, INCR and WRAP bursts, narrow and partial
// beats, AW and W gaps, backpressure, SLVERR, DECERR and EXOKAY from the memories), scaled down
// by +NUM_WRITES. Checks: LINK_PARAMS.FORMAT on both dies equals the expected format; the
// scoreboard (every write once, in order, with its data and strobes; one B per write with the
// partner memory's response); and on a clean link, counted from link up to the end of the
// traffic, no CRC error, nak, replay, escalation, retrain or credit error on either die, and
// CNT_FLIT_RX of each die equal to CNT_FLIT_TX of its partner (nothing is lost or made up on the
// wire). A derived test adds its own work beside the traffic in during_traffic() and its own
// counter checks in check_counters().
class dnb_f68_wr_rfctl_test extends dnb_traffic_test_base;

  // Indices of the link counters (chapter "Register map", CNT_*)
  localparam int C_FLIT_TX = 0;
  localparam int C_FLIT_RX = 1;
  localparam int C_CRC_ERR = 2;
  localparam int C_NAK_TX = 3;
  localparam int C_NAK_RX = 4;
  localparam int C_REPLAY = 5;
  localparam int C_ESCALATION = 6;
  localparam int C_ID_DROP = 10;
  localparam int C_CREDIT_ERR = 12;
  localparam int C_RETRAIN = 13;
  localparam int C_LINKDOWN_SLVERR = 14;
  localparam int NUM_CNT = 17;
  // Format mask bits (LINK_CFG.FORMAT_MASK, CAP_ADAPTER.FORMATS)
  localparam int MASK_RAW = 1;
  localparam int MASK_F68 = 2;
  localparam int MASK_F256 = 4;

  string test_name = "f68_wr_rfctl";
  int num_writes = 200;  // per direction, plusarg +NUM_WRITES
  int offer_mask[NUM_DIES] = '{default: -1};  // -1: every format of the die
  int expected_fmt = FORMAT_NONE;
  // Counter values at link up and at the end of the traffic
  longint cnt_up[NUM_DIES][NUM_CNT];
  longint cnt_end[NUM_DIES][NUM_CNT];

  function new();
    void'($value$plusargs("NUM_WRITES=%d", num_writes));
  endfunction

  virtual function string name();
    return test_name;
  endfunction

  // The configurations this test runs on; a derived test overrides it.
  virtual function bit pair_ok();
    return die[DIE_A].cfg == dnb_pkg::CFG_RF_CONTROL && die[DIE_B].cfg == dnb_pkg::CFG_RF_CONTROL;
  endfunction

  // Best format both masks offer, from the rule of the parameter exchange.
  function int best_format(int mask_a, int mask_b);
    int common;
    common = mask_a & mask_b;
    if ((common & MASK_F256) != 0) return FORMAT_F256;
    if ((common & MASK_F68) != 0) return FORMAT_F68;
    if ((common & MASK_RAW) != 0) return FORMAT_RAW;
    return FORMAT_NONE;
  endfunction

  function int offered(int d);
    return (offer_mask[d] < 0) ?
        int'(die[d].cfg.formats) : (offer_mask[d] & int'(die[d].cfg.formats));
  endfunction

  virtual task configure();
    if (!pair_ok()) fail({"this test does not run on the ", TB_PAIR_NAME});
    super.configure();
    expected_fmt = best_format(offered(DIE_A), offered(DIE_B));
    if (expected_fmt == FORMAT_NONE) fail("the format masks share no format");
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 20;
      mst[d].aw_gap_max = 6;
      mst[d].w_gap_pct = 15;
      mst[d].w_gap_max = 4;
      mst[d].w_lead_pct = 50;
      mst[d].bready_pct = 80;
      mem[d].awready_pct = 70;
      mem[d].wready_pct = 70;
      mem[d].b_lat_min = 0;
      mem[d].b_lat_max = 40;
      mem[d].ooo = 1'b1;
      mem[d].slverr_pct = 4;
      mem[d].decerr_pct = 2;
      mem[d].exokay = 1'b1;
    end
  endtask

  // Program the offered format mask (read-modify-write of LINK_CFG) before LINK_EN.
  virtual task program_die(dnb_die d);
    reg_data_t data;
    super.program_die(d);
    if (offer_mask[d.idx] >= 0) begin
      d.apb.read(REG_LINK_CFG, data);
      data[2:0] = 3'(unsigned'(offer_mask[d.idx]));
      d.apb.write(REG_LINK_CFG, data);
      info($sformatf("die %s offers format mask %0b", d.name, data[2:0]), 0);
    end
  endtask

  task read_counters(dnb_die d, output longint v[NUM_CNT]);
    reg_data_t data;
    for (int i = 0; i < NUM_CNT; i++) begin
      d.apb.read(REG_CNT_BASE + reg_addr_t'(4 * i), data);
      v[i] = longint'(data);
    end
  endtask

  // Counter change of die d from link up to the end of the traffic.
  function longint delta(int d, int i);
    return cnt_end[d][i] - cnt_up[d][i];
  endfunction

  function void expect_delta(int d, int i, longint expected, string what);
    if (delta(d, i) != expected) begin
      fail($sformatf(
           "die %s: %s rose by %0d, expected %0d", die[d].name, what, delta(d, i), expected));
    end
  endfunction

  // Stimulus beside the traffic; returns when its work is done.
  virtual task during_traffic();
  endtask

  // Checks of the counter changes at the end; the default is the clean link.
  virtual task check_counters();
    foreach (die[d]) begin
      int o;
      o = (d == DIE_A) ? DIE_B : DIE_A;
      expect_delta(d, C_CRC_ERR, 0, "CNT_CRC_ERR");
      expect_delta(d, C_NAK_TX, 0, "CNT_NAK_TX");
      expect_delta(d, C_NAK_RX, 0, "CNT_NAK_RX");
      expect_delta(d, C_REPLAY, 0, "CNT_REPLAY");
      expect_delta(d, C_ESCALATION, 0, "CNT_ESCALATION");
      expect_delta(d, C_RETRAIN, 0, "CNT_RETRAIN");
      expect_delta(d, C_CREDIT_ERR, 0, "CNT_CREDIT_ERR");
      expect_delta(d, C_ID_DROP, 0, "CNT_ID_DROP");
      if (delta(d, C_FLIT_RX) != delta(o, C_FLIT_TX)) begin
        fail($sformatf(
             "die %s received %0d flits, die %s sent %0d",
             die[d].name,
             delta(
                 d, C_FLIT_RX
             ),
             die[o].name,
             delta(
                 o, C_FLIT_TX
             )
             ));
      end
      if (delta(d, C_FLIT_TX) == 0) fail($sformatf("die %s sent no flit", die[d].name));
    end
  endtask

  function void queue_writes();
    foreach (die[d]) begin
      for (int i = 0; i < num_writes; i++) begin
        dnb_axi_txn t;
        t = new();
        t.randomize_write(die[d].cfg, 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1)), 64'h4_0000,
                          16, dnb_axi_txn::ALLOW_INCR | dnb_axi_txn::ALLOW_WRAP, 30,
                          ($urandom_range(1, 0) == 0) ? 7 : -1, 25);
        mst[d].put(t);
      end
    end
  endfunction

  virtual task body();
    bit work_done;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_PARAMS, LINK_PARAMS_FORMAT_LSB, 2, expected_fmt,
                   "LINK_PARAMS.FORMAT");
      read_counters(die[d], cnt_up[d]);
    end
    info($sformatf("format %0d on both dies (0 Raw, 1 F68, 2 F256)", expected_fmt), 0);
    queue_writes();
    info($sformatf("%0d writes queued per direction", num_writes), 0);
    work_done = 1'b0;
    fork
      begin
        during_traffic();
        work_done = 1'b1;
      end
    join_none
    wait_masters_idle(longint'(num_writes) * 400 + 40_000);
    wait (work_done);
    // Let the last acks and credit returns cross before the counters are read.
    die[DIE_A].wait_lclk(2000);
    foreach (die[d]) read_counters(die[d], cnt_end[d]);
    foreach (die[d]) begin
      info($sformatf(
           "die %s: flits sent %0d, received %0d, CRC errors %0d, naks sent %0d, received %0d, %s",
           die[d].name,
           delta(
               d, C_FLIT_TX
           ),
           delta(
               d, C_FLIT_RX
           ),
           delta(
               d, C_CRC_ERR
           ),
           delta(
               d, C_NAK_TX
           ),
           delta(
               d, C_NAK_RX
           ),
           $sformatf(
               "replays %0d, escalations %0d, retrains %0d",
               delta(
                   d, C_REPLAY
               ),
               delta(
                   d, C_ESCALATION
               ),
               delta(
                   d, C_RETRAIN
               )
           )
           ), 0);
    end
    check_counters();
    info($sformatf("traffic complete at cycle %0d", die[DIE_A].cycles()), 0);
  endtask

endclass
