// wconv_stream: AXI4-Stream transfers in both directions at once on the mixed pair of
// dv/tb/tb_mixed.f (a Baseband-DFE die A, 1024-bit stream, against an RF-control die B, 256-bit),
// converted on die A (chapter "Protocol layer", section "Data-width conversion"). Each source sends
// NUM_STREAM transfers in runs of 1 to 8 transfers of one TID and TDEST (few values of each, so
// that runs of one TID and TDEST follow each other and runs of others interrupt them), TLAST on a
// random share of the transfers and on the last of every run at random, random TUSER, random
// TKEEP (null bytes) on 40 % of the transfers and TSTRB (position bytes) on 30 %, some transfers
// with one whole 32-byte quarter or every byte not kept, some of them with TLAST; the last
// transfer of each source has TLAST. The sinks hold TREADY low for stretches and release it.
// Checks (scoreboard, fed by the reference model): die A's transfers reach die B as their pieces
// of 32 bytes (TKEEP and TSTRB per piece, TID, TDEST and TUSER copied, empty pieces not sent, TLAST
// on the last piece sent, a TLAST transfer with no byte kept as one piece with TKEEP 0); die B's
// transfers reach die A packed four to a transfer per TID and TDEST (piece k in byte lanes
// [32k, 32k + 32), sent at TLAST or when full, a partial transfer sent with TKEEP of its filled
// pieces when a piece of another TID or TDEST arrives, TUSER of the first piece); each in order,
// once, TDATA compared on the kept bytes. Also: no transfer discarded by the model (the pair is
// convertible), no partial packed transfer left in the model at the end, the pieces outnumber die
// A's transfers, and both dies' LINK_STATUS.WIDTH_MISMATCH 0.
class dnb_wconv_stream_test extends dnb_traffic_test_base;

  int num_stream = 1200;  // per direction, plusarg +NUM_STREAM
  protected bit backpressure_on = 1'b1;

  function new();
    void'($value$plusargs("NUM_STREAM=%d", num_stream));
  endfunction

  virtual function string name();
    return "wconv_stream";
  endfunction

  virtual task configure();
    if (die[DIE_A].cfg.axi_data_w <= die[DIE_B].cfg.axi_data_w) begin
      fail("this test needs a die A wider than die B (dv/tb/tb_mixed.f)");
    end
    super.configure();
    foreach (die[d]) begin
      src[d].gap_pct = 15;
      src[d].gap_max = 6;
      sink[d].ready_pct = 100;
    end
    foreach (die[d]) begin
      automatic int dd = d;
      fork
        backpressure(dd);
      join_none
    end
  endtask

  // Stretches of m_axis TREADY low (up to 300 cycles), of random TREADY and of TREADY high.
  protected task backpressure(int d);
    while (backpressure_on) begin
      int pick;
      pick = int'($urandom_range(2, 0));
      sink[d].ready_pct = (pick == 0) ? 0 : (pick == 1) ? 40 : 100;
      die[d].wait_lclk(int'($urandom_range(300, 50)));
    end
  endtask

  // One transfer of die d for a run of TID tid and TDEST tdest.
  protected function dnb_axis_txn transfer(int d, int tid, int tdest);
    dnb_axis_txn t;
    int quarter;
    int p;
    t = random_stream(die[d], 40, 30);
    t.tid = AXIS_ID_W'(unsigned'(tid));
    t.tdest = AXIS_DEST_W'(unsigned'(tdest));
    t.last = ($urandom_range(9, 0) == 0);
    p = die[DIE_B].cfg.axi_data_w / 8;
    case ($urandom_range(
        19, 0
    ))
      0: begin
        t.keep = '0;
        t.strb = '0;
      end
      1, 2: begin
        // One 32-byte quarter (or, on die B, the whole transfer) not kept.
        quarter = int'($urandom_range(unsigned'(die[d].cfg.axi_data_w / 8 / p - 1), 0));
        for (int b = 0; b < p; b++) begin
          t.keep[quarter*p+b] = 1'b0;
          t.strb[quarter*p+b] = 1'b0;
        end
      end
      default: ;
    endcase
    return t;
  endfunction

  virtual task body();
    longint sent[NUM_DIES];
    foreach (die[d]) begin
      expect_field(die[d], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
    end
    foreach (die[d]) begin
      int n;
      n = 0;
      while (n < num_stream) begin
        int run;
        int tid;
        int tdest;
        run   = int'($urandom_range(8, 1));
        tid   = int'($urandom_range(1, 0));
        tdest = int'($urandom_range(2, 0));
        for (int i = 0; i < run && n < num_stream; i++) begin
          dnb_axis_txn t;
          t = transfer(d, tid, tdest);
          if (i == run - 1 && $urandom_range(1, 0) == 0) t.last = 1'b1;
          if (n == num_stream - 1) t.last = 1'b1;
          src[d].put(t);
          n++;
        end
      end
      sent[d] = longint'(n);
    end
    info($sformatf("%0d stream transfers queued per direction", num_stream), 0);
    wait_streams_idle(longint'(num_stream) * 60 + 40_000);
    backpressure_on = 1'b0;
    foreach (die[d]) sink[d].ready_pct = 100;
    die[DIE_A].wait_lclk(1000);
    foreach (die[d]) begin
      if (model.streams_discarded[d] != 0 || model.streams_accepted[d] != sent[d]) begin
        fail($sformatf(
             "die %s: %0d transfers sent, the model saw %0d and discarded %0d",
             die[d].name,
             sent[d],
             model.streams_accepted[d],
             model.streams_discarded[d]
             ));
      end
      info($sformatf(
           "die %s: %0d transfers sent, %0d expected at the partner (%0d pieces)",
           die[d].name,
           sent[d],
           model.streams_expected[d],
           model.stream_pieces[d]
           ), 0);
    end
    if (model.pack_pending() != 0) fail("a partial packed transfer is left in the model");
    if (model.stream_pieces[DIE_A] <= sent[DIE_A]) begin
      fail("die A's transfers were not split into more pieces than transfers");
    end
    if (model.streams_expected[DIE_B] >= sent[DIE_B]) fail("die B's transfers were not packed");
  endtask

endclass
