// dnb_phy_rx_lane_check: per-word pattern checks of one receive data or spare lane.
//
// Function: at every receive strobe of the module:
//   - lane ID (CMP_LANEID): the aligned word is the ID word of the same lane (identity,
//     laneid_word(LANE)) or of the mirrored lane (laneid_word(P - 1 - LANE)); both require
//     w[15:8] = ~w[7:0], which the ID words carry;
//   - PRBS (CMP_PRBS): self-synchronizing check on the raw bit stream. With h the 23 bits received
//     before the word (h[k] = the bit k+1 places earlier), the error bits are w XOR scr_word(h),
//     written as masked XOR reductions over the history with constant masks; any seed and any
//     bit offset pass.
//   The results are registered at the strobe; the compare counts them in the next cycle.
// Latency: results valid in the cycle after the strobe (the module's stb_d1).
// Handshakes: none.
module dnb_phy_rx_lane_check #(
    parameter int P = 18,
    parameter int LANE = 0
) (
    // Clock
    input  logic                               clk,
    // Receive strobe, raw and aligned word of the lane, previous raw word
    input  logic                               strobe,
    input  logic [dnb_phy_pkg::PHY_WORD_W-1:0] raw,
    input  logic [dnb_phy_pkg::PHY_WORD_W-1:0] aligned,
    input  logic [dnb_phy_pkg::PHY_WORD_W-1:0] w_prev,
    // Results of the strobe's word
    output logic                               id_ok,
    output logic                               mirror_ok,
    output logic                               prbs_err
);

  import dnb_phy_pkg::*;

  localparam int W = PHY_WORD_W;
  localparam int MIRROR_LANE = P - 1 - LANE;
  localparam logic [W-1:0] ID_WORD = laneid_word(LANE[PHY_LANE_IDX_W-1:0]);
  localparam logic [W-1:0] MIRROR_WORD = laneid_word(MIRROR_LANE[PHY_LANE_IDX_W-1:0]);
  localparam int HIST_OLD_W = SCR_W - W;  // history bits from the word before w_prev

  if (LANE < 0 || LANE >= P) begin : g_bad_lane
    $error("dnb_phy_rx_lane_check: LANE must be 0..P-1");
  end

  // Received-bit history: h[k] for k < 16 from w_prev (bit 15 the newest), above from the word
  // before it (its newest HIST_OLD_W bits).
  logic [HIST_OLD_W-1:0] w_prev2_hi_q;
  logic [SCR_W-1:0] hist;
  logic [W-1:0] prbs_err_bits;

  always_ff @(posedge clk) begin
    if (strobe) begin
      w_prev2_hi_q <= w_prev[W-1-:HIST_OLD_W];
    end
  end

  always_comb begin
    for (int k = 0; k < W; k++) begin
      hist[k] = w_prev[W-1-k];
    end
    for (int k = W; k < SCR_W; k++) begin
      hist[k] = w_prev2_hi_q[W+HIST_OLD_W-1-k];
    end
  end

  for (genvar j = 0; j < W; j++) begin : g_prbs
    localparam logic [SCR_W-1:0] WORD_MASK = lfsr_word_mask(j);
    assign prbs_err_bits[j] = raw[j] ^ (^(hist & WORD_MASK));
  end

  logic id_ok_q;
  logic mirror_ok_q;
  logic prbs_err_q;

  always_ff @(posedge clk) begin
    if (strobe) begin
      id_ok_q     <= (aligned == ID_WORD);
      mirror_ok_q <= (aligned == MIRROR_WORD);
      prbs_err_q  <= |prbs_err_bits;
    end
  end

  assign id_ok     = id_ok_q;
  assign mirror_ok = mirror_ok_q;
  assign prbs_err  = prbs_err_q;

endmodule
