// tb_credit_counter: unit test of dnb_credit_counter (WIDTH 8 / MAX_CONSUME 2, WIDTH 4 /
// MAX_CONSUME 3, WIDTH 12 / MAX_CONSUME 1).
//
// Non-saturate phases with a correct caller (the bound checker asserts the bounds), saturate
// phases with violating steps, occasional loads, and resets in the middle of traffic. Each harness
// checks available and error against its model every cycle; the test requires that the count
// reached 0 and the pool and that both clip directions were exercised.
module tb_credit_counter;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HARNESSES = 3;

  logic        clk;
  logic        rst_n;
  logic        saturate;
  int unsigned bad_pct;
  int unsigned load_pct;
  int unsigned cycle;

  int unsigned clip_low [HARNESSES];
  int unsigned clip_high[HARNESSES];
  int unsigned at_zero  [HARNESSES];
  int unsigned at_pool  [HARNESSES];

  credit_counter_harness #(
      .WIDTH      (8),
      .MAX_CONSUME(2)
  ) u_h0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .saturate (saturate),
      .bad_pct  (bad_pct),
      .load_pct (load_pct),
      .clip_low (clip_low[0]),
      .clip_high(clip_high[0]),
      .at_zero  (at_zero[0]),
      .at_pool  (at_pool[0])
  );

  credit_counter_harness #(
      .WIDTH      (4),
      .MAX_CONSUME(3)
  ) u_h1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .saturate (saturate),
      .bad_pct  (bad_pct),
      .load_pct (load_pct),
      .clip_low (clip_low[1]),
      .clip_high(clip_high[1]),
      .at_zero  (at_zero[1]),
      .at_pool  (at_pool[1])
  );

  credit_counter_harness #(
      .WIDTH      (12),
      .MAX_CONSUME(1)
  ) u_h2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .saturate (saturate),
      .bad_pct  (bad_pct),
      .load_pct (load_pct),
      .clip_low (clip_low[2]),
      .clip_high(clip_high[2]),
      .at_zero  (at_zero[2]),
      .at_pool  (at_pool[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_credit_counter failed");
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

  // Mode changes happen together with a load so that a new phase starts from a known pool.
  task automatic run_phase(input logic sat, input int unsigned bad, input int unsigned ld,
                           input int unsigned n);
    saturate = sat;
    bad_pct  = bad;
    load_pct = ld;
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned n);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n    = 1'b0;
    cycle    = 0;
    saturate = 1'b0;
    bad_pct  = 0;
    load_pct = 0;
    reset_for(3);
    run_phase(1'b0, 0, 100, 1);
    run_phase(1'b0, 0, 1, 6000);
    run_phase(1'b1, 5, 1, 4000);
    run_phase(1'b1, 40, 2, 3000);
    reset_for(2);
    run_phase(1'b0, 0, 100, 1);
    run_phase(1'b0, 0, 1, 5000);
    run_phase(1'b1, 20, 0, 97);
    reset_for(1);
    run_phase(1'b1, 10, 1, 4000);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (clip_low[i] == 0) fail($sformatf("harness %0d never clipped at 0", i));
      if (clip_high[i] == 0) fail($sformatf("harness %0d never clipped at the pool", i));
      if (at_zero[i] < 10) fail($sformatf("harness %0d rarely at 0", i));
      if (at_pool[i] < 10) fail($sformatf("harness %0d rarely at the pool", i));
    end
    $display("TEST PASSED: tb_credit_counter, clips %0d/%0d %0d/%0d %0d/%0d", clip_low[0],
             clip_high[0], clip_low[1], clip_high[1], clip_low[2], clip_high[2]);
    $finish;
  end

endmodule
