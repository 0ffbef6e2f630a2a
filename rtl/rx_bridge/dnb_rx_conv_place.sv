// dnb_rx_conv_place: byte-lane placement of a compact beat (data-width conversion, aclk).
// Function: a beat in compact form holds the narrower partner's DW >> n data bits (and
//   SW >> n strobe bits) in its low lanes, the rest zero. On the wide AXI bus those bytes belong
//   in the partner-width slot of the beat's address: slot = addr[log2(SW)-1 : log2(SW) - n].
//   The output is the compact beat moved into that slot, zero elsewhere; ratio 1 (n = 0) passes
//   the beat unchanged. ratio_sel is one-hot over n = 0 .. RATIOS-1; the placement is one AND-OR
//   level over at most 1 + 2 + 4 candidates per bit (no shifter).
// Latency: combinational. Handshakes: none.
module dnb_rx_conv_place #(
    parameter int DW     = 1024,  // wide beat, bits
    parameter int RATIOS = 3      // ratios 1 .. 2**(RATIOS-1)
) (
    // Compact beat in
    input  logic [                     DW-1:0] in_data,
    input  logic [                   DW/8-1:0] in_strb,
    // Address of the beat (bits below the widest beat) and the one-hot ratio
    input  logic [dnb_rx_pkg::CONV_ADDR_W-1:0] addr,
    input  logic [                 RATIOS-1:0] ratio_sel,
    // Placed beat out
    output logic [                     DW-1:0] out_data,
    output logic [                   DW/8-1:0] out_strb
);

  localparam int SW = DW / 8;
  localparam int SW_LOG2 = $clog2(SW);

  if ((DW >> (RATIOS - 1)) < dnb_rx_pkg::CONV_MIN_W || (SW & (SW - 1)) != 0) begin : g_bad_cfg
    $error("dnb_rx_conv_place: ratio above DW / 256 or DW not a power of two");
  end
  if (SW_LOG2 > dnb_rx_pkg::CONV_ADDR_W) begin : g_bad_addr
    $error("dnb_rx_conv_place: the beat is wider than the tracked address bits");
  end

  always_comb begin
    out_data = '0;
    out_strb = '0;
    for (int n = 0; n < RATIOS; n++) begin
      for (int k = 0; k < (1 << n); k++) begin
        logic hit;
        hit = ratio_sel[n];
        if (n > 0) begin
          hit = hit && (int'(32'(addr[SW_LOG2-1:0]) >> (SW_LOG2 - n)) == k);
        end
        if (hit) begin
          out_data = out_data | ((in_data & ({DW{1'b1}} >> (DW - (DW >> n)))) << (k * (DW >> n)));
          out_strb = out_strb | ((in_strb & ({SW{1'b1}} >> (SW - (SW >> n)))) << (k * (SW >> n)));
        end
      end
    end
  end

  // Address bits above the beat (a beat narrower than the widest) select nothing.
  (* maybe_unused *) logic unused_addr;
  assign unused_addr = ^addr;

endmodule
