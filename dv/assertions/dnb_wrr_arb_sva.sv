// dnb_wrr_arb_sva: bound checker of dnb_wrr_arb.
//
// Checks: grant one-hot or zero; grant only to a requester; some grant whenever a request is
//   present (work-conserving); advance only in a cycle with a grant; the turn holder one-hot or
//   zero; the round-robin mask always the positions above the holder; the remaining uses of a turn
//   below the largest weight; fairness: a requester that keeps requesting sees at most
//   (N - 1) * (2**WEIGHT_W - 1) used grants of others before its own (the bound that
//   dv/formal/dnb_wrr_arb.sby proves).
// Attached to every dnb_wrr_arb by the bind at the end of this file.
module dnb_wrr_arb_sva #(
    parameter int unsigned N = 4,
    parameter int unsigned WEIGHT_W = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [       N-1:0] req,
    input logic                advance,
    input logic [       N-1:0] gnt,
    input logic [       N-1:0] holder,
    input logic [       N-1:0] mask,
    input logic [WEIGHT_W-1:0] remaining
);

  function automatic logic [N-1:0] above(input logic [N-1:0] onehot);
    logic [N-1:0] result;
    logic         seen;
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      result[i] = seen;
      seen      = seen || onehot[i];
    end
    return result;
  endfunction

  a_gnt_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_gnt_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (gnt != '0));

  a_advance_with_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> (gnt != '0));

  a_holder_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(holder));

  a_mask_above_holder :
  assert property (@(posedge clk) disable iff (!rst_n) mask == above(holder));

  a_remaining_bound :
  assert property (@(posedge clk) disable iff (!rst_n) remaining != '1);

  // Fairness: per requester, the used grants of others since it started waiting (it requests and
  // its own grant was not used); cleared when it stops requesting or its grant is used.
  localparam int unsigned BOUND = (N - 1) * ((1 << WEIGHT_W) - 1);
  localparam int unsigned WAIT_W = $clog2(BOUND + 2) + 1;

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
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) <= BOUND);
  end

endmodule

bind dnb_wrr_arb dnb_wrr_arb_sva #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_dnb_wrr_arb_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .advance  (advance),
    .gnt      (gnt),
    .holder   (holder_q),
    .mask     (u_rr.mask_q),
    .remaining(remaining_q)
);
