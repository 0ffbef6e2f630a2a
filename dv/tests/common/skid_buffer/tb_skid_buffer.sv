// tb_skid_buffer: unit test of dnb_skid_buffer (WIDTH 1, 33 and 128).
//
// Phases of random traffic and backpressure, two resets in the middle of traffic, a full-rate
// phase that must move one word per cycle, and a drain. Each harness checks its buffer against a
// two-entry queue model every cycle; the test requires each buffer to have been full (skid in
// use) and to have moved enough words.
module tb_skid_buffer;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HARNESSES = 3;

  logic        clk;
  logic        rst_n;
  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned cycle;

  int unsigned words_out  [HARNESSES];
  int unsigned full_cycles[HARNESSES];
  int unsigned model_size [HARNESSES];

  skid_buffer_harness #(
      .WIDTH(1)
  ) u_h0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_pct     (in_pct),
      .out_pct    (out_pct),
      .words_out  (words_out[0]),
      .full_cycles(full_cycles[0]),
      .model_size (model_size[0])
  );

  skid_buffer_harness #(
      .WIDTH(33)
  ) u_h1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_pct     (in_pct),
      .out_pct    (out_pct),
      .words_out  (words_out[1]),
      .full_cycles(full_cycles[1]),
      .model_size (model_size[1])
  );

  skid_buffer_harness #(
      .WIDTH(128)
  ) u_h2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_pct     (in_pct),
      .out_pct    (out_pct),
      .words_out  (words_out[2]),
      .full_cycles(full_cycles[2]),
      .model_size (model_size[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_skid_buffer failed");
  endtask

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
    end
  end

  task automatic run_phase(input int unsigned in_p, input int unsigned out_p, input int unsigned n);
    in_pct  = in_p;
    out_pct = out_p;
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned n);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned words_before[HARNESSES];
    rst_n   = 1'b0;
    cycle   = 0;
    in_pct  = 0;
    out_pct = 0;
    reset_for(3);
    run_phase(70, 50, 3000);
    run_phase(100, 30, 1000);
    run_phase(30, 100, 1000);
    run_phase(90, 60, 41);
    reset_for(2);
    run_phase(50, 50, 3000);
    run_phase(100, 100, 10);
    for (int i = 0; i < int'(HARNESSES); i++) words_before[i] = words_out[i];
    run_phase(100, 100, 1000);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (words_out[i] - words_before[i] != 1000) begin
        fail($sformatf(
             "harness %0d moved %0d words in 1000 full-rate cycles",
             i,
             words_out[i] - words_before[i]
             ));
      end
    end
    run_phase(100, 10, 13);
    reset_for(1);
    run_phase(80, 80, 3000);
    run_phase(0, 100, 10);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (model_size[i] != 0) fail($sformatf("harness %0d not drained", i));
      if (full_cycles[i] < 10) fail($sformatf("harness %0d skid register rarely used", i));
      if (words_out[i] < 5000) fail($sformatf("harness %0d moved only %0d words", i, words_out[i]));
    end
    $display("TEST PASSED: tb_skid_buffer, words out %0d %0d %0d", words_out[0], words_out[1],
             words_out[2]);
    $finish;
  end

endmodule
