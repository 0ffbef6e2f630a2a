// tb_cdc_pulse: unit test of dnb_cdc_pulse, fast to slow (2.0 -> 7.3 ns), slow to fast (6.1 ->
// 1.9 ns, 3 stages) and near-equal (2.0 -> 2.1 ns) clocks.
//
// Random pulse spacing down to the cell's minimum, two resets in the middle of traffic (held for
// several periods of the slowest clock), then a quiet period after which every sent pulse must
// have been received. Each harness checks count, width and latency of every pulse.
module tb_cdc_pulse;

  localparam int unsigned HARNESSES = 3;

  logic        arst_n;
  logic        enable;
  int unsigned gap_max;
  int unsigned received[HARNESSES];
  logic        idle    [HARNESSES];

  cdc_pulse_harness #(
      .SRC_PERIOD_PS(2000),
      .DST_PERIOD_PS(7300)
  ) u_h0 (
      .arst_n  (arst_n),
      .enable  (enable),
      .gap_max (gap_max),
      .received(received[0]),
      .idle    (idle[0])
  );

  cdc_pulse_harness #(
      .SRC_PERIOD_PS(6100),
      .DST_PERIOD_PS(1900),
      .STAGES       (3)
  ) u_h1 (
      .arst_n  (arst_n),
      .enable  (enable),
      .gap_max (gap_max),
      .received(received[1]),
      .idle    (idle[1])
  );

  cdc_pulse_harness #(
      .SRC_PERIOD_PS(2000),
      .DST_PERIOD_PS(2100)
  ) u_h2 (
      .arst_n  (arst_n),
      .enable  (enable),
      .gap_max (gap_max),
      .received(received[2]),
      .idle    (idle[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_cdc_pulse failed");
  endtask

  initial begin
    #(10ms);
    fail("watchdog");
  end

  initial begin
    // A falling edge at 1 ps, so that the reset synchronizers see the assertion.
    arst_n = 1'b1;
    enable = 1'b0;
    #(1ps);
    arst_n  = 1'b0;
    gap_max = 5;
    #(100ns);
    arst_n = 1'b1;
    #(50ns);
    enable = 1'b1;
    #(40us);
    gap_max = 0;
    #(20us);
    // Reset in the middle of traffic, held for more than two periods of the slowest clock.
    arst_n = 1'b0;
    #(23ns);
    arst_n  = 1'b1;
    gap_max = 20;
    #(40us);
    arst_n = 1'b0;
    #(51ns);
    arst_n  = 1'b1;
    gap_max = 3;
    #(30us);
    enable = 1'b0;
    #(200ns);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (!idle[i]) fail($sformatf("harness %0d: pulses sent but not received", i));
      if (received[i] < 300)
        fail($sformatf("harness %0d: only %0d pulses since the reset", i, received[i]));
    end
    $display("TEST PASSED: tb_cdc_pulse, pulses since the last reset %0d %0d %0d", received[0],
             received[1], received[2]);
    $finish;
  end

endmodule
