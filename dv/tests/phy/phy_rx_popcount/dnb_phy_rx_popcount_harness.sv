// dnb_phy_rx_popcount_harness: one dnb_phy_rx_popcount instance with random vectors and its
// check.
//
// Function: drives in_valid (about 3 cycles in 4) and in_bits (random, all ones, all zeros, one
//   bit or one byte set, each pattern in turn or at random) and checks every result against the
//   number of ones of the vector sent 4 cycles earlier (chapter "Logical PHY": the count of the
//   end-of-ALIGN detection): out_valid exactly 4 cycles after each in_valid, and count equal to
//   $countones of that vector. Counts the checks and the largest count seen.
// Latency: the checker's reference pipeline is 4 cycles deep, as the unit's latency.
// Handshakes: none.
module dnb_phy_rx_popcount_harness #(
    parameter  int WIDTH   = 136,
    localparam int COUNT_W = $clog2(WIDTH + 1)
) (
    // Clock and reset
    input  logic clk,
    input  logic rst_n,
    // Results
    output int   checks,
    output int   errors,
    output int   max_count
);

  localparam int LATENCY = 4;

  logic               in_valid;
  logic [  WIDTH-1:0] in_bits;
  logic               out_valid;
  logic [COUNT_W-1:0] count;

  // Reference: the expected count and valid of each of the last LATENCY cycles.
  logic [LATENCY-1:0] exp_valid_q;
  int                 exp_count_q [LATENCY];
  // Checks start after the first reset (the unit's registers start random).
  logic               was_reset;

  dnb_phy_rx_popcount #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_bits  (in_bits),
      .out_valid(out_valid),
      .count    (count)
  );

  function automatic logic [WIDTH-1:0] pattern();
    logic [WIDTH-1:0] v;
    case ($urandom_range(
        5
    ))
      0: v = '1;
      1: v = '0;
      2: begin
        v = '0;
        v[$urandom_range(WIDTH-1)] = 1'b1;
      end
      3: begin
        v = '1;
        v[$urandom_range(WIDTH-1)] = 1'b0;
      end
      default: begin
        for (int i = 0; i < WIDTH; i++) v[i] = 1'($urandom_range(1));
      end
    endcase
    return v;
  endfunction

  initial begin
    checks = 0;
    errors = 0;
    max_count = 0;
    in_valid = 1'b0;
    in_bits = '0;
    was_reset = 1'b0;
  end

  always @(negedge clk) begin
    in_valid <= ($urandom_range(3) != 0);
    in_bits  <= pattern();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_valid_q <= '0;
      was_reset   <= 1'b1;
    end else if (was_reset) begin
      if (out_valid !== exp_valid_q[LATENCY-1]) begin
        errors++;
        $display("TEST FAILED: popcount WIDTH %0d: out_valid %b, expected %b", WIDTH, out_valid,
                 exp_valid_q[LATENCY-1]);
      end else if (out_valid) begin
        checks++;
        if (int'(count) > max_count) max_count = int'(count);
        if (int'(count) != exp_count_q[LATENCY-1]) begin
          errors++;
          $display("TEST FAILED: popcount WIDTH %0d: count %0d, expected %0d", WIDTH, count,
                   exp_count_q[LATENCY-1]);
        end
      end
      exp_valid_q <= {exp_valid_q[LATENCY-2:0], in_valid};
      for (int i = LATENCY - 1; i > 0; i--) exp_count_q[i] <= exp_count_q[i-1];
      exp_count_q[0] <= $countones(in_bits);
    end
  end

endmodule
