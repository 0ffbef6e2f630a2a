// tb_rst_sync: unit test of dnb_rst_sync (STAGES 2 at 2.0 ns, STAGES 3 at 3.3 ns, STAGES 2 at
// 9.1 ns). Each harness checks asynchronous assertion and synchronous release against an edge
// count; the test requires many releases and some reset pulses shorter than one clock period.
module tb_rst_sync;

  localparam int unsigned HARNESSES = 3;

  logic        run;
  int unsigned releases    [HARNESSES];
  int unsigned short_pulses[HARNESSES];

  rst_sync_harness #(
      .STAGES   (2),
      .PERIOD_PS(2000)
  ) u_h0 (
      .run         (run),
      .releases    (releases[0]),
      .short_pulses(short_pulses[0])
  );

  rst_sync_harness #(
      .STAGES   (3),
      .PERIOD_PS(3300)
  ) u_h1 (
      .run         (run),
      .releases    (releases[1]),
      .short_pulses(short_pulses[1])
  );

  rst_sync_harness #(
      .STAGES   (2),
      .PERIOD_PS(9100)
  ) u_h2 (
      .run         (run),
      .releases    (releases[2]),
      .short_pulses(short_pulses[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_rst_sync failed");
  endtask

  initial begin
    #(10ms);
    fail("watchdog");
  end

  initial begin
    run = 1'b1;
    #(400us);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (releases[i] < 100) fail($sformatf("harness %0d: only %0d releases", i, releases[i]));
      if (short_pulses[i] < 10)
        fail($sformatf("harness %0d: only %0d short pulses", i, short_pulses[i]));
    end
    $display("TEST PASSED: tb_rst_sync, releases %0d %0d %0d", releases[0], releases[1],
             releases[2]);
    $finish;
  end

endmodule
