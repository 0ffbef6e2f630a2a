// rst_sync_harness: one dnb_rst_sync with its own clock and an asynchronous reset input that
// changes on a 173 ps grid, never at a clock edge, with low pulses from well under one clock
// period to many periods.
//
// Checks: rst_n is low 1 ps after rst_async_n falls (asynchronous assertion); rst_n rises only at
// a rising clock edge and only with rst_async_n high; it rises exactly at the STAGES-th rising
// edge after rst_async_n rose, and not before (edge count). Counts releases for the test.
module rst_sync_harness #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned PERIOD_PS = 2000
) (
    input  logic        run,
    output int unsigned releases,
    output int unsigned short_pulses
);

  localparam int unsigned HALF_PS = PERIOD_PS / 2;

  logic clk;
  logic rst_async_n;
  logic rst_n;

  dnb_rst_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_n      (rst_n)
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: rst_sync S%0d P%0d: %s", STAGES, PERIOD_PS, msg);
    $fatal(1, "rst_sync check failed");
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PS * 1ps) clk = !clk;
  end

  // Reset input: held low for a random number of 173 ps steps, then high for a random number.
  initial begin
    int unsigned steps;
    // A falling edge at 1 ps: the flops start random and see the assertion as an edge.
    rst_async_n = 1'b1;
    #(1ps);
    rst_async_n = 1'b0;
    forever begin
      steps = rst_async_n ? $urandom_range(400, 20) : $urandom_range(60, 1);
      repeat (steps) #(173ps);
      while (($time % 64'(HALF_PS)) == 0) #(173ps);
      if (run) begin
        if (!rst_async_n && (steps * 173 < PERIOD_PS)) short_pulses <= short_pulses + 1;
        rst_async_n = !rst_async_n;
      end
    end
  end

  // Asynchronous assertion
  always @(negedge rst_async_n) begin
    #(1ps);
    if (rst_n !== 1'b0) fail("rst_n not low 1 ps after rst_async_n fell");
  end

  // Edge count since the release of rst_async_n
  int unsigned edges_since_release;
  time         last_clk_rise;

  always @(posedge clk) begin
    last_clk_rise = $time;
    if (rst_async_n) edges_since_release = edges_since_release + 1;
  end

  always @(posedge rst_async_n) begin
    edges_since_release = 0;
  end

  always @(posedge rst_n) begin
    if (!rst_async_n) fail("rst_n rose while rst_async_n is low");
    if (last_clk_rise != $time) fail("rst_n rose away from a clock edge");
    if (edges_since_release != STAGES) begin
      fail($sformatf("rst_n rose at edge %0d after the release", edges_since_release));
    end
    releases <= releases + 1;
  end

  // Mid-cycle: rst_n low while fewer than STAGES edges have passed since the release.
  always @(negedge clk) begin
    if ($time == 0) begin
      // Power-up: the initial values settle at time 0.
    end else if (!rst_async_n || (edges_since_release < STAGES)) begin
      if (rst_n !== 1'b0) fail("rst_n high too early");
    end else if (rst_n !== 1'b1) begin
      fail("rst_n still low after STAGES edges");
    end
  end

  initial begin
    releases            = 0;
    short_pulses        = 0;
    edges_since_release = 0;
    last_clk_rise       = 0;
  end

endmodule
