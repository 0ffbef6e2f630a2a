// dnb_rr_arb_formal: SymbiYosys harness of dnb_rr_arb (proof, dv/formal/dnb_rr_arb.sby).
//
// Function: drives req and advance freely, starts in reset and may reset again at any cycle.
//   Proves that the grant is one-hot or zero, goes only to a requester, is non-zero whenever a
//   request is present, and that a requester that keeps requesting sees at most N - 1 used grants
//   (gnt && advance) of others before its own: the fairness bound of chapter "Common cells".
//   The tracked requester is any one, fixed for the run (a register that holds its free initial
//   value).
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_rr_arb_sva.sv.
module dnb_rr_arb_formal #(
    parameter int unsigned N = 3
) (
    // Clock and reset
    input logic         clk,
    input logic         rst_n,
    // Free stimulus
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = $clog2(N + 1) + 1;

  logic [     N-1:0] gnt;
  logic              init_q = 1'b1;
  logic [ IDX_W-1:0] track_q;
  logic [WAIT_W-1:0] wait_q;
  logic              used_other;

  dnb_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt)
  );

  // The run starts in reset; the tracked index holds its initial value for the whole run.
  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    track_q <= track_q;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    assume (32'(track_q) < N);
  end

  // Used grants of others while the tracked requester keeps requesting without a used grant.
  assign used_other = advance && (gnt != '0) && !gnt[track_q];

  always_ff @(posedge clk) begin
    if (!rst_n || !req[track_q] || (advance && gnt[track_q])) begin
      wait_q <= '0;
    end else if (used_other) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_gnt_onehot0 : assert ((gnt & (gnt - 1'b1)) == '0);
      a_gnt_to_requester : assert ((gnt & ~req) == '0);
      a_work_conserving : assert ((req == '0) || (gnt != '0));
      a_fairness : assert (32'(wait_q) <= N - 1);
    end
  end

endmodule
