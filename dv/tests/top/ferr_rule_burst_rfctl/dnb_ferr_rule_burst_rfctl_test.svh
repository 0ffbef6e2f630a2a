// ferr_rule_burst_rfctl: AXI rule errors of consecutive aclk cycles reach the first-error count
// one by one (chapter "Register map", "First-error capture": every error after the captured one
// adds one to FERR_MORE_COUNT). RF-control pair, link never enabled, so die A answers every read
// locally. Die A re-arms the capture (FERR_STATUS written 3), then ten reads with the reserved
// burst type (ARBURST 3, ARLEN 0, rule 1 of chapter "Protocol layer", section "AXI rule checks")
// are handed over on s_axi in ten consecutive aclk cycles (checked on the port: ARVALID and
// ARREADY high in each). Checks: every read answered SLVERR locally with one beat (scoreboard,
// reference model); CNT_AXI_RULE_ERR grew by 10; FERR_STATUS VALID and MORE; FERR_CODE
// ERR_AXI_RULE from the protocol source with the first read's context (rule 1, read, its ID);
// FERR_MORE_COUNT 9.
class dnb_ferr_rule_burst_rfctl_test extends dnb_regs_top_test_base;

  localparam int READS = 10;
  localparam int CNT_AXI_RULE_ERR = 15;  // counter index
  localparam reg_data_t ERR_AXI_RULE = 32'h67;
  localparam int SRC_PROTOCOL = 3;
  localparam int FERR_STATUS_MORE = 1;
  localparam logic [1:0] BURST_RESERVED = 2'd3;

  int hs_cycles[$];  // aclk cycles (port count) of the AR handshakes of die A

  virtual function string name();
    return "ferr_rule_burst_rfctl";
  endfunction

  virtual task configure();
    super.configure();
    mst[DIE_A].ar_gap_pct = 0;
    mst[DIE_A].max_rd_outstanding = 64;
    mst[DIE_A].rready_pct = 100;
  endtask

  // The link stays down: both dies only leave reset; the model keeps the link not usable.
  virtual task bring_up();
    foreach (die[d]) die[d].wait_reset_done();
  endtask

  // AR handshakes on die A's s_axi, in cycles of the port's clock.
  task watch_ar();
    int c;
    c = 0;
    forever begin
      @(die[DIE_A].s_axi.mon_cb);
      c++;
      if (die[DIE_A].s_axi.mon_cb.arvalid === 1'b1 &&
          die[DIE_A].s_axi.mon_cb.arready === 1'b1) begin
        hs_cycles.push_back(c);
      end
    end
  endtask

  virtual task body();
    longint cnt_before;
    longint cnt_after;
    reg_data_t st;
    reg_data_t code;
    reg_data_t ctx;
    reg_data_t more;
    bit [TXN_ID_W-1:0] first_id;
    die[DIE_A].apb.write(REG_FERR_STATUS, 32'h3);
    read_counter(DIE_A, CNT_AXI_RULE_ERR, cnt_before);
    die[DIE_A].apb.read(REG_FERR_STATUS, st);
    if (st != 0) fail($sformatf("die A: FERR_STATUS 0x%0h after the re-arm", st));
    fork
      watch_ar();
    join_none
    for (int i = 0; i < READS; i++) begin
      dnb_axi_txn t;
      t = new();
      t.randomize_read(die[DIE_A].cfg, 64'h0000_0040_0000_0000, 64'h4_0000, 1,
                       dnb_axi_txn::ALLOW_INCR, 0, 7);
      t.burst = BURST_RESERVED;
      t.len   = 8'd0;
      t.lock  = 1'b0;
      if (dnb_ref_model::axi_rule(
              t.burst, t.len, t.size, t.addr, die[DIE_A].cfg.axi_data_w
          ) != 1) begin
        fail($sformatf("test fault: read meant to break rule 1: %s", t.to_string()));
      end
      if (i == 0) first_id = t.id;
      mst[DIE_A].put(t);
    end
    wait_masters_idle(20_000);
    // The reports cross to lclk and the capture counts them within a few hundred cycles.
    die[DIE_A].wait_lclk(200);
    if (hs_cycles.size() != READS || hs_cycles[READS-1] - hs_cycles[0] != READS - 1) begin
      fail($sformatf(
           "the %0d reads were not handed over in %0d consecutive aclk cycles (%0d handshakes %p)",
           READS,
           READS,
           hs_cycles.size(),
           hs_cycles
           ));
    end
    read_counter(DIE_A, CNT_AXI_RULE_ERR, cnt_after);
    die[DIE_A].apb.read(REG_FERR_STATUS, st);
    die[DIE_A].apb.read(REG_FERR_CODE, code);
    die[DIE_A].apb.read(REG_FERR_CONTEXT, ctx);
    die[DIE_A].apb.read(R_FERR_MORE_COUNT, more);
    info($sformatf(
         "die A: CNT_AXI_RULE_ERR +%0d, FERR_STATUS 0x%0h, FERR_CODE 0x%0h, %s 0x%0h, %s %0d",
         cnt_after - cnt_before,
         st,
         code,
         "FERR_CONTEXT",
         ctx,
         "FERR_MORE_COUNT",
         more
         ), 0);
    if (cnt_after - cnt_before != READS) begin
      fail($sformatf(
           "die A: CNT_AXI_RULE_ERR grew by %0d, expected %0d", cnt_after - cnt_before, READS));
    end
    if (!st[FERR_STATUS_VALID] || !st[FERR_STATUS_MORE] || code[7:0] != ERR_AXI_RULE[7:0] ||
        int'(code[9:8]) != SRC_PROTOCOL || ctx[3:0] != 4'd1 || ctx[4] != 1'b0 ||
        ctx[15:8] != 8'(first_id)) begin
      fail($sformatf(
           "die A: FERR_STATUS 0x%0h CODE 0x%0h CONTEXT 0x%0h, expected VALID and MORE, %s 0x%0h",
           st,
           code,
           ctx,
           "ERR_AXI_RULE from the protocol source, rule 1, read, ID",
           first_id
           ));
    end
    if (more != reg_data_t'(READS - 1)) begin
      fail($sformatf(
           "die A: FERR_MORE_COUNT %0d after %0d rule errors, expected %0d", more, READS, READS - 1
           ));
    end
  endtask

endclass
