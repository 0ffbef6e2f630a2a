// tb_ram_1p: unit test of dnb_ram_1p. Built twice: plain (behavioural arrays) and, in the
// ram_1p_macro test, with DNB_RAM_MACROS and the ASAP7 macro models (arrays over 4,096 bits built
// from macro tiles). Shapes: the retry buffers of both configurations (64 x 2048, 16 x 512),
// multi-row tilings with partial rows (300 x 39 on 128x64 macros, 3000 x 39 on 2048x39 macros),
// a two-column tile (50 x 100), flop arrays (64 x 16 and the 4,096-bit boundary 64 x 64), with
// and without RDATA_HOLD. Each harness checks every read against its model.
module tb_ram_1p;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned HARNESSES = 7;

  logic        clk;
  int unsigned checks     [HARNESSES];
  int unsigned hold_checks[HARNESSES];

  // Expected tiles (dnb_asap7_ram_pkg ids): 0 = fakeram7_64x256, 2 = fakeram7_128x64,
  // 8 = fakeram7_2048x39; -1 = flops.
  ram_1p_harness #(
      .WIDTH(2048),
      .DEPTH(64),
      .EXPECT_MACRO_ID(0),
      .EXPECT_COLS(8),
      .EXPECT_ROWS(1)
  ) u_h0 (
      .clk        (clk),
      .checks     (checks[0]),
      .hold_checks(hold_checks[0])
  );

  ram_1p_harness #(
      .WIDTH(512),
      .DEPTH(16),
      .EXPECT_MACRO_ID(0),
      .EXPECT_COLS(2),
      .EXPECT_ROWS(1)
  ) u_h1 (
      .clk        (clk),
      .checks     (checks[1]),
      .hold_checks(hold_checks[1])
  );

  ram_1p_harness #(
      .WIDTH(39),
      .DEPTH(300),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(1),
      .EXPECT_ROWS(3)
  ) u_h2 (
      .clk        (clk),
      .checks     (checks[2]),
      .hold_checks(hold_checks[2])
  );

  ram_1p_harness #(
      .WIDTH(100),
      .DEPTH(50),
      .RDATA_HOLD(1'b0),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(2),
      .EXPECT_ROWS(1)
  ) u_h3 (
      .clk        (clk),
      .checks     (checks[3]),
      .hold_checks(hold_checks[3])
  );

  ram_1p_harness #(
      .WIDTH(16),
      .DEPTH(64),
      .RDATA_HOLD(1'b0)
  ) u_h4 (
      .clk        (clk),
      .checks     (checks[4]),
      .hold_checks(hold_checks[4])
  );

  ram_1p_harness #(
      .WIDTH(39),
      .DEPTH(3000),
      .RDATA_HOLD(1'b0),
      .EXPECT_MACRO_ID(8),
      .EXPECT_COLS(1),
      .EXPECT_ROWS(2)
  ) u_h5 (
      .clk        (clk),
      .checks     (checks[5]),
      .hold_checks(hold_checks[5])
  );

  ram_1p_harness #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_h6 (
      .clk        (clk),
      .checks     (checks[6]),
      .hold_checks(hold_checks[6])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_ram_1p failed");
  endtask

  initial begin
    clk = 1'b0;
    forever #(1ns) clk = !clk;
  end

  initial begin
    #(100ms);
    fail("watchdog");
  end

  initial begin
    repeat (CYCLES) @(negedge clk);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (checks[i] < 1000) fail($sformatf("harness %0d: only %0d read checks", i, checks[i]));
    end
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if ((i != 3) && (i != 4) && (i != 5) && (hold_checks[i] < 1000)) begin
        fail($sformatf("harness %0d: only %0d hold checks", i, hold_checks[i]));
      end
    end
`ifdef DNB_RAM_MACROS
    $display("TEST PASSED: tb_ram_1p (macro path), read checks %0d %0d %0d %0d %0d %0d %0d",
             checks[0], checks[1], checks[2], checks[3], checks[4], checks[5], checks[6]);
`else
    $display("TEST PASSED: tb_ram_1p (behavioural), read checks %0d %0d %0d %0d %0d %0d %0d",
             checks[0], checks[1], checks[2], checks[3], checks[4], checks[5], checks[6]);
`endif
    $finish;
  end

endmodule
