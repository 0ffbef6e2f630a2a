// tb_rr_arb: unit test of dnb_rr_arb (N = 1, 3, 8).
//
// Phases of random and client-style requests with random use of the grant, resets in the middle
// of traffic. Each harness compares the grant with its reference arbiter every cycle and checks
// the round-robin waiting bound; the test requires that the bound was reached (every requester
// of N = 8 really waited N - 1 grants at some point) and that enough grants were used.
module tb_rr_arb;

  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned HARNESSES = 3;

  logic        clk;
  logic        rst_n;
  logic        client_mode;
  int unsigned req_pct;
  int unsigned adv_pct;
  int unsigned cycle;

  int unsigned grants_used [HARNESSES];
  int unsigned max_wait    [HARNESSES];

  rr_arb_harness #(
      .N(1)
  ) u_h0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .client_mode(client_mode),
      .req_pct    (req_pct),
      .adv_pct    (adv_pct),
      .grants_used(grants_used[0]),
      .max_wait   (max_wait[0])
  );

  rr_arb_harness #(
      .N(3)
  ) u_h1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .client_mode(client_mode),
      .req_pct    (req_pct),
      .adv_pct    (adv_pct),
      .grants_used(grants_used[1]),
      .max_wait   (max_wait[1])
  );

  rr_arb_harness #(
      .N(8)
  ) u_h2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .client_mode(client_mode),
      .req_pct    (req_pct),
      .adv_pct    (adv_pct),
      .grants_used(grants_used[2]),
      .max_wait   (max_wait[2])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_rr_arb failed");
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
                           input int unsigned n);
    client_mode = client;
    req_pct     = rq;
    adv_pct     = adv;
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_for(input int unsigned n);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n       = 1'b0;
    cycle       = 0;
    client_mode = 1'b0;
    req_pct     = 0;
    adv_pct     = 0;
    reset_for(3);
    run_phase(1'b0, 30, 70, 3000);
    run_phase(1'b0, 80, 50, 3000);
    run_phase(1'b1, 50, 60, 4000);
    reset_for(2);
    run_phase(1'b1, 95, 100, 3000);
    run_phase(1'b1, 20, 30, 61);
    reset_for(1);
    run_phase(1'b1, 70, 80, 4000);
    run_phase(1'b0, 10, 90, 2000);
    if (max_wait[2] != 7) fail($sformatf("N=8 longest wait %0d, expected 7", max_wait[2]));
    if (max_wait[1] != 2) fail($sformatf("N=3 longest wait %0d, expected 2", max_wait[1]));
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (grants_used[i] < 5000)
        fail($sformatf("harness %0d used only %0d grants", i, grants_used[i]));
    end
    $display("TEST PASSED: tb_rr_arb, grants used %0d %0d %0d", grants_used[0], grants_used[1],
             grants_used[2]);
    $finish;
  end

endmodule
