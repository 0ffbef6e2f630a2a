// wrr_arb_harness: drives one dnb_wrr_arb and checks its grant every cycle against a reference
// weighted round-robin arbiter written from the cell's specification.
//
// Reference: the current holder keeps the grant while it requests and has used fewer than its
// turn size (max(weight, 1), taken when the turn starts); otherwise the first requester after the
// holder (wrapping around) wins and starts a new turn. Requests are client style (held until the
// grant is used) or random; weights change at random moments (new_weights pulses). The harness
// also checks the waiting bound of a requester that keeps requesting: at most (N - 1) turns of
// the largest size, (N - 1) * (2**WEIGHT_W - 1) used grants of others.
module wrr_arb_harness #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 3
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        client_mode,
    input  int unsigned req_pct,
    input  int unsigned adv_pct,
    input  int unsigned weight_change_pct,
    output int unsigned grants_used,
    output int unsigned long_turns,
    output int unsigned max_wait
);

  localparam int unsigned MAX_WEIGHT = (1 << WEIGHT_W) - 1;

  logic [N-1:0]               req;
  logic [N-1:0][WEIGHT_W-1:0] weight;
  logic                       advance;
  logic [N-1:0]               gnt;

  dnb_wrr_arb #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .weight (weight),
      .advance(advance),
      .gnt    (gnt)
  );

  // Reference state
  int unsigned holder;
  bit          holder_valid;
  int unsigned used;
  int unsigned turn_size;
  int unsigned waited       [N];

  task automatic fail(input string msg);
    $display("TEST FAILED: wrr_arb N%0d W%0d: %s", N, WEIGHT_W, msg);
    $fatal(1, "wrr_arb check failed");
  endtask

  function automatic bit holder_keeps(input logic [N-1:0] r);
    return holder_valid && r[holder] && (used < turn_size);
  endfunction

  function automatic logic [N-1:0] reference_grant(input logic [N-1:0] r);
    logic [N-1:0] g;
    int unsigned start;
    int unsigned idx;
    g = '0;
    if (holder_keeps(r)) begin
      g[holder] = 1'b1;
    end else begin
      start = holder_valid ? holder : N - 1;
      for (int unsigned k = 1; k <= N; k++) begin
        idx = (start + k) % N;
        if (r[idx]) begin
          g[idx] = 1'b1;
          break;
        end
      end
    end
    return g;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (gnt !== reference_grant(req)) begin
        fail($sformatf(
             "req %b holder %0d used %0d/%0d: gnt %b, expected %b",
             req,
             holder,
             used,
             turn_size,
             gnt,
             reference_grant(
                 req
             )
             ));
      end
    end
    advance = rst_n && (gnt != '0) && ($urandom_range(99) < adv_pct);
  end

  always @(posedge clk) begin
    int unsigned w;
    if (!rst_n) begin
      holder_valid = 0;
      holder       = 0;
      used         = 0;
      turn_size    = 0;
      for (int unsigned i = 0; i < N; i++) waited[i] = 0;
      req <= '0;
    end else begin
      if (advance) begin
        grants_used <= grants_used + 1;
        for (int unsigned i = 0; i < N; i++) begin
          if (gnt[i]) begin
            if (holder_keeps(req)) begin
              used = used + 1;
              if (used > 2) long_turns <= long_turns + 1;
            end else begin
              w            = 32'(weight[i]);
              holder       = i;
              holder_valid = 1;
              used         = 1;
              turn_size    = (w == 0) ? 1 : w;
            end
            waited[i] = 0;
          end
        end
        for (int unsigned i = 0; i < N; i++) begin
          if (!gnt[i] && req[i]) begin
            waited[i] = waited[i] + 1;
            if (waited[i] > max_wait) max_wait <= waited[i];
            if (waited[i] > (N - 1) * MAX_WEIGHT) begin
              fail($sformatf("requester %0d waited %0d used grants", i, waited[i]));
            end
          end
        end
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (client_mode) begin
          if ((req[i] && advance && gnt[i]) || !req[i]) begin
            req[i] <= ($urandom_range(99) < req_pct);
          end
        end else begin
          req[i] <= ($urandom_range(99) < req_pct);
          waited[i] = 0;
        end
      end
      if ($urandom_range(999) < weight_change_pct) begin
        for (int unsigned i = 0; i < N; i++) weight[i] <= WEIGHT_W'($urandom);
      end
    end
  end

  initial begin
    grants_used = 0;
    long_turns  = 0;
    max_wait    = 0;
    advance     = 1'b0;
    for (int unsigned i = 0; i < N; i++) weight[i] = WEIGHT_W'(i);
  end

endmodule
