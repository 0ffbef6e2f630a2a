// dnb_tb_phy_rx_popcount: unit test of dnb_phy_rx_popcount, the pipelined population count of
// the logical PHY receiver's end-of-ALIGN detection.
//
// Widths: 18 (RF-control: 16 data lanes and 2 spares), 136 (Baseband-DFE: two modules of 64 data
// lanes and 4 spares), 8 (one group) and 33 (a partial group). Each harness drives random,
// all-ones, all-zeros and single-bit vectors with gaps in in_valid and checks every count and the
// 4-cycle latency against $countones of the vector sent; a reset in the middle empties the
// pipeline. Passes when every check holds, each width has at least 5,000 checks and reached its
// full count WIDTH; a cycle watchdog ends a run that never finishes.
module dnb_tb_phy_rx_popcount;

  localparam int CYCLES = 20000;
  localparam int MIN_CHECKS = 5000;
  localparam longint WATCHDOG_CYCLES = 100000;
  localparam int NW = 4;
  localparam int WIDTHS[NW] = '{18, 136, 8, 33};

  logic   clk;
  logic   rst_n;
  int     checks   [NW];
  int     errors   [NW];
  int     max_count[NW];
  longint cycle;

  for (genvar w = 0; w < NW; w++) begin : g_h
    dnb_phy_rx_popcount_harness #(
        .WIDTH(WIDTHS[w])
    ) u_h (
        .clk      (clk),
        .rst_n    (rst_n),
        .checks   (checks[w]),
        .errors   (errors[w]),
        .max_count(max_count[w])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1ns clk = !clk;
  end

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int fails;
    rst_n = 1'b1;
    #2ns rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);
    fails = 0;
    for (int w = 0; w < NW; w++) begin
      $display("popcount WIDTH %0d: %0d checks, %0d errors, largest count %0d", WIDTHS[w],
               checks[w], errors[w], max_count[w]);
      if (errors[w] != 0 || checks[w] < MIN_CHECKS || max_count[w] != WIDTHS[w]) fails++;
    end
    if (fails == 0) $display("TEST PASSED: phy_rx_popcount");
    else $display("TEST FAILED: %0d widths with errors, too few checks or no full count", fails);
    $finish;
  end

endmodule
