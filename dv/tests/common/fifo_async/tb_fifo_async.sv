// tb_fifo_async: unit test of dnb_fifo_async: DEPTH 4 fast to slow (2.0 -> 7.3 ns), DEPTH 8 slow
// to fast (6.1 -> 1.9 ns, 3 stages), DEPTH 16 with equal periods and a phase offset (2.0 ns,
// 0.7 ns), DEPTH 8 near-equal (2.0 -> 2.1 ns, 1100 bits), DEPTH 8 with equal periods (2.0 ns,
// offset 1.3 ns).
//
// Phases of random traffic (fill, drain, balanced, full rate), two resets in the middle of
// traffic (held for more than two periods of the slowest clock), then a drain. Each harness checks
// data order, the full and empty flags and their latency; the test requires that every FIFO was
// full and moved enough words and ends empty, and that the FIFOs between equal clocks (DEPTH 8 and
// 16) move one word per cycle at full rate.
module tb_fifo_async;

  localparam int unsigned HARNESSES = 5;

  logic        arst_n;
  int unsigned wr_pct;
  int unsigned rd_pct;
  int unsigned words_read[HARNESSES];
  int unsigned full_seen [HARNESSES];
  logic        empty     [HARNESSES];

  fifo_async_harness #(
      .WIDTH       (8),
      .DEPTH       (4),
      .WR_PERIOD_PS(2000),
      .RD_PERIOD_PS(7300)
  ) u_h0 (
      .arst_n    (arst_n),
      .wr_pct    (wr_pct),
      .rd_pct    (rd_pct),
      .words_read(words_read[0]),
      .full_seen (full_seen[0]),
      .empty     (empty[0])
  );

  fifo_async_harness #(
      .WIDTH       (32),
      .DEPTH       (8),
      .WR_PERIOD_PS(6100),
      .RD_PERIOD_PS(1900),
      .STAGES      (3)
  ) u_h1 (
      .arst_n    (arst_n),
      .wr_pct    (wr_pct),
      .rd_pct    (rd_pct),
      .words_read(words_read[1]),
      .full_seen (full_seen[1]),
      .empty     (empty[1])
  );

  fifo_async_harness #(
      .WIDTH       (16),
      .DEPTH       (16),
      .WR_PERIOD_PS(2000),
      .RD_PERIOD_PS(2000),
      .RD_PHASE_PS (700)
  ) u_h2 (
      .arst_n    (arst_n),
      .wr_pct    (wr_pct),
      .rd_pct    (rd_pct),
      .words_read(words_read[2]),
      .full_seen (full_seen[2]),
      .empty     (empty[2])
  );

  fifo_async_harness #(
      .WIDTH       (1100),
      .DEPTH       (8),
      .WR_PERIOD_PS(2000),
      .RD_PERIOD_PS(2100)
  ) u_h3 (
      .arst_n    (arst_n),
      .wr_pct    (wr_pct),
      .rd_pct    (rd_pct),
      .words_read(words_read[3]),
      .full_seen (full_seen[3]),
      .empty     (empty[3])
  );

  fifo_async_harness #(
      .WIDTH       (64),
      .DEPTH       (8),
      .WR_PERIOD_PS(2000),
      .RD_PERIOD_PS(2000),
      .RD_PHASE_PS (1300)
  ) u_h4 (
      .arst_n    (arst_n),
      .wr_pct    (wr_pct),
      .rd_pct    (rd_pct),
      .words_read(words_read[4]),
      .full_seen (full_seen[4]),
      .empty     (empty[4])
  );

  task automatic fail(input string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "tb_fifo_async failed");
  endtask

  initial begin
    #(10ms);
    fail("watchdog");
  end

  task automatic phase(input int unsigned wr, input int unsigned rd, input int unsigned us);
    wr_pct = wr;
    rd_pct = rd;
    repeat (us) #(1us);
  endtask

  initial begin
    int unsigned words_before[HARNESSES];
    // A falling edge at 1 ps, so that the reset synchronizers see the assertion.
    arst_n = 1'b1;
    wr_pct = 0;
    rd_pct = 0;
    #(1ps);
    arst_n = 1'b0;
    #(100ns);
    arst_n = 1'b1;
    phase(90, 20, 20);
    phase(20, 90, 20);
    phase(60, 60, 30);
    // Full rate: between equal clocks (harnesses 2 and 4, DEPTH 16 and 8) one word per cycle
    // after the first microsecond.
    phase(100, 100, 1);
    words_before[2] = words_read[2];
    words_before[4] = words_read[4];
    phase(100, 100, 19);
    if ((words_read[2] - words_before[2] < 9490) || (words_read[4] - words_before[4] < 9490)) begin
      fail($sformatf(
           "full rate: %0d and %0d words in 19 us (9500 cycles)",
           words_read[2] - words_before[2],
           words_read[4] - words_before[4]
           ));
    end
    // Reset in the middle of traffic, held for more than two periods of the slowest clock.
    arst_n = 1'b0;
    #(23ns);
    arst_n = 1'b1;
    phase(80, 50, 30);
    arst_n = 1'b0;
    #(51ns);
    arst_n = 1'b1;
    phase(95, 10, 10);
    phase(50, 70, 30);
    phase(0, 100, 2);
    for (int i = 0; i < int'(HARNESSES); i++) begin
      if (!empty[i]) fail($sformatf("harness %0d not drained", i));
      if (full_seen[i] < 10) fail($sformatf("harness %0d rarely full", i));
      if (words_read[i] < 1000)
        fail($sformatf("harness %0d: only %0d words since the reset", i, words_read[i]));
    end
    $display("TEST PASSED: tb_fifo_async, words since the last reset %0d %0d %0d %0d %0d",
             words_read[0], words_read[1], words_read[2], words_read[3], words_read[4]);
    $finish;
  end

endmodule
