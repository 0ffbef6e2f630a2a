// tb_cdc_handshake: unit test of dnb_cdc_handshake, fast to slow (2.0 -> 7.3 ns, 64 bits), slow
// to fast (6.1 -> 1.9 ns, 3 stages, 8 bits) and near-equal (2.0 -> 2.1 ns, 130 bits) clocks.
//
// Random valid and ready, two resets in the middle of traffic (held for more than two periods of
// the slowest clock), a quiet period at the end after which nothing may be in flight. Each harness
// checks every word, the one-in-flight rule and both latency bounds.
module tb_cdc_handshake;

  localparam int unsigned HARNESSES = 3;

  logic        arst_n;
  int unsigned src_pct;
  int unsigned dst_pct;
  int unsigned delivered[HARNESSES];
  logic        idle     [HARNESSES];

  cdc_handshake_harness #(
      .WIDTH        (64),
      .SRC_PERIOD_PS(2000),
      .DST_PERIOD_PS(7300)
  ) u_h0 (
      .arst_n   (arst_n),
      .src_pct  (src_pct),
      .dst_pct  (dst_pct),
      .delivered(delivered[0]),
      .idle     (idle[0])
  );

  cdc_handshake_harness #(
      .WIDTH        (8),
      .SRC_PERIOD_PS(6100),
      .DST_PERIOD_PS(1900),
      .STAGES       (3)
  ) u_h1 (
      .arst_n   (arst_n),
      .src_pct  (src_pct),
      .dst_pct  (dst_pct),
      .delivered(delivered[1]),
      .idle     (idle[1])
  );

  cdc_handshake_harness #(
      .WIDTH        (130),
      .SRC_PERIOD_PS(2000),
      .DST_PERIOD_PS(2100)
  ) u_h2 (
      .arst_n   (arst_n),
      .src_pct  (src_pct),
      .dst_pct  (dst_pct),
      .delivered(delivered[2]),
      .idle     (idle[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_cdc_handshake failed");
  endtask

  initial begin
    #(10ms);
    fail("watchdog");
  end

  initial begin
    // A falling edge at 1 ps, so that the reset synchronizers see the assertion.
    arst_n  = 1'b1;
    src_pct = 0;
    dst_pct = 0;
    #(1ps);
    arst_n = 1'b0;
    #(100ns);
    arst_n  = 1'b1;
    src_pct = 80;
    dst_pct = 80;
    #(40us);
    src_pct = 100;
    dst_pct = 20;
    #(20us);
    arst_n = 1'b0;
    #(23ns);
    arst_n  = 1'b1;
    src_pct = 30;
    dst_pct = 100;
    #(40us);
    arst_n = 1'b0;
    #(51ns);
    arst_n  = 1'b1;
    src_pct = 100;
    dst_pct = 100;
    #(40us);
    src_pct = 0;
    #(200ns);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (!idle[i]) fail($sformatf("harness %0d: word still in flight", i));
      if (delivered[i] < 300)
        fail($sformatf("harness %0d: only %0d words since the reset", i, delivered[i]));
    end
    $display("TEST PASSED: tb_cdc_handshake, words since the last reset %0d %0d %0d", delivered[0],
             delivered[1], delivered[2]);
    $finish;
  end

endmodule
