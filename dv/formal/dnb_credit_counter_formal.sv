// dnb_credit_counter_formal: SymbiYosys harness of dnb_credit_counter (proof,
// dv/formal/dnb_credit_counter.sby).
//
// Function: drives every input freely (consume up to MAX_CONSUME), starts in reset and may reset
//   again at any cycle, and keeps an integer model of the pool written from chapter "Common
//   cells": load sets pool and count; otherwise count - consume + release, clipped to 0..pool in
//   saturate mode and flagged (sticky error) when outside in either mode. In non-saturate mode
//   the caller never takes the count outside the pool (it checks available first and the partner
//   returns only what it was given): that is assumed there, and the bound checker asserts it in
//   simulation. Proves that available never goes below zero (no wrap) or above the pool, equals
//   the model, and that error equals the model's flag.
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_credit_counter_sva.sv.
module dnb_credit_counter_formal #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned MAX_CONSUME = 1
) (
    // Clock and reset
    input logic                             clk,
    input logic                             rst_n,
    // Free stimulus
    input logic                             load,
    input logic [                WIDTH-1:0] load_value,
    input logic [$clog2(MAX_CONSUME+1)-1:0] consume,
    input logic                             release_valid,
    input logic [                WIDTH-1:0] release_count,
    input logic                             saturate
);

  // Model width: the count plus a release carry and a sign.
  localparam int unsigned MODEL_W = WIDTH + 2;

  logic        [  WIDTH-1:0] available;
  logic                      error;

  logic                      init_q = 1'b1;
  logic signed [MODEL_W-1:0] pool_m_q;
  logic signed [MODEL_W-1:0] avail_m_q;
  logic                      error_m_q;
  logic signed [MODEL_W-1:0] next_m;
  logic                      below;
  logic                      above;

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

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Model of the next count before clipping.
  always_comb begin
    next_m = avail_m_q - $signed(MODEL_W'(consume)) +
        (release_valid ? $signed(MODEL_W'(release_count)) : $signed(MODEL_W'(0)));
    below = (next_m < $signed(MODEL_W'(0)));
    above = (next_m > pool_m_q);
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    assume (32'(consume) <= MAX_CONSUME);
    // The non-saturate contract: a correct caller and partner.
    if (rst_n && !load && !saturate) assume (!below && !above);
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
      avail_m_q <= below ? $signed(MODEL_W'(0)) : (above ? pool_m_q : next_m);
      error_m_q <= error_m_q || below || above;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_model_in_pool : assert ((avail_m_q >= $signed(MODEL_W'(0))) && (avail_m_q <= pool_m_q));
      a_within_pool : assert ($signed(MODEL_W'(available)) <= pool_m_q);
      a_available : assert ($signed(MODEL_W'(available)) == avail_m_q);
      a_error : assert (error == error_m_q);
      // Strengthening so that k-induction closes: the pool register is not an output.
      l_pool : assert ($signed(MODEL_W'(u_dut.pool_q)) == pool_m_q);
    end
  end

endmodule
