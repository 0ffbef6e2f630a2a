// dnb_rr_arb_sva: bound checker of dnb_rr_arb.
//
// Checks: grant one-hot or zero; grant only to a requester; some grant whenever a request is
//   present (work-conserving); advance only in a cycle with a grant (the user's side); fairness:
//   a requester that keeps requesting sees at most N - 1 used grants of others before its own
//   (the bound that dv/formal/dnb_rr_arb.sby proves).
// Attached to every dnb_rr_arb by the bind at the end of this file.
module dnb_rr_arb_sva #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] gnt
);

  a_gnt_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_gnt_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (gnt != '0));

  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (gnt != '0));

  // Fairness: per requester, the used grants of others since it started waiting (it requests and
  // its own grant was not used); cleared when it stops requesting or its grant is used.
  localparam int unsigned WAIT_W = $clog2(N + 1) + 1;

  for (genvar i = 0; i < N; i++) begin : g_wait
    logic [WAIT_W-1:0] wait_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || (advance && gnt[i])) begin
        wait_q <= '0;
      end else if (advance && (gnt != '0)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_fairness :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= N - 1);
  end

endmodule

bind dnb_rr_arb dnb_rr_arb_sva #(
    .N(N)
) u_dnb_rr_arb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .gnt    (gnt)
);
