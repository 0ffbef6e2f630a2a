// credit_counter_harness: drives one dnb_credit_counter and checks it against an integer model
// written from the cell's specification.
//
// Every cycle the harness checks available and error (pre-edge values) against the model, applies
// the inputs of the cycle to the model (load wins; else available - consume + release, with
// underflow/overflow setting the sticky error and, in saturate mode, clipping to 0 or the pool)
// and picks the inputs of the next cycle. In non-saturate mode it behaves like a correct caller
// (consume <= available, release never beyond the pool); in saturate mode it also sends
// violating steps with probability bad_pct. release_count is random while release_valid is low.
module credit_counter_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned MAX_CONSUME = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        saturate,
    input  int unsigned bad_pct,
    input  int unsigned load_pct,
    output int unsigned clip_low,
    output int unsigned clip_high,
    output int unsigned at_zero,
    output int unsigned at_pool
);

  localparam int unsigned CONSUME_W = $clog2(MAX_CONSUME + 1);
  localparam longint MODULUS = longint'(1) << WIDTH;
  localparam longint MAX_C = longint'(MAX_CONSUME);

  logic                 load;
  logic [    WIDTH-1:0] load_value;
  logic [CONSUME_W-1:0] consume;
  logic                 release_valid;
  logic [    WIDTH-1:0] release_count;
  logic [    WIDTH-1:0] available;
  logic                 error;

  dnb_credit_counter #(
      .WIDTH      (WIDTH),
      .MAX_CONSUME(MAX_CONSUME)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .load_value   (load_value),
      .consume      (consume),
      .release_valid(release_valid),
      .release_count(release_count),
      .saturate     (saturate),
      .available    (available),
      .error        (error)
  );

  longint model_pool;
  longint model_avail;
  bit     model_error;

  task automatic fail(input string msg);
    $display("TEST FAILED: credit_counter W%0d C%0d: %s", WIDTH, MAX_CONSUME, msg);
    $fatal(1, "credit_counter check failed");
  endtask

  function automatic longint rand_upto(input longint hi);
    return (hi <= 0) ? 0 : longint'($urandom_range(unsigned'(32'(hi))));
  endfunction

  always @(posedge clk) begin
    longint sum;
    longint c;
    longint r;
    if (!rst_n) begin
      model_pool  = 0;
      model_avail = 0;
      model_error = 0;
      load          <= 1'b0;
      load_value    <= '0;
      consume       <= '0;
      release_valid <= 1'b0;
      release_count <= '0;
    end else begin
      // Check outputs against the model state of this cycle.
      if (longint'(available) != model_avail) begin
        fail($sformatf("available %0d, expected %0d", available, model_avail));
      end
      if (error != model_error) begin
        fail($sformatf("error %0b, expected %0b", error, model_error));
      end
      if (model_avail == 0) at_zero <= at_zero + 1;
      if (model_avail == model_pool) at_pool <= at_pool + 1;
      // Apply this cycle's inputs.
      if (load) begin
        model_pool  = longint'(load_value);
        model_avail = longint'(load_value);
        model_error = 0;
      end else begin
        sum = model_avail - longint'(consume) + (release_valid ? longint'(release_count) : 0);
        if (sum < 0) begin
          model_error = 1;
          if (saturate) clip_low <= clip_low + 1;
          model_avail = saturate ? 0 : (sum + MODULUS) % MODULUS;
        end else if (sum > model_pool) begin
          model_error = 1;
          if (saturate) clip_high <= clip_high + 1;
          model_avail = saturate ? model_pool : sum % MODULUS;
        end else begin
          model_avail = sum;
        end
      end
      // Next cycle's inputs.
      load       <= ($urandom_range(99) < load_pct);
      // Small pools half of the time, so that both bounds are reached often.
      load_value <= ($urandom_range(1) == 1) ? WIDTH'($urandom_range(7)) : WIDTH'($urandom);
      if (saturate && ($urandom_range(99) < bad_pct)) begin
        // Violating step: either too much consumed or too much released.
        c = rand_upto(MAX_C);
        r = ($urandom_range(1) == 1) ? rand_upto(1) : rand_upto(MODULUS - 1);
      end else begin
        c = rand_upto((model_avail < MAX_C) ? model_avail : MAX_C);
        r = rand_upto(model_pool - model_avail + c);
        // Favour small releases so that the count wanders instead of jumping to the pool.
        if ($urandom_range(3) != 0) r = (r < 2) ? r : rand_upto(2);
      end
      consume <= unsigned'(CONSUME_W'(c));
      if ($urandom_range(1) == 1) begin
        release_valid <= 1'b1;
        release_count <= unsigned'(WIDTH'(r));
      end else begin
        release_valid <= 1'b0;
        release_count <= WIDTH'($urandom);
      end
    end
  end

  initial begin
    clip_low  = 0;
    clip_high = 0;
    at_zero   = 0;
    at_pool   = 0;
  end

endmodule
