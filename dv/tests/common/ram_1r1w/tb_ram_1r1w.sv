// tb_ram_1r1w: unit test of dnb_ram_1r1w. Built twice: plain (behavioural arrays) and, in the
// ram_1r1w_macro test, with DNB_RAM_MACROS and the ASAP7 macro models (arrays over 4,096 bits
// built from register-file tiles). Shapes: write-data buffer 128 x 1152, ingress bank 64 x 1100,
// reorder buffer 128 x 1030, a multi-row tiling with a partial row (300 x 100), a single tile
// (100 x 50), the first size above the flop limit (241 x 17 = 4,097 bits) and a flop array
// (32 x 8), over all four combinations of RDATA_HOLD and COLLISION_OLD_DATA.
module tb_ram_1r1w;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned HARNESSES = 7;

  logic        clk;
  int unsigned checks          [HARNESSES];
  int unsigned hold_checks     [HARNESSES];
  int unsigned collision_checks[HARNESSES];

  // Expected tiles (dnb_asap7_ram_pkg ids): 1 = fakeregfile_64x64, 2 = fakeregfile_128x64;
  // -1 = flops.
  ram_1r1w_harness #(
      .WIDTH(1152),
      .DEPTH(128),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(18),
      .EXPECT_ROWS(1)
  ) u_h0 (
      .clk             (clk),
      .checks          (checks[0]),
      .hold_checks     (hold_checks[0]),
      .collision_checks(collision_checks[0])
  );

  ram_1r1w_harness #(
      .WIDTH(1100),
      .DEPTH(64),
      .EXPECT_MACRO_ID(1),
      .EXPECT_COLS(18),
      .EXPECT_ROWS(1)
  ) u_h1 (
      .clk             (clk),
      .checks          (checks[1]),
      .hold_checks     (hold_checks[1]),
      .collision_checks(collision_checks[1])
  );

  ram_1r1w_harness #(
      .WIDTH(1030),
      .DEPTH(128),
      .RDATA_HOLD(1'b0),
      .COLLISION_OLD_DATA(1'b0),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(17),
      .EXPECT_ROWS(1)
  ) u_h2 (
      .clk             (clk),
      .checks          (checks[2]),
      .hold_checks     (hold_checks[2]),
      .collision_checks(collision_checks[2])
  );

  ram_1r1w_harness #(
      .WIDTH(100),
      .DEPTH(300),
      .COLLISION_OLD_DATA(1'b0),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(2),
      .EXPECT_ROWS(3)
  ) u_h3 (
      .clk             (clk),
      .checks          (checks[3]),
      .hold_checks     (hold_checks[3]),
      .collision_checks(collision_checks[3])
  );

  ram_1r1w_harness #(
      .WIDTH(50),
      .DEPTH(100),
      .RDATA_HOLD(1'b0),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(1),
      .EXPECT_ROWS(1)
  ) u_h4 (
      .clk             (clk),
      .checks          (checks[4]),
      .hold_checks     (hold_checks[4]),
      .collision_checks(collision_checks[4])
  );

  ram_1r1w_harness #(
      .WIDTH(17),
      .DEPTH(241),
      .EXPECT_MACRO_ID(2),
      .EXPECT_COLS(1),
      .EXPECT_ROWS(2)
  ) u_h5 (
      .clk             (clk),
      .checks          (checks[5]),
      .hold_checks     (hold_checks[5]),
      .collision_checks(collision_checks[5])
  );

  ram_1r1w_harness #(
      .WIDTH(8),
      .DEPTH(32),
      .RDATA_HOLD(1'b0),
      .COLLISION_OLD_DATA(1'b0)
  ) u_h6 (
      .clk             (clk),
      .checks          (checks[6]),
      .hold_checks     (hold_checks[6]),
      .collision_checks(collision_checks[6])
  );

  // Harnesses with RDATA_HOLD and with COLLISION_OLD_DATA set.
  localparam bit HOLD[HARNESSES] = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  localparam bit OLD_DATA[HARNESSES] = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0};

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_ram_1r1w failed");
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
      if (HOLD[i] && (hold_checks[i] < 1000)) begin
        fail($sformatf("harness %0d: only %0d hold checks", i, hold_checks[i]));
      end
      if (OLD_DATA[i] && (collision_checks[i] < 500)) begin
        fail($sformatf("harness %0d: only %0d collision checks", i, collision_checks[i]));
      end
    end
`ifdef DNB_RAM_MACROS
    $display("TEST PASSED: tb_ram_1r1w (macro path), read checks %0d %0d %0d %0d %0d %0d %0d",
             checks[0], checks[1], checks[2], checks[3], checks[4], checks[5], checks[6]);
`else
    $display("TEST PASSED: tb_ram_1r1w (behavioural), read checks %0d %0d %0d %0d %0d %0d %0d",
             checks[0], checks[1], checks[2], checks[3], checks[4], checks[5], checks[6]);
`endif
    $finish;
  end

endmodule
