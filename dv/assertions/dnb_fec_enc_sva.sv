// dnb_fec_enc_sva: bound checker of dnb_fec_enc.
//
// Checks: out_valid exactly two cycles after in_valid and never otherwise (reset excepted).
// Attached to every dnb_fec_enc by the bind at the end of this file.
module dnb_fec_enc_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  localparam int LATENCY = 2;

  a_in_to_out :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

endmodule

bind dnb_fec_enc dnb_fec_enc_sva u_dnb_fec_enc_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
