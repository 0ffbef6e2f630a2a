// tb_clk_gate: unit test of dnb_clk_gate (behavioural model, or the ASAP7 cell model when the
// file list defines DNB_ASAP7_CELLS).
//
// clk runs at 2.0 ns. en comes from a flop on clk (changes right after the rising edge) and in
// some phases also glitches: it changes at random times inside the clk-high phase and is put back
// before the falling edge, and in other phases it changes at random times in the clk-low phase.
// test_en is random per phase. Expected: at every rising edge of clk, gclk rises if and only if
// en || test_en held just before that edge; gclk changes only at clk edges (no glitch, no
// shortened pulse); gclk is low while clk is low. A counter on gclk must match the count of
// enabled edges.
module tb_clk_gate;

  localparam int unsigned CYCLES = 20000;

  logic        clk;
  logic        en;
  logic        test_en;
  logic        gclk;
  logic        en_expected;
  int unsigned gclk_edges;
  int unsigned enabled_edges;
  int unsigned cycle;
  time         last_clk_rise;
  time         last_clk_fall;
  int unsigned glitch_mode;

  dnb_clk_gate u_dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_clk_gate failed");
  endtask

  initial begin
    clk = 1'b0;
    forever #(1ns) clk = !clk;
  end

  always @(posedge clk) last_clk_rise = $time;
  always @(negedge clk) last_clk_fall = $time;

`ifdef DNB_ASAP7_CELLS
  // The ASAP7 cell must be the one in use (this reference does not compile otherwise).
  always @(posedge clk) begin
    #(10ps);
    if (u_dut.u_icg.GCLK !== gclk) fail("gclk is not driven by the ASAP7 clock-gating cell");
  end
  localparam string IMPLEMENTATION = "ASAP7 cell ICGx1_ASAP7_75t_R";
`else
  localparam string IMPLEMENTATION = "behavioural latch model";
`endif

  // Reference: the enable held just before the rising edge.
  always @(posedge clk) begin
    en_expected = en || test_en;
    if (en_expected) enabled_edges = enabled_edges + 1;
    cycle = cycle + 1;
  end

  always @(posedge gclk) gclk_edges = gclk_edges + 1;

  // gclk may rise only with clk and fall only with clk (checked 1 ps later, once the clk edge
  // has been recorded). Time 0 is power-up, where the initial values settle.
  always @(posedge gclk) begin
    time rise_time;
    rise_time = $time;
    #(1ps);
    if ((rise_time != 0) && (last_clk_rise != rise_time))
      fail($sformatf("gclk rose at %0t without clk", rise_time));
  end

  always @(negedge gclk) begin
    time fall_time;
    fall_time = $time;
    #(1ps);
    if ((fall_time != 0) && (last_clk_fall != fall_time))
      fail($sformatf("gclk fell at %0t without clk", fall_time));
  end

  // Level checks shortly after each clk edge.
  always @(posedge clk) begin
    #(10ps);
    if (gclk !== en_expected)
      fail($sformatf("gclk %b after the rising edge, expected %b", gclk, en_expected));
  end

  always @(negedge clk) begin
    #(10ps);
    if (gclk !== 1'b0) fail("gclk high while clk is low");
  end

  // Enable from a flop on clk.
  always @(posedge clk) begin
    en <= ($urandom_range(1) == 1);
  end

  // Glitches: mode 1 changes en inside the clk-high phase and restores it before the falling
  // edge (no effect allowed); mode 2 changes it at random times in the clk-low phase (the last
  // value before the rising edge counts).
  always @(posedge clk) begin
    logic saved;
    if (glitch_mode == 1) begin
      #(200ps);
      saved = en;
      en = !en;
      #(300ps);
      en = !en;
      #(100ps);
      en = saved;
    end else if (glitch_mode == 2) begin
      #(1300ps);
      en = !en;
      if ($urandom_range(1) == 1) begin
        #(300ps);
        en = !en;
      end else begin
        #(500ps);
        en = !en;
      end
    end
  end

  initial begin
    gclk_edges    = 0;
    enabled_edges = 0;
    cycle         = 0;
    glitch_mode   = 0;
    test_en       = 1'b0;
    en            = 1'b0;
    repeat (4) @(negedge clk);
    gclk_edges    = 0;
    enabled_edges = 0;
    for (int phase = 0; phase < 12; phase++) begin
      glitch_mode = unsigned'(phase % 3);
      test_en     = (phase % 4 == 3);
      repeat (CYCLES / 12) @(negedge clk);
    end
    if (gclk_edges != enabled_edges) begin
      fail($sformatf("%0d gclk edges, %0d enabled clk edges", gclk_edges, enabled_edges));
    end
    if ((enabled_edges < CYCLES / 4) || (enabled_edges > CYCLES * 3 / 4 + CYCLES / 6)) begin
      fail($sformatf("implausible enable count %0d", enabled_edges));
    end
    $display("TEST PASSED: tb_clk_gate (%s), %0d gated edges of %0d", IMPLEMENTATION, gclk_edges,
             cycle);
    $finish;
  end

  initial begin
    #(1ms);
    fail("watchdog");
  end

endmodule
