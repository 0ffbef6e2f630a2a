// dnb_credit_counter_sva: bound checker of dnb_credit_counter.
//
// Checks: consume never above MAX_CONSUME; in non-saturate mode the applied change never takes
//   the count below 0 or above the pool; available never above the pool (both modes); in saturate
//   mode a clipped change sets the error flag; the error flag is sticky until load; available and
//   error equal an integer model of the pool written from chapter "Common cells" (load, then
//   count - consume + release, clipped to 0..pool in saturate mode), so the count never wraps
//   below zero (the properties that dv/formal/dnb_credit_counter.sby proves).
// Attached to every dnb_credit_counter by the bind at the end of this file.
module dnb_credit_counter_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned MAX_CONSUME = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             load,
    input logic [                WIDTH-1:0] load_value,
    input logic [$clog2(MAX_CONSUME+1)-1:0] consume,
    input logic                             release_valid,
    input logic [                WIDTH-1:0] release_count,
    input logic                             saturate,
    input logic                             underflow,
    input logic                             overflow,
    input logic [                WIDTH-1:0] pool,
    input logic [                WIDTH-1:0] available,
    input logic                             error
);

  a_consume_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(consume) <= MAX_CONSUME);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (!load && !saturate) |-> !underflow);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (!load && !saturate) |-> !overflow);

  a_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n) available <= pool);

  a_clip_flags_error :
  assert property (
      @(posedge clk) disable iff (!rst_n) (!load && saturate && (underflow || overflow)) |=> error);

  a_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) (error && !load) |=> error);

  // Integer model of the pool: one sign and one carry bit wider than the count.
  localparam int unsigned MODEL_W = WIDTH + 2;

  logic signed [MODEL_W-1:0] pool_m_q;
  logic signed [MODEL_W-1:0] avail_m_q;
  logic                      error_m_q;
  logic signed [MODEL_W-1:0] next_m;
  logic                      below_m;
  logic                      above_m;

  always_comb begin
    next_m = avail_m_q - $signed(MODEL_W'(consume)) +
        (release_valid ? $signed(MODEL_W'(release_count)) : $signed(MODEL_W'(0)));
    below_m = (next_m < $signed(MODEL_W'(0)));
    above_m = (next_m > pool_m_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_m_q  <= $signed(MODEL_W'(0));
      avail_m_q <= $signed(MODEL_W'(0));
      error_m_q <= 1'b0;
    end else if (load) begin
      pool_m_q  <= $signed(MODEL_W'(load_value));
      avail_m_q <= $signed(MODEL_W'(load_value));
      error_m_q <= 1'b0;
    end else begin
      avail_m_q <= (saturate && below_m) ? $signed(
          MODEL_W'(0)
      ) : ((saturate && above_m) ? pool_m_q : next_m);
      error_m_q <= error_m_q || below_m || above_m;
    end
  end

  a_model_available :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(MODEL_W'(available)) == avail_m_q);

  a_model_error :
  assert property (@(posedge clk) disable iff (!rst_n) error == error_m_q);

endmodule

bind dnb_credit_counter dnb_credit_counter_sva #(
    .WIDTH      (WIDTH),
    .MAX_CONSUME(MAX_CONSUME)
) u_dnb_credit_counter_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (load),
    .load_value   (load_value),
    .consume      (consume),
    .release_valid(release_valid),
    .release_count(release_count),
    .saturate     (saturate),
    .underflow    (underflow),
    .overflow     (overflow),
    .pool         (pool_q),
    .available    (available_q),
    .error        (error_q)
);
