// axi_rule_rfctl: AXI requests that break the rules of chapter "Protocol layer", section "AXI rule
// checks", on an RF-control pair: per die one write and one read for each rule, 1 reserved burst, 2
// WRAP of 3 beats, 3 FIXED of 17 beats, 4 a beat size twice the bus width, 5 INCR across a 4 KB
// boundary, each made from a legal random request and queued between legal writes and reads, and a
// legal write with WLAST on its first beat (rule W5, reported as rule 0, framed by AWLEN and
// forwarded; +AXI_WLAST_ERRORS tells the s_axi checker it is driven on purpose). Checks: the
// scoreboard (fed by the reference model, which applies the same rules) sees every broken request
// answered locally with SLVERR (a write after all its W beats, a read with ARLEN + 1 beats) and
// never forwarded, and every legal one served by the partner; per die and direction
// CNT_AXI_RULE_ERR grows by the number of reports (chapter "Register map"); the first-error capture
// holds ERR_AXI_RULE with the first broken request's rule, direction and ID (chapter "Error table")
// and MORE; the link stays up.
class dnb_axi_rule_rfctl_test extends dnb_regs_top_test_base;

  localparam int NUM_RULES = 5;
  localparam int CNT_AXI_RULE_ERR = 15;  // counter index
  localparam reg_data_t ERR_AXI_RULE = 32'h67;
  localparam int FERR_STATUS_MORE = 1;
  localparam logic [1:0] BURST_RESERVED = 2'd3;
  localparam int LEGAL_BETWEEN = 2;  // legal requests queued after each broken one

  virtual function string name();
    return "axi_rule_rfctl";
  endfunction

  function bit [AXI_ADDR_W-1:0] die_base(int d);
    return 64'h0000_0040_0000_0000 * 64'(unsigned'(d + 1));
  endfunction

  // A legal random request of die d (INCR, full beat size, at most 8 beats, ID 0..7).
  function dnb_axi_txn legal(int d, bit write);
    dnb_axi_txn t;
    t = new();
    if (write) begin
      t.randomize_write(die[d].cfg, die_base(d), 64'h4_0000, 8, dnb_axi_txn::ALLOW_INCR, 0, 7, 0);
    end else begin
      t.randomize_read(die[d].cfg, die_base(d), 64'h4_0000, 8, dnb_axi_txn::ALLOW_INCR, 0, 7);
    end
    return t;
  endfunction

  // A request of die d that breaks rule r and no other, made from a legal one.
  function dnb_axi_txn broken(int d, bit write, int r);
    dnb_axi_txn t;
    int bus_bytes;
    int max_size;
    bus_bytes = die[d].cfg.axi_data_w / 8;
    max_size = dnb_axi_txn::log2_int(bus_bytes);
    t = legal(d, write);
    t.lock = 1'b0;
    case (r)
      1: t.burst = BURST_RESERVED;
      2: begin  // WRAP of 3 beats from an aligned address
        t.burst = dnb_axi_txn::BURST_WRAP;
        t.len   = 8'd2;
        t.addr  = t.addr & ~unsigned'(AXI_ADDR_W'(bus_bytes - 1));
      end
      3: begin  // FIXED of 17 beats
        t.burst = dnb_axi_txn::BURST_FIXED;
        t.len   = 8'd16;
      end
      4: t.size = 3'(unsigned'(max_size + 1));
      default: begin  // INCR of 2 full beats from the last beat slot of a 4 KB page
        t.burst = dnb_axi_txn::BURST_INCR;
        t.size = 3'(unsigned'(max_size));
        t.len = 8'd1;
        t.addr[11:0] = 12'(unsigned'(dnb_axi_txn::PAGE_BYTES - bus_bytes));
      end
    endcase
    if (write) begin
      t.data.delete();
      t.strb.delete();
      t.wuser.delete();
      for (int b = 0; b < t.beats(); b++) begin
        bit [AXI_DATA_W-1:0] v;
        for (int w = 0; w < AXI_DATA_W / 32; w++) v[32*w+:32] = $urandom();
        if (die[d].cfg.axi_data_w < AXI_DATA_W) begin
          v = v & ((AXI_DATA_W'(1'b1) << die[d].cfg.axi_data_w) - 1);
        end
        t.data.push_back(v);
        t.strb.push_back(t.lane_mask(b, bus_bytes));
        t.wuser.push_back('0);
      end
    end
    if (dnb_ref_model::axi_rule(t.burst, t.len, t.size, t.addr, die[d].cfg.axi_data_w) != r) begin
      fail($sformatf("test fault: request meant to break rule %0d: %s", r, t.to_string()));
    end
    return t;
  endfunction

  // A legal write of at least 2 beats whose WLAST comes on its first beat (chapter "Protocol
  // layer", W5): framed by count, forwarded and answered by the partner, reported as rule 0.
  function dnb_axi_txn wlast_wrong(int d);
    dnb_axi_txn t;
    do t = legal(d, 1'b1); while (t.beats() < 2);
    t.wlast_beat = 0;
    return t;
  endfunction

  // Per die: the broken requests of one direction between legal ones; then the counter and the
  // first-error capture.
  task direction(bit write);
    string what;
    int expected;
    longint cnt_before[NUM_DIES];
    bit [TXN_ID_W-1:0] first_id[NUM_DIES];
    if (write) what = "writes";
    else what = "reads";
    expected = write ? NUM_RULES + 1 : NUM_RULES;
    foreach (die[d]) begin
      die[d].apb.write(REG_FERR_STATUS, 32'h3);
      read_counter(d, CNT_AXI_RULE_ERR, cnt_before[d]);
    end
    foreach (die[d]) begin
      for (int r = 1; r <= NUM_RULES; r++) begin
        dnb_axi_txn t;
        t = broken(d, write, r);
        if (r == 1) first_id[d] = t.id;
        mst[d].put(t);
        for (int i = 0; i < LEGAL_BETWEEN; i++) mst[d].put(legal(d, write));
      end
      if (write) mst[d].put(wlast_wrong(d));
    end
    wait_masters_idle(longint'(NUM_RULES * (LEGAL_BETWEEN + 1)) * 800 + 20_000);
    foreach (die[d]) begin
      longint after;
      reg_data_t st;
      reg_data_t code;
      reg_data_t ctx;
      read_counter(d, CNT_AXI_RULE_ERR, after);
      if (after - cnt_before[d] != expected) begin
        fail($sformatf(
             "die %s: CNT_AXI_RULE_ERR grew by %0d after the broken %s, expected %0d",
             die[d].name,
             after - cnt_before[d],
             what,
             expected
             ));
      end
      die[d].apb.read(REG_FERR_STATUS, st);
      die[d].apb.read(REG_FERR_CODE, code);
      die[d].apb.read(REG_FERR_CONTEXT, ctx);
      if (!st[FERR_STATUS_VALID] || !st[FERR_STATUS_MORE] || code[7:0] != ERR_AXI_RULE[7:0] ||
          ctx[3:0] != 4'd1 || ctx[4] != write || ctx[15:8] != 8'(first_id[d])) begin
        fail($sformatf(
             "die %s: FERR_STATUS 0x%0h CODE 0x%08h CONTEXT 0x%08h after broken %s, %s 0x%02h",
             die[d].name,
             st,
             code,
             ctx,
             what,
             "expected valid and MORE, ERR_AXI_RULE, rule 1, write bit, ID",
             first_id[d]
             ));
      end
      info($sformatf(
           "die %s: %0d broken %s answered locally, %0d reports counted",
           die[d].name,
           NUM_RULES,
           what,
           expected
           ), 0);
    end
  endtask

  virtual task body();
    traffic(10, 10);
    direction(1'b1);
    direction(1'b0);
    traffic(10, 10);
    expect_no_link_down("broken AXI requests");
  endtask

endclass
