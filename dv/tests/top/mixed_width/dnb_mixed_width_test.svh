// mixed_width: AXI4 and AXI4-Stream traffic on a mixed pair, a Baseband-DFE die A (1024-bit AXI)
// against an RF-control die B (256-bit AXI). The link trains (to the lower rate and width) with
// LINK_STATUS.WIDTH_MISMATCH = 1 on both dies, so the link is up but not usable by the protocol
// layer (chapter "Protocol layer", E4, E7, S4). Each die's manager agent issues NUM_TXNS random
// legal writes and reads (INCR, WRAP, FIXED, narrow sizes, random IDs), and its stream source sends
// NUM_STREAM random transfers. Checks:
//   - every request is answered locally, exactly once, in per-ID order: a write with BRESP =
//     SLVERR after its last W beat, a read with ARLEN + 1 beats of RRESP = SLVERR and RDATA = 0,
//     RLAST on the last (the reference model predicts SLVERR for unequal widths; scoreboard);
//   - nothing reaches either manager port or either m_axis (the scoreboard fails on any AW, AR or
//     stream transfer it does not expect);
//   - per die, CNT_LINKDOWN_SLVERR counts every request once (E4), CNT_STREAM_DROP counts every
//     stream transfer (register map, CNT_STREAM_DROP), CNT_MSG_ERR stays 0 (a correct partner sends
//     no message, E7), the interrupt status shows WIDTH_MISMATCH, and the first-error capture holds
//     ERR_WIDTH_MISMATCH with the partner's data width as context (chapter "Register map", error
//     codes; the capture was cleared before LINK_EN);
//   - the link stays up through the traffic.
class dnb_mixed_width_test extends dnb_traffic_test_base;

  // Link counters (chapter "Register map", index from REG_CNT_BASE)
  localparam int CNT_MSG_ERR_INDEX = 11;
  localparam int CNT_STREAM_DROP_INDEX = 16;
  localparam int IRQ_WIDTH_MISMATCH_BIT = 11;
  localparam int ERR_WIDTH_MISMATCH_CODE = 'h65;
  localparam int ERR_CODE_BITS = 8;  // FERR_CODE.CODE
  localparam int WIDTH_CONTEXT_BITS = 11;  // ERR_WIDTH_MISMATCH context: partner data width

  int num_txns   = 200;  // AXI4 requests per die, plusarg +NUM_TXNS
  int num_stream = 300;  // stream transfers per die, plusarg +NUM_STREAM

  function new();
    void'($value$plusargs("NUM_TXNS=%d", num_txns));
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
  endfunction

  virtual function string name();
    return "mixed_width";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg.axi_data_w == die[DIE_B].cfg.axi_data_w) begin
      fail("this test needs a pair of unequal AXI data widths (dv/tb/tb_mixed.f)");
    end
    super.configure();
    foreach (die[d]) begin
      mst[d].aw_gap_pct = 20;
      mst[d].ar_gap_pct = 20;
      mst[d].w_gap_pct = 10;
      mst[d].bready_pct = 80;
      mst[d].rready_pct = 80;
      src[d].gap_pct = 30;
      src[d].gap_max = 4;
      sink[d].ready_pct = 100;
    end
  endtask

  // The first error captured since LINK_EN is ERR_WIDTH_MISMATCH naming the partner's width.
  protected task check_first_error(int d);
    reg_data_t status;
    reg_data_t code;
    reg_data_t ctx;
    int o;
    o = (d == DIE_A) ? DIE_B : DIE_A;
    die[d].apb.read(REG_FERR_STATUS, status);
    die[d].apb.read(REG_FERR_CODE, code);
    die[d].apb.read(REG_FERR_CONTEXT, ctx);
    if (!status[FERR_STATUS_VALID] || int'(code[ERR_CODE_BITS-1:0]) != ERR_WIDTH_MISMATCH_CODE ||
        int'(ctx[WIDTH_CONTEXT_BITS-1:0]) != die[o].cfg.axi_data_w) begin
      fail($sformatf(
           "die %s: first error %s, code 0x%02h, context %0d; expected ERR_WIDTH_MISMATCH %s",
           die[d].name,
           status[FERR_STATUS_VALID] ? "valid" : "not valid",
           code[ERR_CODE_BITS-1:0],
           ctx[WIDTH_CONTEXT_BITS-1:0],
           $sformatf(
               "(0x%02h) with the partner's width %0d",
               ERR_WIDTH_MISMATCH_CODE,
               die[o].cfg.axi_data_w
           )
           ));
    end
  endtask

  virtual task body();
    reg_data_t slverr_before[NUM_DIES];
    reg_data_t drop_before[NUM_DIES];
    reg_data_t msg_before[NUM_DIES];
    reg_data_t value;
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 1,
                   "LINK_STATUS.WIDTH_MISMATCH");
      expect_field(die[d], REG_IRQ_STATUS, IRQ_WIDTH_MISMATCH_BIT, 1, 1,
                   "IRQ_STATUS.WIDTH_MISMATCH");
      check_first_error(d);
      read_counter(die[d], CNT_LINKDOWN_SLVERR_INDEX, slverr_before[d]);
      read_counter(die[d], CNT_STREAM_DROP_INDEX, drop_before[d]);
      read_counter(die[d], CNT_MSG_ERR_INDEX, msg_before[d]);
    end
    foreach (die[d]) begin
      bit [AXI_ADDR_W-1:0] base;
      base = 64'h0000_0040_0000_0000 * unsigned'(64'(d + 1));
      for (int i = 0; i < num_txns; i++) begin
        dnb_axi_txn t;
        t = new();
        if ($urandom_range(1, 0) == 0) begin
          t.randomize_write(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, -1, 25);
        end else begin
          t.randomize_read(die[d].cfg, base, 64'h4_0000, 16, dnb_axi_txn::ALLOW_ALL, 30, -1);
        end
        mst[d].put(t);
      end
      for (int i = 0; i < num_stream; i++) src[d].put(random_stream(die[d], 20, 20));
    end
    info($sformatf("%0d AXI4 requests and %0d stream transfers queued per die", num_txns, num_stream
         ), 0);
    wait_masters_idle(longint'(num_txns) * 100 + 20_000);
    wait_streams_idle(longint'(num_stream) * 20 + 20_000);
    // Counter events cross to the register clock: let them settle.
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) begin
      longint requests;
      requests = model.reads_accepted[d] + model.accepted[d];
      if (model.reads_local[d] + model.answered_locally[d] != requests ||
          requests != longint'(num_txns)) begin
        fail($sformatf(
             "die %s: the model saw %0d requests, %0d answered locally, %0d queued",
             die[d].name,
             requests,
             model.reads_local[d] + model.answered_locally[d],
             num_txns
             ));
      end
      if (model.streams_discarded[d] != longint'(num_stream)) begin
        fail($sformatf(
             "die %s: the model discarded %0d of %0d stream transfers",
             die[d].name,
             model.streams_discarded[d],
             num_stream
             ));
      end
      read_counter(die[d], CNT_LINKDOWN_SLVERR_INDEX, value);
      if (value - slverr_before[d] != reg_data_t'(requests)) begin
        fail($sformatf(
             "die %s: CNT_LINKDOWN_SLVERR counted %0d requests answered SLVERR, expected %0d",
             die[d].name,
             value - slverr_before[d],
             requests
             ));
      end
      read_counter(die[d], CNT_STREAM_DROP_INDEX, value);
      if (value - drop_before[d] != reg_data_t'(num_stream)) begin
        fail($sformatf(
             "die %s: CNT_STREAM_DROP counted %0d discarded stream transfers, expected %0d",
             die[d].name,
             value - drop_before[d],
             num_stream
             ));
      end
      read_counter(die[d], CNT_MSG_ERR_INDEX, value);
      if (value != msg_before[d]) begin
        fail($sformatf(
             "die %s: CNT_MSG_ERR rose by %0d: the partner sent messages across unequal widths",
             die[d].name,
             value - msg_before[d]
             ));
      end
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, "LINK_STATUS.LINK_UP");
      info($sformatf(
           "die %s: %0d requests answered SLVERR locally, %0d stream transfers discarded %s",
           die[d].name,
           requests,
           num_stream,
           "and counted"
           ), 0);
    end
  endtask

endclass
