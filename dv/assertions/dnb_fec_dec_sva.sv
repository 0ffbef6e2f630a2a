// dnb_fec_dec_sva: bound checker of dnb_fec_dec.
//
// Checks: out_valid exactly five cycles after in_valid and never otherwise (no flit lost or
//   made up, reset excepted); per codeword, corrected and uncorrectable never both; the flit's
//   uncorrectable flag is the OR of the codewords' and the count is the number corrected.
// Attached to every dnb_fec_dec by the bind at the end of this file.
module dnb_fec_dec_sva (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           out_valid,
    input logic [dnb_fec_pkg::NUM_CW-1:0] out_corrected,
    input logic [dnb_fec_pkg::NUM_CW-1:0] out_uncorr_cw,
    input logic                           out_uncorrectable,
    input logic [dnb_fec_pkg::CW_IDX_W:0] out_corr_count
);

  localparam int LATENCY = 5;
  localparam int COUNT_W = dnb_fec_pkg::CW_IDX_W + 1;

  a_in_to_out :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);

  a_out_from_in :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

  a_fix_or_flag :
  assert property (
      @(posedge clk) disable iff (!rst_n) out_valid |-> (out_corrected & out_uncorr_cw) == '0);

  a_flag_is_or :
  assert property (
      @(posedge clk) disable iff (!rst_n) out_valid |-> out_uncorrectable == (out_uncorr_cw != '0));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_corr_count == COUNT_W'(unsigned'($countones(
      out_corrected
  ))));

endmodule

bind dnb_fec_dec dnb_fec_dec_sva u_dnb_fec_dec_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .out_valid        (out_valid),
    .out_corrected    (out_corrected),
    .out_uncorr_cw    (out_uncorr_cw),
    .out_uncorrectable(out_uncorrectable),
    .out_corr_count   (out_corr_count)
);
