// mixed_width: AXI4 and AXI4-Stream traffic on a mixed pair, a Baseband-DFE die A (1024-bit AXI)
// against an RF-control die B (256-bit AXI). The link trains (to the lower rate and width) and the
// data widths, which differ, are converted on die A (chapter "Protocol layer", section "Data-width
// conversion"), so the protocol layer carries traffic: LINK_STATUS.WIDTH_MISMATCH = 0 on both
// dies. Each die's manager agent issues NUM_TXNS random legal writes and reads (INCR, WRAP, FIXED,
// narrow sizes, random IDs), and its stream source sends NUM_STREAM random transfers (the last
// with TLAST). Checks:
//   - every request is forwarded and converted as the reference model predicts, exactly once, in
//     per-ID order, and every stream transfer arrives as its pieces or packed (scoreboard); the
//     model answers no request locally and discards no stream transfer;
//   - per die, CNT_LINKDOWN_SLVERR and CNT_STREAM_DROP do not move (nothing answered or dropped
//     for the width), CNT_MSG_ERR stays 0 (every message has the length the narrow link gives, E7),
//     the interrupt status does not show WIDTH_MISMATCH and the first-error capture holds no
//     ERR_WIDTH_MISMATCH (the capture was cleared before LINK_EN);
//   - WIDTH_MISMATCH stays 0 and the link stays up through the traffic.
class dnb_mixed_width_test extends dnb_traffic_test_base;

  // Link counters (chapter "Register map", index from REG_CNT_BASE)
  localparam int CNT_MSG_ERR_INDEX = 11;
  localparam int CNT_STREAM_DROP_INDEX = 16;
  localparam int IRQ_WIDTH_MISMATCH_BIT = 11;
  localparam int ERR_WIDTH_MISMATCH_CODE = 'h65;
  localparam int ERR_CODE_BITS = 8;  // FERR_CODE.CODE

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

  // No ERR_WIDTH_MISMATCH in the first-error capture since LINK_EN.
  protected task check_first_error(int d);
    reg_data_t status;
    reg_data_t code;
    die[d].apb.read(REG_FERR_STATUS, status);
    die[d].apb.read(REG_FERR_CODE, code);
    if (status[FERR_STATUS_VALID] && int'(code[ERR_CODE_BITS-1:0]) == ERR_WIDTH_MISMATCH_CODE) begin
      fail($sformatf(
           "die %s: first error ERR_WIDTH_MISMATCH (0x%02h) on a convertible pair",
           die[d].name,
           ERR_WIDTH_MISMATCH_CODE
           ));
    end
  endtask

  task check_status(string what);
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0, {
                   what, ": LINK_STATUS.WIDTH_MISMATCH"});
      expect_field(die[d], REG_IRQ_STATUS, IRQ_WIDTH_MISMATCH_BIT, 1, 0, {
                   what, ": IRQ_STATUS.WIDTH_MISMATCH"});
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_LINK_UP, 1, 1, {
                   what, ": LINK_STATUS.LINK_UP"});
      check_first_error(d);
    end
  endtask

  virtual task body();
    reg_data_t slverr_before[NUM_DIES];
    reg_data_t drop_before[NUM_DIES];
    reg_data_t msg_before[NUM_DIES];
    reg_data_t value;
    check_status("after bring-up");
    foreach (die[d]) begin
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
      for (int i = 0; i < num_stream; i++) begin
        dnb_axis_txn t;
        t = random_stream(die[d], 20, 20);
        if (i == num_stream - 1) t.last = 1'b1;
        src[d].put(t);
      end
    end
    info($sformatf("%0d AXI4 requests and %0d stream transfers queued per die", num_txns, num_stream
         ), 0);
    wait_masters_idle(longint'(num_txns) * 400 + 20_000);
    wait_streams_idle(longint'(num_stream) * 40 + 20_000);
    // Counter events cross to the register clock: let them settle.
    die[DIE_A].wait_lclk(500);
    foreach (die[d]) begin
      longint requests;
      requests = model.reads_accepted[d] + model.accepted[d];
      if (model.reads_forwarded[d] + model.forwarded[d] != requests ||
          requests != longint'(num_txns)) begin
        fail($sformatf(
             "die %s: the model saw %0d requests, %0d forwarded, %0d queued",
             die[d].name,
             requests,
             model.reads_forwarded[d] + model.forwarded[d],
             num_txns
             ));
      end
      if (model.streams_discarded[d] != 0 ||
          model.streams_accepted[d] != longint'(num_stream)) begin
        fail($sformatf(
             "die %s: the model saw %0d of %0d stream transfers and discarded %0d",
             die[d].name,
             model.streams_accepted[d],
             num_stream,
             model.streams_discarded[d]
             ));
      end
      read_counter(die[d], CNT_LINKDOWN_SLVERR_INDEX, value);
      if (value != slverr_before[d]) begin
        fail($sformatf(
             "die %s: CNT_LINKDOWN_SLVERR rose by %0d, expected no request answered locally",
             die[d].name,
             value - slverr_before[d]
             ));
      end
      read_counter(die[d], CNT_STREAM_DROP_INDEX, value);
      if (value != drop_before[d]) begin
        fail($sformatf(
             "die %s: CNT_STREAM_DROP rose by %0d, expected no stream transfer discarded",
             die[d].name,
             value - drop_before[d]
             ));
      end
      read_counter(die[d], CNT_MSG_ERR_INDEX, value);
      if (value != msg_before[d]) begin
        fail($sformatf(
             "die %s: CNT_MSG_ERR rose by %0d: a message of the wrong length for the narrow link",
             die[d].name,
             value - msg_before[d]
             ));
      end
      info($sformatf(
           "die %s: %0d requests forwarded and converted, %0d stream transfers sent",
           die[d].name,
           requests,
           num_stream
           ), 0);
    end
    check_status("after the traffic");
  endtask

endclass
