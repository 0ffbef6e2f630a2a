// cdc_sync_harness: one dnb_cdc_sync with its own clock; d changes at random times that never
// coincide with a clock edge (a 137 ps grid that skips the edges). A model shift register of the
// values of d seen at each rising edge gives the expected q (STAGES edges later); checked
// mid-cycle. Reset loads RESET_VALUE into the model as well. The harness counts the changes of q
// so that the test can require activity.
module cdc_sync_harness #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter int unsigned PERIOD_PS = 2000,
    parameter int unsigned CHANGE_ODDS = 20
) (
    input  logic        rst_req,
    output int unsigned q_changes
);

  localparam int unsigned HALF_PS = PERIOD_PS / 2;

  logic             clk;
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;

  dnb_cdc_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  logic [WIDTH-1:0] model      [STAGES];
  logic [WIDTH-1:0] q_previous;

  task automatic fail(input string msg);
    $display("TEST FAILED: cdc_sync W%0d S%0d: %s", WIDTH, STAGES, msg);
    $fatal(1, "cdc_sync check failed");
  endtask

  initial begin
    clk = 1'b0;
    forever #(HALF_PS * 1ps) clk = !clk;
  end

  // Reset request from the test, applied synchronously in this clock domain.
  always @(negedge clk) begin
    rst_n <= !rst_req;
  end

  // Asynchronous input: every 137 ps d may change (probability 1 in CHANGE_ODDS), never at a
  // clock edge of this harness.
  initial begin
    d = '0;
    forever begin
      #(137ps);
      if (($time % 64'(HALF_PS) != 0) && ($urandom_range(CHANGE_ODDS - 1) == 0)) begin
        d = WIDTH'($urandom);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < STAGES; i++) model[i] <= RESET_VALUE;
    end else begin
      model[0] <= d;
      for (int unsigned i = 1; i < STAGES; i++) model[i] <= model[i-1];
    end
  end

  bit started;
  always @(negedge clk) begin
    if (started && (q !== model[STAGES-1])) begin
      fail($sformatf("q %h, expected %h", q, model[STAGES-1]));
    end
    if (q !== q_previous) q_changes <= q_changes + 1;
    q_previous <= q;
  end

  // The model holds known values after the first edge in reset.
  always @(posedge clk) begin
    if (!rst_n) started <= 1'b1;
  end

  initial begin
    q_changes = 0;
    started   = 1'b0;
  end

endmodule
