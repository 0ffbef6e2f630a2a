// tb_event_merge_burst: dnb_event_merge with its default backlog, two inputs, as the top level
// merges the message-error and credit-error pulses of two units. Stimulus: six random trains in
// which both inputs pulse in every cycle (as a bridge's event output does while its pending count
// drains, beside a unit reporting in every cycle), 20 to 150 cycles each (at most 900 cycles of
// both in all, within the backlog), separated by random quiet gaps and single pulses. Check: one
// output pulse per input pulse in all (chapter "Register map": a counter counts every event), and
// no output pulse once every input pulse has drained.
module tb_event_merge_burst;

  localparam int unsigned INPUTS = 2;
  localparam int unsigned PERIOD_PS = 2000;
  localparam int unsigned TRAINS = 6;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic   [INPUTS-1:0] evt_in = '0;
  logic                evt_out;
  longint              pulses_in = 0;
  longint              pulses_out = 0;

  initial forever #((PERIOD_PS / 2) * 1ps) clk = !clk;

  dnb_event_merge #(
      .INPUTS(INPUTS)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .evt_in (evt_in),
      .evt_out(evt_out)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      pulses_in += longint'($countones(evt_in));
      pulses_out += longint'(evt_out);
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: tb_event_merge_burst: %s", msg);
    $fatal(1, "tb_event_merge_burst check failed");
  endtask

  task automatic drive(logic [INPUTS-1:0] v, int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      evt_in <= v;
    end
  endtask

  initial begin
    int unsigned longest;
    longest = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned t = 0; t < TRAINS; t++) begin
      int unsigned len;
      len = $urandom_range(150, 20);
      if (len > longest) longest = len;
      drive('1, len);
      // A gap shorter than the train: the backlog does not drain in between.
      drive('0, $urandom_range(len / 2, 1));
      drive(INPUTS'($urandom_range(2, 1)), $urandom_range(10, 1));
    end
    drive('0, 1);
    repeat (TRAINS * 150 + 10) @(posedge clk);
    $display("tb_event_merge_burst: %0d input pulses, %0d output pulses (longest train %0d)",
             pulses_in, pulses_out, longest);
    if (evt_out !== 1'b0) fail("output still pulsing after every input pulse drained");
    if (pulses_out != pulses_in) begin
      fail($sformatf("%0d output pulses for %0d input pulses", pulses_out, pulses_in));
    end
    $display("TEST PASSED: tb_event_merge_burst");
    $finish;
  end

endmodule
