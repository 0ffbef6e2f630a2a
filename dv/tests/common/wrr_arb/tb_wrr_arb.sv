// tb_wrr_arb: unit test of dnb_wrr_arb (N = 1 / WEIGHT_W = 2, N = 4 / 3, N = 8 / 4).
//
// Phases of client-style and random requests, weights that change while turns are running
// (including weight 0), random use of the grant and resets in the middle of traffic. Each harness
// compares the grant with its reference arbiter every cycle and checks the waiting bound; the
// test requires that turns of more than two uses happened and that enough grants were used.
module tb_wrr_arb;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HARNESSES = 3;

  logic        clk;
  logic        rst_n;
  logic        client_mode;
  int unsigned req_pct;
  int unsigned adv_pct;
  int unsigned weight_change_pct;
  int unsigned cycle;

  int unsigned grants_used       [HARNESSES];
  int unsigned long_turns        [HARNESSES];
  int unsigned max_wait          [HARNESSES];

  wrr_arb_harness #(
      .N       (1),
      .WEIGHT_W(2)
  ) u_h0 (
      .clk              (clk),
      .rst_n            (rst_n),
      .client_mode      (client_mode),
      .req_pct          (req_pct),
      .adv_pct          (adv_pct),
      .weight_change_pct(weight_change_pct),
      .grants_used      (grants_used[0]),
      .long_turns       (long_turns[0]),
      .max_wait         (max_wait[0])
  );

  wrr_arb_harness #(
      .N       (4),
      .WEIGHT_W(3)
  ) u_h1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .client_mode      (client_mode),
      .req_pct          (req_pct),
      .adv_pct          (adv_pct),
      .weight_change_pct(weight_change_pct),
      .grants_used      (grants_used[1]),
      .long_turns       (long_turns[1]),
      .max_wait         (max_wait[1])
  );

  wrr_arb_harness #(
      .N       (8),
      .WEIGHT_W(4)
  ) u_h2 (
      .clk              (clk),
      .rst_n            (rst_n),
      .client_mode      (client_mode),
      .req_pct          (req_pct),
      .adv_pct          (adv_pct),
      .weight_change_pct(weight_change_pct),
      .grants_used      (grants_used[2]),
      .long_turns       (long_turns[2]),
      .max_wait         (max_wait[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_wrr_arb failed");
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

  task automatic run_phase(input logic client, input int unsigned rq, input int unsigned adv,
                           input int unsigned wchange, input int unsigned n);
    client_mode       = client;
    req_pct           = rq;
    adv_pct           = adv;
    weight_change_pct = wchange;
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned n);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n             = 1'b0;
    cycle             = 0;
    client_mode       = 1'b0;
    req_pct           = 0;
    adv_pct           = 0;
    weight_change_pct = 0;
    reset_for(3);
    run_phase(1'b1, 90, 90, 0, 3000);
    run_phase(1'b1, 60, 60, 5, 4000);
    run_phase(1'b0, 40, 70, 20, 3000);
    reset_for(2);
    run_phase(1'b1, 100, 100, 2, 3000);
    run_phase(1'b1, 30, 50, 50, 53);
    reset_for(1);
    run_phase(1'b1, 80, 75, 10, 4000);
    run_phase(1'b0, 85, 95, 1, 2000);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (grants_used[i] < 5000)
        fail($sformatf("harness %0d used only %0d grants", i, grants_used[i]));
      if (long_turns[i] < 100) fail($sformatf("harness %0d had few long turns", i));
    end
    $display("TEST PASSED: tb_wrr_arb, grants used %0d %0d %0d, longest waits %0d %0d %0d",
             grants_used[0], grants_used[1], grants_used[2], max_wait[0], max_wait[1], max_wait[2]);
    $finish;
  end

endmodule
