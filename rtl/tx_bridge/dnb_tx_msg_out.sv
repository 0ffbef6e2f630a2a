// dnb_tx_msg_out: one class output toward the flit packer: round-robin merge and output register.
//
// Function: N sources offer a message each (src_elig: present, not stale, its pool has a credit).
//   When the output register is empty or being taken, dnb_rr_arb picks one eligible source, which
//   is taken (src_take: its queue is read and its credit consumed) and loaded into the output
//   register. stop (link not usable) takes nothing; flush (link down) also empties the register.
//   A message already offered while the link is up but not usable (crossing reset) stays until
//   the packer takes it, so the packer never sees a withdrawn message while it runs.
// Latency: a source taken in cycle t is offered to the packer from cycle t + 1.
// Handshakes: dnb_msg_if valid/ready toward the packer; out_valid and the message are registers
//   and hold until the transfer, except that flush withdraws them (the packer takes nothing and
//   discards its stream while the link is down). src_take is one-hot or zero.
// Reset: synchronous; output register empty, arbiter at source 0. Message registers not reset.
module dnb_tx_msg_out #(
    parameter int unsigned N = 3,
    parameter int unsigned UNITS_W = 64,
    parameter int unsigned COUNT_W = 5
) (
    // Clock and reset (lclk)
    input  logic                            clk,
    input  logic                            rst_n,
    // Link not usable: take nothing; link down: also drop the output
    input  logic                            stop,
    input  logic                            flush,
    // Sources
    input  logic [      N-1:0]              src_elig,
    input  logic [      N-1:0][UNITS_W-1:0] src_units,
    input  logic [      N-1:0][COUNT_W-1:0] src_num_units,
    output logic [      N-1:0]              src_take,
    // Class output toward the packer
    output logic                            out_valid,
    input  logic                            out_ready,
    output logic [UNITS_W-1:0]              out_units,
    output logic [COUNT_W-1:0]              out_num_units
);

  if (N < 1) begin : g_bad_n
    $error("dnb_tx_msg_out: N must be at least 1");
  end

  logic [      N-1:0] gnt;
  logic               load;
  logic               valid_q;
  logic               valid_d;
  logic [UNITS_W-1:0] units_q;
  logic [COUNT_W-1:0] num_units_q;
  logic [UNITS_W-1:0] sel_units;
  logic [COUNT_W-1:0] sel_num_units;

  dnb_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (src_elig),
      .advance(load),
      .gnt    (gnt)
  );

  always_comb begin
    load     = !stop && !flush && (src_elig != '0) && (!valid_q || out_ready);
    src_take = load ? gnt : '0;
    valid_d  = !flush && (load || (valid_q && !out_ready));
  end

  // One-hot select (AND-OR) of the granted source.
  always_comb begin
    sel_units     = '0;
    sel_num_units = '0;
    for (int unsigned i = 0; i < N; i++) begin
      sel_units     = sel_units | (src_units[i] & {UNITS_W{gnt[i]}});
      sel_num_units = sel_num_units | (src_num_units[i] & {COUNT_W{gnt[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      units_q     <= sel_units;
      num_units_q <= sel_num_units;
    end
  end

  always_comb begin
    out_valid     = valid_q;
    out_units     = units_q;
    out_num_units = num_units_q;
  end

endmodule
