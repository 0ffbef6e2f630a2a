// dnb_afe_channel: front-end and channel model of one direction (testbench only): the
// transmitting die's PLL and word strobe (dnb_afe_pll), its mainband lanes to the receiving die
// (dnb_afe_lane_channel) and its sideband to the receiving die (dnb_afe_sb_channel). Two
// instances, one per direction, connect two dies back to back. All knobs and observations of the
// direction are in the interface port knobs (dnb_tb_afe_if).
// Latency: latency_cycles link-clock cycles on the mainband (6 by default), sb_delay_words
// sideband words plus the bit offset on the sideband.
module dnb_afe_channel #(
    parameter dnb_pkg::cfg_t TX_CFG = dnb_pkg::CFG_BASEBAND_DFE,
    parameter dnb_pkg::cfg_t RX_CFG = TX_CFG
) (
    // Transmitting die: clocks and link reset
    input logic tx_lclk,
    input logic tx_l_rst_n,
    input logic tx_sbclk,
    // Transmitting die: mainband, PLL and sideband ports
    input logic [TX_CFG.num_modules*(TX_CFG.lanes+TX_CFG.spares)*16-1:0] afe_tx_data,
    input logic [TX_CFG.num_modules*16-1:0] afe_tx_valid,
    input logic [TX_CFG.num_modules*16-1:0] afe_tx_track,
    input logic [TX_CFG.num_modules*(TX_CFG.lanes+TX_CFG.spares)-1:0] afe_tx_lane_en,
    input logic [TX_CFG.num_modules*2-1:0] afe_mb_power,
    input logic [TX_CFG.num_modules*4-1:0] afe_tx_eq_preset,
    input logic [1:0] afe_rate,
    input logic afe_pll_relock_req,
    output logic afe_pll_lock,
    output logic afe_tx_strobe,
    input logic [TX_CFG.num_modules*TX_CFG.sb_word_w-1:0] afe_sb_tx_data,
    // Receiving die: clocks
    input logic rx_lclk,
    input logic rx_sbclk,
    // Receiving die: mainband and sideband ports
    input logic [RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)-1:0] afe_rx_lane_en,
    input logic [RX_CFG.num_modules*4-1:0] afe_rx_eq_preset,
    input logic [RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*5-1:0] afe_rx_phase_ofs,
    input logic [RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*5-1:0] afe_rx_vref_ofs,
    output logic [RX_CFG.num_modules*(RX_CFG.lanes+RX_CFG.spares)*16-1:0] afe_rx_data,
    output logic [RX_CFG.num_modules*16-1:0] afe_rx_valid,
    output logic [RX_CFG.num_modules*16-1:0] afe_rx_track,
    output logic [RX_CFG.num_modules-1:0] afe_rx_strobe,
    output logic [RX_CFG.num_modules-1:0] afe_rx_clk_lock,
    output logic [RX_CFG.num_modules*RX_CFG.sb_word_w-1:0] afe_sb_rx_data,
    // Knobs and observations of this direction
    dnb_tb_afe_if knobs
);

  if (TX_CFG.sb_word_w != RX_CFG.sb_word_w) begin : g_bad_sb
    $error("dnb_afe_channel: both dies need the same sideband word width");
  end

  dnb_afe_pll u_pll (
      .clk               (tx_lclk),
      .rst_n             (tx_l_rst_n),
      .afe_rate          (afe_rate),
      .afe_pll_relock_req(afe_pll_relock_req),
      .afe_pll_lock      (afe_pll_lock),
      .afe_tx_strobe     (afe_tx_strobe),
      .knobs             (knobs)
  );

  dnb_afe_lane_channel #(
      .TX_CFG(TX_CFG),
      .RX_CFG(RX_CFG)
  ) u_lanes (
      .tx_clk          (tx_lclk),
      .afe_tx_data     (afe_tx_data),
      .afe_tx_valid    (afe_tx_valid),
      .afe_tx_track    (afe_tx_track),
      .afe_tx_lane_en  (afe_tx_lane_en),
      .afe_mb_power    (afe_mb_power),
      .afe_tx_eq_preset(afe_tx_eq_preset),
      .afe_tx_strobe   (afe_tx_strobe),
      .afe_pll_lock    (afe_pll_lock),
      .rx_clk          (rx_lclk),
      .afe_rx_lane_en  (afe_rx_lane_en),
      .afe_rx_eq_preset(afe_rx_eq_preset),
      .afe_rx_phase_ofs(afe_rx_phase_ofs),
      .afe_rx_vref_ofs (afe_rx_vref_ofs),
      .afe_rx_data     (afe_rx_data),
      .afe_rx_valid    (afe_rx_valid),
      .afe_rx_track    (afe_rx_track),
      .afe_rx_strobe   (afe_rx_strobe),
      .afe_rx_clk_lock (afe_rx_clk_lock),
      .knobs           (knobs)
  );

  dnb_afe_sb_channel #(
      .TX_NM(TX_CFG.num_modules),
      .RX_NM(RX_CFG.num_modules),
      .SBW  (RX_CFG.sb_word_w)
  ) u_sideband (
      .tx_clk        (tx_sbclk),
      .afe_sb_tx_data(afe_sb_tx_data),
      .rx_clk        (rx_sbclk),
      .afe_sb_rx_data(afe_sb_rx_data),
      .knobs         (knobs)
  );

endmodule
