// dnb_traffic_test_base: base class of the top-level AXI4 and AXI4-Stream traffic tests.
// configure() finds the AXI4 manager and memory agents and the stream source and sink of both dies
// (failing when they are missing), injects random lane skew toward both dies (inject_skew, on by
// default) and tells the reference model that the link is not usable yet; bring_up() trains the
// link as dnb_test_base does and then tells the model the link is usable. A derived test sets the
// agents' knobs in configure() (after super.configure()) and queues its traffic in body();
// wait_masters_idle() and wait_streams_idle() wait until every queued transaction or transfer has
// completed. Link events through the registers (chapter "Register map", LINK_CMD): drop_link()
// takes the link down with LINK_CMD.LINK_ERROR and waits until it has trained again, telling the
// model that everything outstanding is at risk; retrain() requests a retrain, during which the
// link stays up and nothing may be lost. The end-of-test drain and report of dnb_test_base then
// check the scoreboard.
virtual class dnb_traffic_test_base extends dnb_test_base;

  bit inject_skew = 1'b1;
  int max_skew_ui[NUM_DIES] = '{default: 0};
  dnb_ref_model model;
  dnb_scoreboard sb;
  dnb_axi_master mst[NUM_DIES];
  dnb_axi_memory mem[NUM_DIES];
  dnb_axis_source src[NUM_DIES];
  dnb_axis_sink sink[NUM_DIES];
  // Link-clock cycles after both dies report link up before the model takes the link as usable:
  // the aclk halves learn the new epoch through a crossing some cycles later.
  int settle_cycles = 200;

  virtual task configure();
    model = env.model;
    sb = env.scoreboard;
    foreach (die[d]) begin
      mst[d] = env.master(d);
      mem[d] = env.memory(d);
      if (mst[d] == null || mem[d] == null) begin
        fail($sformatf("die %s: AXI4 manager or memory agent not registered", die[d].name));
      end
      // Tags are unique at the manager port: the memory checks it as well.
      mem[d].check_unique_ids = 1'b1;
      src[d] = env.source(d);
      sink[d] = env.stream_sink(d);
      if (src[d] == null || sink[d] == null) begin
        fail($sformatf("die %s: AXI4-Stream source or sink not registered", die[d].name));
      end
    end
    model.set_link_view(dnb_ref_model::LINK_NOT_USABLE);
    if (inject_skew) inject_lane_skew(max_skew_ui);
  endtask

  // Index of CNT_RETRAIN among the link counters (chapter "Register map", 0x434).
  localparam int CNT_RETRAIN_INDEX = 13;
  // Index of CNT_LINKDOWN_SLVERR (0x438).
  localparam int CNT_LINKDOWN_SLVERR_INDEX = 14;

  virtual task bring_up();
    super.bring_up();
    model.set_link_view(dnb_ref_model::LINK_USABLE);
  endtask

  // Wait until both manager agents have no transaction pending, at most max_cycles cycles of die
  // A's link clock; fail otherwise.
  task wait_masters_idle(longint max_cycles);
    longint deadline;
    deadline = die[DIE_A].cycles() + max_cycles;
    while (mst[DIE_A].pending() != 0 || mst[DIE_B].pending() != 0) begin
      if (die[DIE_A].cycles() > deadline) begin
        fail($sformatf(
             "traffic not complete within %0d cycles: %0d and %0d transactions pending",
             max_cycles,
             mst[DIE_A].pending(),
             mst[DIE_B].pending()
             ));
      end
      die[DIE_A].wait_lclk(16);
    end
  endtask

  // Wait until both stream sources have sent every queued transfer, at most max_cycles cycles of
  // die A's link clock; fail otherwise.
  task wait_streams_idle(longint max_cycles);
    longint deadline;
    deadline = die[DIE_A].cycles() + max_cycles;
    while (src[DIE_A].pending() != 0 || src[DIE_B].pending() != 0) begin
      if (die[DIE_A].cycles() > deadline) begin
        fail($sformatf(
             "stream not sent within %0d cycles: %0d and %0d transfers pending",
             max_cycles,
             src[DIE_A].pending(),
             src[DIE_B].pending()
             ));
      end
      die[DIE_A].wait_lclk(16);
    end
  endtask

  // Wait until LINK_STATUS.LINK_UP of die d reads up, at most max_cycles cycles of die A's link
  // clock; fail otherwise.
  task wait_link_status(dnb_die d, bit up, int max_cycles);
    longint deadline;
    reg_data_t status;
    deadline = die[DIE_A].cycles() + longint'(max_cycles);
    forever begin
      d.apb.read(REG_LINK_STATUS, status);
      if (status[LINK_STATUS_LINK_UP] == up) break;
      if (die[DIE_A].cycles() > deadline) begin
        dump_status(d);
        fail($sformatf("die %s: LINK_UP not %0d within %0d cycles", d.name, up, max_cycles));
      end
      repeat (cfg.poll_interval) @(posedge d.clk.pclk);
    end
  endtask

  // A link counter (CNT_*, index from 0 at REG_CNT_BASE) of die d.
  task read_counter(dnb_die d, int index, output reg_data_t value);
    d.apb.read(REG_CNT_BASE + reg_addr_t'(4 * index), value);
  endtask

  // Take the link down from die d with LINK_CMD.LINK_ERROR (the partner is told with
  // LM_LINKERROR) and wait until both dies have seen it down and trained again (LINK_EN stays 1).
  // Everything outstanding when the command is written is at risk in the model, and so is
  // everything accepted until settle_cycles after both dies report link up again.
  task drop_link(dnb_die d);
    model.set_link_view(dnb_ref_model::LINK_CHANGING);
    model.link_lost();
    info($sformatf("die %s: LINK_CMD.LINK_ERROR at cycle %0d", d.name, die[DIE_A].cycles()), 0);
    d.apb.write(REG_LINK_CMD, 32'(1) << LINK_CMD_LINK_ERROR);
    wait_link_status(d, 1'b0, 20_000);
    foreach (die[i]) wait_link_status(die[i], 1'b1, cfg.link_up_timeout);
    info($sformatf("link up again at cycle %0d", die[DIE_A].cycles()), 0);
    die[DIE_A].wait_lclk(settle_cycles);
    model.set_link_view(dnb_ref_model::LINK_USABLE);
  endtask

  // Request a retrain on die d (LINK_CMD.RETRAIN) and wait until CNT_RETRAIN of die d has counted
  // it and both dies' adapters are ACTIVE again. The link stays up through RETRAIN, so the model
  // keeps the link usable: nothing may be lost, duplicated or answered with an error.
  task retrain(dnb_die d, longint max_cycles = 40_000);
    reg_data_t cnt_start;
    reg_data_t cnt_now;
    reg_data_t status;
    longint deadline;
    longint start;
    read_counter(d, CNT_RETRAIN_INDEX, cnt_start);
    start = die[DIE_A].cycles();
    deadline = start + max_cycles;
    d.apb.write(REG_LINK_CMD, 32'(1) << LINK_CMD_RETRAIN);
    forever begin
      read_counter(d, CNT_RETRAIN_INDEX, cnt_now);
      d.apb.read(REG_LINK_STATUS, status);
      if (!status[LINK_STATUS_LINK_UP])
        fail($sformatf("die %s: link down during a retrain", d.name));
      if (cnt_now != cnt_start && int'(status[LINK_STATUS_LSM_LSB+:3]) == LSM_ACTIVE) break;
      if (die[DIE_A].cycles() > deadline) begin
        dump_status(d);
        fail($sformatf(
             "die %s: retrain not counted or not back to ACTIVE within %0d cycles (CNT_RETRAIN %0d)"
                 ,
             d.name,
             max_cycles,
             cnt_now
             ));
      end
      repeat (cfg.poll_interval) @(posedge d.clk.pclk);
    end
    info($sformatf(
         "die %s: retrain counted (CNT_RETRAIN %0d -> %0d), ACTIVE again after about %0d cycles",
         d.name,
         cnt_start,
         cnt_now,
         die[DIE_A].cycles() - start
         ), 0);
  endtask

  // A random stream transfer from die d (sparse TKEEP null_pct, TSTRB pos_pct percent of the
  // transfers, TDEST below dest_max + 1).
  function dnb_axis_txn random_stream(dnb_die d, int null_pct = 20, int pos_pct = 20,
                                      int dest_max = -1);
    dnb_axis_txn t;
    t = new();
    t.randomize_stream(d.cfg, null_pct, pos_pct, 25);
    if (dest_max >= 0) t.tdest = AXIS_DEST_W'($urandom_range(unsigned'(dest_max), 0));
    return t;
  endfunction

  // Random 32-bit words over the die's data width.
  function bit [AXI_DATA_W-1:0] random_data(dnb_die d);
    bit [AXI_DATA_W-1:0] v;
    for (int w = 0; w < AXI_DATA_W / 32; w++) v[32*w+:32] = $urandom();
    if (d.cfg.axi_data_w < AXI_DATA_W) v &= (AXI_DATA_W'(1'b1) << d.cfg.axi_data_w) - 1;
    return v;
  endfunction

endclass
