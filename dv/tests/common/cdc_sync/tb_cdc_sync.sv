// tb_cdc_sync: unit test of dnb_cdc_sync (WIDTH 1 / STAGES 2 at 2.0 ns, WIDTH 6 / STAGES 3 with
// reset value 6'h2a at 3.3 ns, WIDTH 16 / STAGES 2 at 7.7 ns, input changing faster than clk).
// Each harness checks q against its model every cycle; two resets in the middle of the run; the
// test requires that q of every instance changed many times.
module tb_cdc_sync;

  localparam int unsigned HARNESSES = 3;

  logic        rst_req;
  int unsigned q_changes[HARNESSES];

  cdc_sync_harness #(
      .WIDTH    (1),
      .STAGES   (2),
      .PERIOD_PS(2000)
  ) u_h0 (
      .rst_req  (rst_req),
      .q_changes(q_changes[0])
  );

  cdc_sync_harness #(
      .WIDTH      (6),
      .STAGES     (3),
      .RESET_VALUE(6'h2a),
      .PERIOD_PS  (3300)
  ) u_h1 (
      .rst_req  (rst_req),
      .q_changes(q_changes[1])
  );

  cdc_sync_harness #(
      .WIDTH      (16),
      .STAGES     (2),
      .PERIOD_PS  (7700),
      .CHANGE_ODDS(80)
  ) u_h2 (
      .rst_req  (rst_req),
      .q_changes(q_changes[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_cdc_sync failed");
  endtask

  // Watchdog on simulated time.
  initial begin
    #(5ms);
    fail("watchdog");
  end

  initial begin
    rst_req = 1'b1;
    #(40ns);
    rst_req = 1'b0;
    #(3us);
    rst_req = 1'b1;
    #(31ns);
    rst_req = 1'b0;
    #(4us);
    rst_req = 1'b1;
    #(50ns);
    rst_req = 1'b0;
    #(3us);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (q_changes[i] < 200)
        fail($sformatf("harness %0d: q changed only %0d times", i, q_changes[i]));
    end
    $display("TEST PASSED: tb_cdc_sync, q changes %0d %0d %0d", q_changes[0], q_changes[1],
             q_changes[2]);
    $finish;
  end

endmodule
