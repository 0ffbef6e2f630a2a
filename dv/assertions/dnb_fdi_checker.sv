// dnb_fdi_checker: checker of the flit-aware interface (FDI) between the protocol layer and the
// die-to-die adapter, bound inside dnb_d2d_top to its FDI instance and link status bundle.
// Checks (chapters "Die-to-die adapter", "Flit and message formats" section "FDI and RDI",
// "Protocol layer" section "Packing and unpacking"):
//   - transmit: lp_valid stays high with lp_data, lp_proto_id and lp_stack_id unchanged until
//     pl_trdy, while the link stays up (at link down the packer discards its beat);
//   - no transmit transfer while link_up is 0 (pl_trdy is low outside ACTIVE);
//   - neither lp_valid nor pl_valid once link_up has been 0 for DOWN_GRACE cycles (the packer
//     takes nothing before link up and discards at link down; the adapter delivers only flits
//     of an active link). The specification gives no reaction time; DOWN_GRACE is this checker's
//     allowance for pipeline registers;
//   - F256: unit 31 of every beat is zero in both directions; F256 and F68: transmitted flits
//     carry protocol ID 0 and the partner's stack ID, except a beat that a test puts on the FDI
//     through dnb_adapter_sva_inject (dnb_adapter_sva_pkg::fdi_injected) to test the partner's
//     drop of foreign identifiers;
//   - after reset lp_valid, pl_trdy and pl_valid are known.
// The receive side has no backpressure signal, so there is nothing to check for it beyond the
// above: the receiver must take every pl_valid beat (checked by the unpacker's own checker).
module dnb_fdi_checker #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter int DOWN_GRACE = 4
) (
    // Link clock and reset (reset input of the lclk domain)
    input logic                                     clk,
    input logic                                     rst_n,
    // FDI transmit
    input logic                                     lp_valid,
    input logic               [CFG.fdi_bytes*8-1:0] lp_data,
    input logic               [                1:0] lp_proto_id,
    input logic                                     lp_stack_id,
    input logic                                     pl_trdy,
    // FDI receive
    input logic                                     pl_valid,
    input logic               [CFG.fdi_bytes*8-1:0] pl_data,
    input logic               [                1:0] pl_proto_id,
    input logic                                     pl_stack_id,
    // Link status bundle
    input logic                                     link_up,
    input dnb_pkg::flit_fmt_e                       flit_fmt,
    input logic                                     partner_stack_id
);

  localparam int DATA_W = CFG.fdi_bytes * 8;
  localparam int UNIT_W = dnb_pkg::UNIT_W;
  localparam int TOP_UNIT = dnb_pkg::F256_PAYLOAD_UNITS;  // the unit after the F256 payload
  localparam bit HAS_TOP_UNIT = DATA_W >= (TOP_UNIT + 1) * UNIT_W;
  localparam int GRACE_W = $clog2(DOWN_GRACE + 2);
  localparam logic [GRACE_W-1:0] GRACE_LIMIT = DOWN_GRACE[GRACE_W-1:0];

  if (DOWN_GRACE < 0) begin : g_bad_grace
    $error("dnb_fdi_checker: DOWN_GRACE must not be negative");
  end

  int die_idx;
  initial die_idx = dnb_adapter_sva_pkg::die_of($sformatf("%m"));

  logic [GRACE_W-1:0] down_cycles_q;  // cycles with link_up low, saturating at DOWN_GRACE
  logic               link_idle;
  logic               f256;
  logic               framed;

  always_ff @(posedge clk) begin
    if (!rst_n || link_up) down_cycles_q <= '0;
    else if (down_cycles_q != GRACE_LIMIT) down_cycles_q <= down_cycles_q + 1'b1;
  end

  assign link_idle = !link_up && down_cycles_q == GRACE_LIMIT;
  assign f256 = flit_fmt == dnb_pkg::FMT_F256;
  assign framed = f256 || flit_fmt == dnb_pkg::FMT_F68;

  // Transmit hold while the link is up
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && !pl_trdy &&
                   link_up |=> !link_up || (lp_valid && $stable(
      {lp_data, lp_proto_id, lp_stack_id}
  )));
  // No transfer, and after the allowance no valid, while the link is down
  a_tx_no_transfer_down :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && pl_trdy |-> link_up);
  a_tx_idle_down :
  assert property (@(posedge clk) disable iff (!rst_n) link_idle |-> !lp_valid);
  a_rx_idle_down :
  assert property (@(posedge clk) disable iff (!rst_n) link_idle |-> !pl_valid);
  // Flit identifiers of transmitted flits
  a_tx_proto_id :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && link_up && framed &&
                   !dnb_adapter_sva_pkg::fdi_injected[die_idx] |-> lp_proto_id == 2'd0);
  a_tx_stack_id :
  assert property (@(posedge clk) disable iff (!rst_n) lp_valid && link_up && framed &&
                   !dnb_adapter_sva_pkg::fdi_injected[die_idx] |-> lp_stack_id == partner_stack_id);
  // Unit 31 of an F256 beat is zero
  if (HAS_TOP_UNIT) begin : g_top_unit
    a_tx_f256_top_unit :
    assert property (@(posedge clk) disable iff (!rst_n) lp_valid && link_up &&
                     f256 |-> lp_data[TOP_UNIT*UNIT_W+:UNIT_W] == '0);
    a_rx_f256_top_unit :
    assert property (@(posedge clk) disable iff (!rst_n) pl_valid && link_up &&
                     f256 |-> pl_data[TOP_UNIT*UNIT_W+:UNIT_W] == '0);
  end
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lp_valid, pl_trdy, pl_valid}));

  // Cover points
  c_tx_wait :
  cover property (@(posedge clk) disable iff (!rst_n) lp_valid && !pl_trdy && link_up);
  c_tx_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) lp_valid && pl_trdy);
  c_rx_beat :
  cover property (@(posedge clk) disable iff (!rst_n) pl_valid);
  c_link_drop_with_valid :
  cover property (@(posedge clk) disable iff (!rst_n) lp_valid ##1 !link_up);

  // The receive identifiers and payload are the unpacker's to check (protocol and stack ID drop,
  // message parsing); only unit 31 of an F256 beat is checked here.
  logic unused_rx;
  assign unused_rx = ^{pl_proto_id, pl_stack_id, pl_data};

endmodule
