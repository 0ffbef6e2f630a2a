// dnb_flit_pack_rotate: rotates one message into position inside a unit-buffer slot.
// Function: unit j of the message goes to slot unit (j + amount) mod R, where the ring R is the
//   slot width S (Raw, F68), S - 1 (F256, whose unit S-1 is never part of a payload) or S - 2
//   (F256 with FEC, units S-2 and S-1 unused). Units that wrap past the ring end belong to the
//   next slot; the caller's write masks pick them there.
// Structure: a logarithmic rotator, one 2:1 stage per amount bit; in the short rings the wrapping
//   outputs of a stage take their source one or two units lower (4:1 there). Combinational.
// Latency: 0 cycles. Handshakes: none.
module dnb_flit_pack_rotate #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int S = dnb_pkg::fdi_units(CFG),
    localparam int M = dnb_pkg::max_msg_units(CFG),
    localparam int UW = dnb_pkg::UNIT_W,
    localparam int OFF_W = $clog2(S)
) (
    // Message, unit 0 (header) in the low bits
    input  logic [    M-1:0][UW-1:0] msg_units,
    // Rotation amount and ring selection
    input  logic [OFF_W-1:0]         amount,
    input  logic                     ring_short,   // F256: ring of S-1 units
    input  logic                     ring_short2,  // F256 with FEC: ring of S-2 units
    // Rotated units, one per slot unit
    output logic [    S-1:0][UW-1:0] slot_units
);

  if (M > S) begin : g_bad_msg
    $error("dnb_flit_pack_rotate: a message must fit in one buffer slot");
  end

  logic [OFF_W:0][S-1:0][UW-1:0] stage;

  // Stage 0: the message, zero-extended to the slot width.
  for (genvar k = 0; k < S; k++) begin : g_in
    if (k < M) begin : g_unit
      assign stage[0][k] = msg_units[k];
    end else begin : g_zero
      assign stage[0][k] = '0;
    end
  end

  // Stage i+1 rotates stage i by 2**i units when amount bit i is set. Sources wrap modulo S, or
  // modulo S-1 or S-2 in the short rings (whose last units are never read).
  for (genvar i = 0; i < OFF_W; i++) begin : g_stage
    localparam int SHIFT = 1 << i;
    for (genvar k = 0; k < S; k++) begin : g_unit
      localparam int SRC_FULL = (k - SHIFT + S) % S;
      localparam int SRC_SHORT = (k - SHIFT + S - 1) % (S - 1);
      localparam int SRC_SHORT2 = (k - SHIFT + S - 2) % (S - 2);
      if ((k < SHIFT) && (k < S - 2)) begin : g_wrap
        always_comb begin
          if (!amount[i]) begin
            stage[i+1][k] = stage[i][k];
          end else if (ring_short2) begin
            stage[i+1][k] = stage[i][SRC_SHORT2];
          end else if (ring_short) begin
            stage[i+1][k] = stage[i][SRC_SHORT];
          end else begin
            stage[i+1][k] = stage[i][SRC_FULL];
          end
        end
      end else begin : g_plain
        assign stage[i+1][k] = amount[i] ? stage[i][SRC_FULL] : stage[i][k];
      end
    end
  end

  assign slot_units = stage[OFF_W];

endmodule
