// dnb_event_merge: merges one-cycle event pulses of several units into the single event pulse
// that one counter of the register block takes, without losing coincident events.
//
// Function: every cycle with at least one input pulse or a backlog gives one output pulse; the
//   input pulses beyond the first of a cycle go into a backlog count that drains one a cycle.
//   The backlog saturates at 2**BACKLOG_W - 1 (1,023 by default; a saturated backlog drops the
//   excess and is the only way to lose a count). With two inputs it grows by one in each cycle in
//   which both pulse and shrinks by one in each cycle in which neither does, so a count is lost
//   only when the pulses of both together run ahead of one per cycle by over 1,023 events (the
//   bridges' event outputs pulse in every cycle for as long as their pending counts last).
// Latency: 0 cycles for the first pulse of a cycle; one cycle per backlog entry after it.
// Handshakes: none (pulses). Reset: synchronous, clears the backlog.
module dnb_event_merge #(
    parameter int unsigned INPUTS = 2,
    parameter int unsigned BACKLOG_W = 10
) (
    // Clock and reset (lclk)
    input  logic              clk,
    input  logic              rst_n,
    // Event pulses of the units, and the merged pulse
    input  logic [INPUTS-1:0] evt_in,
    output logic              evt_out
);

  if (INPUTS < 2) begin : g_bad_inputs
    $error("dnb_event_merge: INPUTS must be at least 2");
  end
  if (BACKLOG_W < 1) begin : g_bad_backlog
    $error("dnb_event_merge: BACKLOG_W must be at least 1");
  end

  localparam int SUM_W = int'(BACKLOG_W) + $clog2(INPUTS + 1) + 1;
  localparam logic [BACKLOG_W-1:0] BACKLOG_MAX = '1;

  logic [BACKLOG_W-1:0] backlog_q;
  logic [    SUM_W-1:0] pending;
  logic [BACKLOG_W-1:0] backlog_d;

  // Events present this cycle: the backlog plus the new pulses
  always_comb begin
    pending = SUM_W'(backlog_q);
    for (int unsigned i = 0; i < INPUTS; i++) begin
      pending = pending + SUM_W'(evt_in[i]);
    end
  end

  // The same as pending != 0 (the sum cannot wrap), with the backlog's nonzero flag registered
  // beside it: the units' pulses reach the register block through one OR, no adder or wide OR.
  logic backlog_nz_q;

  assign evt_out = backlog_nz_q || (|evt_in);

  // One event leaves per cycle; the rest stays, saturating
  always_comb begin
    if (pending == '0) begin
      backlog_d = '0;
    end else if ((pending - 1'b1) > SUM_W'(BACKLOG_MAX)) begin
      backlog_d = BACKLOG_MAX;
    end else begin
      backlog_d = BACKLOG_W'(pending - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_q    <= '0;
      backlog_nz_q <= 1'b0;
    end else begin
      backlog_q    <= backlog_d;
      backlog_nz_q <= (backlog_d != '0);
    end
  end

endmodule
