// dnb_tx_msg_out: one class output toward the flit packer: round-robin merge and a two-entry
// output stage.
//
// Function: N sources offer a message each (src_elig: present, not stale, its pool has a credit).
//   While the spare entry is free, dnb_rr_arb picks one eligible source, which is taken (src_take:
//   its queue is read and its credit consumed) and loaded into the output register, or into the
//   spare entry when the output register is full and not taken this cycle; a taken output
//   register is refilled from the spare entry first. The take depends on registered state only,
//   never on out_ready: the packer's ready is combinational from its arbiter, and it only moves
//   the two entries. stop (link not usable) takes nothing; flush (link down) also empties both
//   entries (held_count says how many it empties). A message already taken while the link is up
//   but not usable (crossing reset) stays until the packer takes it, so the packer never sees a
//   withdrawn message while it runs.
// Latency: a source taken in cycle t is offered to the packer from cycle t + 1 when the output
//   register is empty or taken in cycle t; one message per cycle is sustained.
// Handshakes: dnb_msg_if valid/ready toward the packer; out_valid and the message are registers
//   and hold until the transfer, except that flush withdraws them (the packer takes nothing and
//   discards its stream while the link is down). src_take is one-hot or zero.
// Reset: synchronous; both entries empty, arbiter at source 0. Message registers not reset.
module dnb_tx_msg_out #(
    parameter int unsigned N = 3,
    parameter int unsigned UNITS_W = 64,
    parameter int unsigned COUNT_W = 5
) (
    // Clock and reset (lclk)
    input  logic                            clk,
    input  logic                            rst_n,
    // Link not usable: take nothing; link down: also drop both entries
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
    output logic [COUNT_W-1:0]              out_num_units,
    // Messages held (output register and spare entry), 0 to 2
    output logic [        1:0]              held_count
);

  if (N < 1) begin : g_bad_n
    $error("dnb_tx_msg_out: N must be at least 1");
  end

  logic [      N-1:0] gnt;
  logic               load;  // a source is taken this cycle
  logic               out_take;  // the packer takes the output register this cycle
  logic               out_load;  // the output register is loaded (from a source or the spare)
  logic               spare_load;  // the spare entry is loaded from a source
  logic               valid_q;  // output register full
  logic               valid_d;
  logic               spare_q;  // spare entry full (only while the output register is full)
  logic               spare_d;
  logic [UNITS_W-1:0] units_q;
  logic [COUNT_W-1:0] num_units_q;
  logic [UNITS_W-1:0] spare_units_q;
  logic [COUNT_W-1:0] spare_num_units_q;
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

  // The take: registered state and the sources only (the spare entry free).
  always_comb begin
    load     = !stop && !flush && (src_elig != '0) && !spare_q;
    src_take = load ? gnt : '0;
  end

  // Entry moves: the output register is refilled from the spare entry before a new message.
  always_comb begin
    out_take   = valid_q && out_ready;
    out_load   = (spare_q && out_take) || (load && (!valid_q || out_take));
    spare_load = load && valid_q && !out_take;
    valid_d    = !flush && (out_load || (valid_q && !out_take));
    spare_d    = !flush && (spare_load || (spare_q && !out_take));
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
      spare_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      spare_q <= spare_d;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      units_q     <= spare_q ? spare_units_q : sel_units;
      num_units_q <= spare_q ? spare_num_units_q : sel_num_units;
    end
  end

  always_ff @(posedge clk) begin
    if (spare_load) begin
      spare_units_q     <= sel_units;
      spare_num_units_q <= sel_num_units;
    end
  end

  always_comb begin
    out_valid     = valid_q;
    out_units     = units_q;
    out_num_units = num_units_q;
    held_count    = 2'(valid_q) + 2'(spare_q);
  end

endmodule
