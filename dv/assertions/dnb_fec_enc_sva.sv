// dnb_fec_enc_sva: bound checker of dnb_fec_enc.
//
// Checks: out_valid follows in_valid by exactly two advancing cycles (a shadow of the two valid
// bits: advance low holds them, flush clears them) and never appears otherwise; out_valid and
// out_flit hold while advance is low and no flush comes.
// Attached to every dnb_fec_enc by the bind at the end of this file.
module dnb_fec_enc_sva (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           advance,
    input logic                           flush,
    input logic                           in_valid,
    input logic                           out_valid,
    input logic [dnb_fec_pkg::FLIT_W-1:0] out_flit
);

  logic v1_q;
  logic v2_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
    end else if (advance) begin
      v1_q <= in_valid;
      v2_q <= v1_q;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == v2_q);

  a_hold :
  assert property (
      @(posedge clk) disable iff (!rst_n) out_valid && !advance && !flush |=> out_valid && $stable(
      out_flit
  ));

endmodule

bind dnb_fec_enc dnb_fec_enc_sva u_dnb_fec_enc_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .advance  (advance),
    .flush    (flush),
    .in_valid (in_valid),
    .out_valid(out_valid),
    .out_flit (out_flit)
);
