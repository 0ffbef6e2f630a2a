// dnb_wrr_arb_formal: SymbiYosys harness of dnb_wrr_arb (proof, dv/formal/dnb_wrr_arb.sby).
//
// Function: drives req, weight and advance freely (weights may change at any cycle, also during
//   a turn), starts in reset and may reset again at any cycle. Proves that the grant is one-hot
//   or zero, goes only to a requester, is non-zero whenever a request is present, and that a
//   requester that keeps requesting sees at most (N - 1) * (2**WEIGHT_W - 1) used grants of others
//   before its own: the fairness bound of chapter "Common cells". The tracked requester is any
//   one, fixed for the run (a register that holds its free initial value).
// Properties: immediate assertions, one expression each (the form Yosys's formal flow takes);
//   the same properties are concurrent SVA in dv/assertions/dnb_wrr_arb_sva.sv.
module dnb_wrr_arb_formal #(
    parameter int unsigned N = 3,
    parameter int unsigned WEIGHT_W = 8
) (
    // Clock and reset
    input logic                       clk,
    input logic                       rst_n,
    // Free stimulus
    input logic [N-1:0]               req,
    input logic [N-1:0][WEIGHT_W-1:0] weight,
    input logic                       advance
);

  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned BOUND = (N - 1) * ((1 << WEIGHT_W) - 1);
  localparam int unsigned WAIT_W = $clog2(BOUND + 2) + 1;
  localparam int unsigned TURN_MAX = (1 << WEIGHT_W) - 1;

  logic [     N-1:0] gnt;
  logic              init_q = 1'b1;
  logic [ IDX_W-1:0] track_q;
  logic [WAIT_W-1:0] wait_q;
  logic              used_other;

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

  // Strengthening of the fairness bound, so that k-induction closes: with holder h (not the
  // tracked requester t), at most remaining_q further uses of h and a full turn of each of the
  // p = (t - h - 1) mod N requesters between h and t come before t. Without a holder, or with t
  // holding, no grant of another has been used since t's last used grant.
  logic [IDX_W-1:0] holder_idx;
  logic             holder_none;
  logic [IDX_W+1:0] ahead;
  logic [    N-1:0] mask_expected;
  logic             seen;

  always_comb begin
    holder_idx  = '0;
    holder_none = (u_dut.holder_q == '0);
    for (int unsigned i = 0; i < N; i++) begin
      if (u_dut.holder_q[i]) holder_idx = IDX_W'(i);
    end
    if (track_q > holder_idx) begin
      ahead = (IDX_W + 2)'(track_q) - (IDX_W + 2)'(holder_idx) - 1'b1;
    end else begin
      ahead = (IDX_W + 2)'(N) + (IDX_W + 2)'(track_q) - (IDX_W + 2)'(holder_idx) - 1'b1;
    end
    seen = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      mask_expected[i] = seen;
      seen = seen || u_dut.holder_q[i];
    end
  end

  always_comb begin
    if (rst_n) begin
      l_holder_onehot0 : assert ((u_dut.holder_q & (u_dut.holder_q - 1'b1)) == '0);
      l_mask_above_holder : assert (u_dut.u_rr.mask_q == mask_expected);
      l_no_holder_no_wait : assert (!holder_none || (wait_q == '0));
      l_tracked_holder_no_wait : assert (!u_dut.holder_q[track_q] || (wait_q == '0));
      l_wait_budget :
      assert (holder_none || u_dut.holder_q[track_q] ||
              (32'(wait_q) + 32'(u_dut.remaining_q) + 32'(ahead) * TURN_MAX <= BOUND));
    end
  end

  always_comb begin
    if (rst_n) begin
      a_gnt_onehot0 : assert ((gnt & (gnt - 1'b1)) == '0);
      a_gnt_to_requester : assert ((gnt & ~req) == '0);
      a_work_conserving : assert ((req == '0) || (gnt != '0));
      a_fairness : assert (32'(wait_q) <= BOUND);
    end
  end

endmodule
